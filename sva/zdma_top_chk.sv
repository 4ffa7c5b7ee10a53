// Checker of zdma_top, written from the interface, handshake and hang monitor specifications: at
// most one owner, the master multiplexer routes the owner (zeros and IDLE with none), no stuck
// requester, the hang condition never holds, hang never rises and the frozen pins follow the map
// of the live state. It also runs the channel checker on every channel, in this arbiter's context.
`include "zdma_defs.vh"
module zdma_top_chk #(
    parameter int NREQ      = 4,
    parameter int GATE_DIV  = 2,
    parameter int HDATA_W   = 32,
    parameter int BURST_MAX = 16,
    parameter int COUNT_W   = 16
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [     NREQ*`ZDMA_ADDR_W-1:0] src_addr,
    input logic [     NREQ*`ZDMA_ADDR_W-1:0] dst_addr,
    input logic [          NREQ*COUNT_W-1:0] word_count,
    input logic [                  NREQ-1:0] start,
    input logic [                  NREQ-1:0] abort,
    input logic [                  NREQ-1:0] done,
    input logic [                  NREQ-1:0] error,
    input logic [   NREQ*`ZDMA_STATUS_W-1:0] status,
    input logic [                  NREQ-1:0] busy,
    input logic [                  NREQ-1:0] start_ignored,
    input logic [          `ZDMA_ADDR_W-1:0] m_haddr,
    input logic [                       1:0] m_htrans,
    input logic [                       2:0] m_hburst,
    input logic [                       2:0] m_hsize,
    input logic                              m_hwrite,
    input logic [                       3:0] m_hprot,
    input logic [               HDATA_W-1:0] m_hwdata,
    input logic [           `ZDMA_IDX_W-1:0] m_hmaster,
    input logic                              m_hready,
    input logic                              m_hresp,
    input logic                              hang,
    input logic [             9*NREQ+14-1:0] hang_state,
    input logic [             9*NREQ+14-1:0] frozen_state,
    input logic [                  NREQ-1:0] chan_req,
    input logic [                  NREQ-1:0] chan_cancel,
    input logic [                  NREQ-1:0] chan_own,
    input logic [ NREQ*`ZDMA_HS_STATE_W-1:0] chan_hs_state,
    input logic [NREQ*`ZDMA_CTL_STATE_W-1:0] chan_ctl_state,
    input logic [NREQ*`ZDMA_MST_STATE_W-1:0] chan_mst_state,
    input logic [     NREQ*`ZDMA_ADDR_W-1:0] chan_haddr,
    input logic [                NREQ*2-1:0] chan_htrans,
    input logic [                NREQ*3-1:0] chan_hburst,
    input logic [                NREQ*3-1:0] chan_hsize,
    input logic [                  NREQ-1:0] chan_hwrite,
    input logic [                NREQ*4-1:0] chan_hprot,
    input logic [          NREQ*HDATA_W-1:0] chan_hwdata,
    input logic [                  NREQ-1:0] arb_gnt,
    input logic [                  NREQ-1:0] arb_taken,
    input logic                              arb_step_en,
    input logic [         `ZDMA_PHASE_W-1:0] arb_phase,
    input logic [     `ZDMA_ARB_STATE_W-1:0] arb_state,
    input logic [           `ZDMA_IDX_W-1:0] arb_winner,
    input logic [           `ZDMA_IDX_W-1:0] arb_pointer,
    input logic [                  NREQ-1:0] arb_pending
);

  localparam logic [1:0] TR_IDLE = `ZDMA_HTRANS_IDLE;
  localparam logic [3:0] HPROT_DATA = `ZDMA_HPROT_DATA;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_WAIT = `ZDMA_HS_WAIT;
  localparam logic [`ZDMA_ARB_STATE_W-1:0] ARB_IDLE = `ZDMA_ARB_IDLE;
  localparam int STATE_W = 9 * NREQ + 14;
  localparam int ARB_BASE = 8 * NREQ;
  // One bit wider than the phase, so that GATE_DIV 8 fits.
  localparam logic [`ZDMA_PHASE_W:0] PHASE_LIMIT = GATE_DIV[`ZDMA_PHASE_W:0];

  // Requesters in WAIT, and the owner: its index and its master outputs.
  logic [        NREQ-1:0] waiting;
  logic                    owner_any;
  logic [ `ZDMA_IDX_W-1:0] owner_idx;
  logic [`ZDMA_ADDR_W-1:0] owner_haddr;
  logic [             1:0] owner_htrans;
  logic [             2:0] owner_hburst;
  logic [             2:0] owner_hsize;
  logic                    owner_hwrite;
  logic [     HDATA_W-1:0] owner_hwdata;
  always_comb begin
    owner_any    = 1'b0;
    owner_idx    = '0;
    owner_haddr  = '0;
    owner_htrans = TR_IDLE;
    owner_hburst = '0;
    owner_hsize  = '0;
    owner_hwrite = 1'b0;
    owner_hwdata = '0;
    for (int k = 0; k < NREQ; k++) begin
      waiting[k] = chan_hs_state[k*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W] == HS_WAIT;
      if (chan_own[k]) begin
        owner_any    = 1'b1;
        owner_idx    = k[`ZDMA_IDX_W-1:0];
        owner_haddr  = chan_haddr[k*`ZDMA_ADDR_W+:`ZDMA_ADDR_W];
        owner_htrans = chan_htrans[k*2+:2];
        owner_hburst = chan_hburst[k*3+:3];
        owner_hsize  = chan_hsize[k*3+:3];
        owner_hwrite = chan_hwrite[k];
        owner_hwdata = chan_hwdata[k*HDATA_W+:HDATA_W];
      end
    end
  end

  // The frozen-pin map of the hang monitor specification, least significant first.
  logic [STATE_W-1:0] state_map;
  always_comb begin
    for (int k = 0; k < NREQ; k++) begin
      state_map[8*k+:2]   = chan_hs_state[k*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W];
      state_map[8*k+2+:3] = chan_ctl_state[k*`ZDMA_CTL_STATE_W+:`ZDMA_CTL_STATE_W];
      state_map[8*k+5+:3] = chan_mst_state[k*`ZDMA_MST_STATE_W+:`ZDMA_MST_STATE_W];
    end
    state_map[ARB_BASE+:2]                     = arb_state;
    state_map[ARB_BASE+2+:4]                   = arb_winner;
    state_map[ARB_BASE+6+:4]                   = arb_pointer;
    state_map[ARB_BASE+10+:NREQ]               = arb_pending;
    state_map[ARB_BASE+10+NREQ+:`ZDMA_PHASE_W] = arb_phase;
    state_map[ARB_BASE+13+NREQ]                = arb_step_en;
  end

  // Before a hang the frozen pins follow the live state one cycle late; reset clears both.
  logic [STATE_W-1:0] state_map_prev_reg;
  logic               hang_prev_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_map_prev_reg <= '0;
      hang_prev_reg      <= 1'b0;
    end else begin
      state_map_prev_reg <= state_map;
      hang_prev_reg      <= hang;
    end
  end

  // The documents' symptom: a requester waits, the arbiter is idle, nothing is pending.
  wire hang_cond = (waiting != '0) && (arb_state == ARB_IDLE) && (arb_pending == '0);
  wire [NREQ-1:0] stuck_vec = waiting & ~arb_pending & ~arb_taken;

  // Owner history for the hand-over cover.
  logic [`ZDMA_IDX_W-1:0] last_owner_reg;
  logic owned_before_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_owner_reg   <= '0;
      owned_before_reg <= 1'b0;
    end else if (owner_any) begin
      last_owner_reg   <= owner_idx;
      owned_before_reg <= 1'b1;
    end
  end

`ifndef ZDMA_CHK_NO_ASSERT
  a_own_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (chan_own & (chan_own - 1'b1)) == '0);
  a_no_stuck :
  assert property (@(posedge clk) disable iff (!rst_n) stuck_vec == '0);
  a_no_hang_cond :
  assert property (@(posedge clk) disable iff (!rst_n) !hang_cond);
  a_no_hang :
  assert property (@(posedge clk) disable iff (!rst_n) !hang);
  // The multiplexer routes the owner's outputs; with no owner it drives zeros (HTRANS IDLE).
  a_mux_htrans :
  assert property (@(posedge clk) disable iff (!rst_n) m_htrans == owner_htrans);
  a_mux_haddr :
  assert property (@(posedge clk) disable iff (!rst_n) m_haddr == owner_haddr);
  a_mux_control :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_hburst == owner_hburst) && (m_hsize == owner_hsize) && (m_hwrite == owner_hwrite));
  a_mux_hwdata :
  assert property (@(posedge clk) disable iff (!rst_n) m_hwdata == owner_hwdata);
  a_mux_hmaster :
  assert property (@(posedge clk) disable iff (!rst_n) m_hmaster == owner_idx);
  a_mux_hprot :
  assert property (@(posedge clk) disable iff (!rst_n) m_hprot == HPROT_DATA);
  // The monitor's state input is the map; the frozen pins follow it while no hang is held.
  a_state_map :
  assert property (@(posedge clk) disable iff (!rst_n) hang_state == state_map);
  a_frozen_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    hang_prev_reg || (frozen_state == state_map_prev_reg));
  // The divider phase runs 0 to GATE_DIV-1 and the step enable is phase 0.
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, arb_phase} < PHASE_LIMIT);
  a_phase_step_en :
  assert property (@(posedge clk) disable iff (!rst_n) arb_step_en == (arb_phase == '0));
`endif

  // Ordinary activity: every channel owns the bus, the bus passes between channels, all
  // channels busy and all requesting at once, an abort taken while the step enable is low.
  for (genvar r = 0; r < NREQ; r++) begin : g_cover
    c_own :
    cover property (@(posedge clk) disable iff (!rst_n) chan_own[r]);
    c_handover :
    cover property (@(posedge clk) disable iff (!rst_n)
      chan_own[r] && owned_before_reg && (last_owner_reg != r[`ZDMA_IDX_W-1:0]));
  end
  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) busy == '1);
  c_all_request :
  cover property (@(posedge clk) disable iff (!rst_n) chan_req == '1);
  c_abort_step_low :
  cover property (@(posedge clk) disable iff (!rst_n)
    !arb_step_en && ((chan_cancel & waiting) != '0));
  c_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n) owner_any && !m_hready);
  c_bus_error :
  cover property (@(posedge clk) disable iff (!rst_n) owner_any && m_hresp && m_hready);

`ifndef ZDMA_TOP_CHK_NO_CHAN
  // The channel checker on every channel, in the context of this arbiter.
  for (genvar c = 0; c < NREQ; c++) begin : g_chan
    zdma_chan_chk #(
        .HDATA_W  (HDATA_W),
        .BURST_MAX(BURST_MAX),
        .COUNT_W  (COUNT_W),
        .GATE_DIV (GATE_DIV),
        .NREQ     (NREQ)
    ) u_chan_chk (
        .clk          (clk),
        .rst_n        (rst_n),
        .src_addr     (src_addr[c*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
        .dst_addr     (dst_addr[c*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
        .word_count   (word_count[c*COUNT_W+:COUNT_W]),
        .start        (start[c]),
        .abort_pin    (abort[c]),
        .done         (done[c]),
        .error        (error[c]),
        .status       (status[c*`ZDMA_STATUS_W+:`ZDMA_STATUS_W]),
        .busy         (busy[c]),
        .start_ignored(start_ignored[c]),
        .m_haddr      (chan_haddr[c*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
        .m_htrans     (chan_htrans[c*2+:2]),
        .m_hburst     (chan_hburst[c*3+:3]),
        .m_hsize      (chan_hsize[c*3+:3]),
        .m_hwrite     (chan_hwrite[c]),
        .m_hprot      (chan_hprot[c*4+:4]),
        .m_hwdata     (chan_hwdata[c*HDATA_W+:HDATA_W]),
        .m_hready     (m_hready),
        .m_hresp      (m_hresp),
        .arb_req      (chan_req[c]),
        .arb_cancel   (chan_cancel[c]),
        .arb_own      (chan_own[c]),
        .arb_gnt      (arb_gnt[c]),
        .arb_taken    (arb_taken[c]),
        .hs_state     (chan_hs_state[c*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W]),
        .ctl_state    (chan_ctl_state[c*`ZDMA_CTL_STATE_W+:`ZDMA_CTL_STATE_W]),
        .mst_state    (chan_mst_state[c*`ZDMA_MST_STATE_W+:`ZDMA_MST_STATE_W])
    );
  end
`endif

endmodule

bind zdma_top zdma_top_chk #(
    .NREQ     (NREQ),
    .GATE_DIV (GATE_DIV),
    .HDATA_W  (HDATA_W),
    .BURST_MAX(BURST_MAX),
    .COUNT_W  (COUNT_W)
) u_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .src_addr      (src_addr),
    .dst_addr      (dst_addr),
    .word_count    (word_count),
    .start         (start),
    .abort         (abort),
    .done          (done),
    .error         (error),
    .status        (status),
    .busy          (busy),
    .start_ignored (start_ignored),
    .m_haddr       (m_haddr),
    .m_htrans      (m_htrans),
    .m_hburst      (m_hburst),
    .m_hsize       (m_hsize),
    .m_hwrite      (m_hwrite),
    .m_hprot       (m_hprot),
    .m_hwdata      (m_hwdata),
    .m_hmaster     (m_hmaster),
    .m_hready      (m_hready),
    .m_hresp       (m_hresp),
    .hang          (hang),
    .hang_state    (hang_state),
    .frozen_state  (frozen_state),
    .chan_req      (chan_req),
    .chan_cancel   (chan_cancel),
    .chan_own      (chan_own),
    .chan_hs_state (chan_hs_state),
    .chan_ctl_state(chan_ctl_state),
    .chan_mst_state(chan_mst_state),
    .chan_haddr    (chan_haddr),
    .chan_htrans   (chan_htrans),
    .chan_hburst   (chan_hburst),
    .chan_hsize    (chan_hsize),
    .chan_hwrite   (chan_hwrite),
    .chan_hprot    (chan_hprot),
    .chan_hwdata   (chan_hwdata),
    .arb_gnt       (arb_gnt),
    .arb_taken     (arb_taken),
    .arb_step_en   (arb_step_en),
    .arb_phase     (arb_phase),
    .arb_state     (arb_state),
    .arb_winner    (arb_winner),
    .arb_pointer   (arb_pointer),
    .arb_pending   (arb_pending)
);
