// zdma_top: the DMA subsystem: NREQ channels sharing one AHB-Lite master port through the
// clock-gated round-robin arbiter and the master multiplexer, watched by the hang monitor.
// Per-channel pins are flattened: channel i uses bits [i*W +: W].
`include "zdma_defs.vh"
module zdma_top #(
    parameter NREQ      = 4,
    parameter GATE_DIV  = 2,
    parameter HDATA_W   = 32,
    parameter BURST_MAX = 16,
    parameter HANG_CYC  = 64,
    parameter COUNT_W   = 16
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           cg_en,
    input  wire [  NREQ*`ZDMA_ADDR_W-1:0] src_addr,
    input  wire [  NREQ*`ZDMA_ADDR_W-1:0] dst_addr,
    input  wire [       NREQ*COUNT_W-1:0] word_count,
    input  wire [               NREQ-1:0] start,
    input  wire [               NREQ-1:0] abort,
    output wire [               NREQ-1:0] done,
    output wire [               NREQ-1:0] error,
    output wire [NREQ*`ZDMA_STATUS_W-1:0] status,
    output wire [               NREQ-1:0] busy,
    output wire [               NREQ-1:0] start_ignored,
    output wire [       `ZDMA_ADDR_W-1:0] m_haddr,
    output wire [                    1:0] m_htrans,
    output wire [                    2:0] m_hburst,
    output wire [                    2:0] m_hsize,
    output wire                           m_hwrite,
    output wire [                    3:0] m_hprot,
    output wire [            HDATA_W-1:0] m_hwdata,
    output wire [        `ZDMA_IDX_W-1:0] m_hmaster,
    input  wire [            HDATA_W-1:0] m_hrdata,
    input  wire                           m_hready,
    input  wire                           m_hresp,
    output wire                           hang,
    input  wire                           hang_clear,
    output wire [          9*NREQ+14-1:0] frozen_state
);

  // Parameter ranges: an illegal value instantiates a module that does not exist.
  generate
    if (NREQ < 1 || NREQ > 16) begin : g_bad_nreq
      zdma_top_illegal_NREQ u_bad ();
    end
    if (GATE_DIV < 1 || GATE_DIV > 8) begin : g_bad_gate_div
      zdma_top_illegal_GATE_DIV u_bad ();
    end
    if (HDATA_W != 32 && HDATA_W != 64) begin : g_bad_hdata_w
      zdma_top_illegal_HDATA_W u_bad ();
    end
    if (BURST_MAX < 1 || BURST_MAX > 16) begin : g_bad_burst_max
      zdma_top_illegal_BURST_MAX u_bad ();
    end
    if (HANG_CYC < 1 || HANG_CYC > 65535) begin : g_bad_hang_cyc
      zdma_top_illegal_HANG_CYC u_bad ();
    end
    if (COUNT_W < 1 || COUNT_W > 16) begin : g_bad_count_w
      zdma_top_illegal_COUNT_W u_bad ();
    end
  endgenerate

  // Frozen pins: per channel 8 bits of state, then arbiter state, winner, pointer, pending,
  // the divider phase and the step enable.
  localparam STATE_W = 9 * NREQ + 14;
  localparam ARB_BASE = 8 * NREQ;

  // Per-channel vectors, channel i at [i*W +: W].
  wire [                  NREQ-1:0] chan_req;
  wire [                  NREQ-1:0] chan_cancel;
  wire [                  NREQ-1:0] chan_own;
  wire [                  NREQ-1:0] chan_waiting;
  wire [ NREQ*`ZDMA_HS_STATE_W-1:0] chan_hs_state;
  wire [NREQ*`ZDMA_CTL_STATE_W-1:0] chan_ctl_state;
  wire [NREQ*`ZDMA_MST_STATE_W-1:0] chan_mst_state;
  wire [     NREQ*`ZDMA_ADDR_W-1:0] chan_haddr;
  wire [                NREQ*2-1:0] chan_htrans;
  wire [                NREQ*3-1:0] chan_hburst;
  wire [                NREQ*3-1:0] chan_hsize;
  wire [                  NREQ-1:0] chan_hwrite;
  wire [                NREQ*4-1:0] chan_hprot;
  wire [          NREQ*HDATA_W-1:0] chan_hwdata;

  // Arbiter outputs.
  wire [                  NREQ-1:0] arb_gnt;
  wire [                  NREQ-1:0] arb_taken;
  wire                              arb_step_en;
  wire [         `ZDMA_PHASE_W-1:0] arb_phase;
  wire [     `ZDMA_ARB_STATE_W-1:0] arb_state;
  wire [           `ZDMA_IDX_W-1:0] arb_winner;
  wire [           `ZDMA_IDX_W-1:0] arb_pointer;
  wire [                  NREQ-1:0] arb_pending;
  wire                              arb_idle = (arb_state == `ZDMA_ARB_IDLE);

  wire [               STATE_W-1:0] hang_state;

  // HPROT comes from the multiplexer's constant; this sink marks the channels' copies as read on
  // purpose (by name for Verilator, by attribute for slang).
  (* unused *)
  wire [                NREQ*4-1:0] unused_chan_hprot = chan_hprot;

  genvar i;
  generate
    for (i = 0; i < NREQ; i = i + 1) begin : g_chan
      zdma_chan #(
          .HDATA_W  (HDATA_W),
          .BURST_MAX(BURST_MAX),
          .COUNT_W  (COUNT_W)
      ) u_chan (
          .clk          (clk),
          .rst_n        (rst_n),
          .src_addr     (src_addr[i*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
          .dst_addr     (dst_addr[i*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
          .word_count   (word_count[i*COUNT_W+:COUNT_W]),
          .start        (start[i]),
          .abort        (abort[i]),
          .done         (done[i]),
          .error        (error[i]),
          .status       (status[i*`ZDMA_STATUS_W+:`ZDMA_STATUS_W]),
          .busy         (busy[i]),
          .start_ignored(start_ignored[i]),
          .m_haddr      (chan_haddr[i*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
          .m_htrans     (chan_htrans[i*2+:2]),
          .m_hburst     (chan_hburst[i*3+:3]),
          .m_hsize      (chan_hsize[i*3+:3]),
          .m_hwrite     (chan_hwrite[i]),
          .m_hprot      (chan_hprot[i*4+:4]),
          .m_hwdata     (chan_hwdata[i*HDATA_W+:HDATA_W]),
          .m_hrdata     (m_hrdata),
          .m_hready     (m_hready),
          .m_hresp      (m_hresp),
          .arb_req      (chan_req[i]),
          .arb_cancel   (chan_cancel[i]),
          .arb_own      (chan_own[i]),
          .arb_gnt      (arb_gnt[i]),
          .arb_taken    (arb_taken[i]),
          .hs_state     (chan_hs_state[i*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W]),
          .ctl_state    (chan_ctl_state[i*`ZDMA_CTL_STATE_W+:`ZDMA_CTL_STATE_W]),
          .mst_state    (chan_mst_state[i*`ZDMA_MST_STATE_W+:`ZDMA_MST_STATE_W])
      );

      assign chan_waiting[i] =
          (chan_hs_state[i*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W] == `ZDMA_HS_WAIT);
      assign hang_state[8*i+:2] = chan_hs_state[i*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W];
      assign hang_state[8*i+2+:3] = chan_ctl_state[i*`ZDMA_CTL_STATE_W+:`ZDMA_CTL_STATE_W];
      assign hang_state[8*i+5+:3] = chan_mst_state[i*`ZDMA_MST_STATE_W+:`ZDMA_MST_STATE_W];
    end
  endgenerate

  assign hang_state[ARB_BASE+:2] = arb_state;
  assign hang_state[ARB_BASE+2+:4] = arb_winner;
  assign hang_state[ARB_BASE+6+:4] = arb_pointer;
  assign hang_state[ARB_BASE+10+:NREQ] = arb_pending;
  assign hang_state[ARB_BASE+10+NREQ+:`ZDMA_PHASE_W] = arb_phase;
  assign hang_state[ARB_BASE+13+NREQ] = arb_step_en;

  zdma_arb #(
      .NREQ    (NREQ),
      .GATE_DIV(GATE_DIV)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .cg_en    (cg_en),
      .req      (chan_req),
      .cancel   (chan_cancel),
      .own      (chan_own),
      .gnt      (arb_gnt),
      .taken    (arb_taken),
      .step_en  (arb_step_en),
      .phase    (arb_phase),
      .arb_state(arb_state),
      .winner   (arb_winner),
      .pointer  (arb_pointer),
      .pending  (arb_pending)
  );

  zdma_ahb_mux #(
      .NREQ   (NREQ),
      .HDATA_W(HDATA_W)
  ) u_mux (
      .own      (chan_own),
      .s_haddr  (chan_haddr),
      .s_htrans (chan_htrans),
      .s_hburst (chan_hburst),
      .s_hsize  (chan_hsize),
      .s_hwrite (chan_hwrite),
      .s_hwdata (chan_hwdata),
      .m_haddr  (m_haddr),
      .m_htrans (m_htrans),
      .m_hburst (m_hburst),
      .m_hsize  (m_hsize),
      .m_hwrite (m_hwrite),
      .m_hprot  (m_hprot),
      .m_hwdata (m_hwdata),
      .m_hmaster(m_hmaster)
  );

  zdma_hang_mon #(
      .NREQ    (NREQ),
      .STATE_W (STATE_W),
      .HANG_CYC(HANG_CYC)
  ) u_hang_mon (
      .clk         (clk),
      .rst_n       (rst_n),
      .waiting     (chan_waiting),
      .arb_idle    (arb_idle),
      .pending     (arb_pending),
      .state_in    (hang_state),
      .hang_clear  (hang_clear),
      .hang        (hang),
      .frozen_state(frozen_state)
  );

endmodule
