// Formal bench of the scatter-gather fetcher: zdma_sg with the real zdma_chan behind it, both on
// one zdma_arb at NREQ 2 (requester 0 the fetcher, 1 its channel) through zdma_ahb_mux, and one
// free AHB-Lite slave. Pins, cg_en, HRDATA, HREADY and HRESP are free inputs under the slave
// rules of the environment; the checkers carry the assertions and covers.
`include "zdma_sg_defs.vh"
module zdma_sg_fv #(
    parameter int HDATA_W     = 32,
    parameter int GATE_DIV    = 2,
    parameter int BURST_MAX   = 2,
    parameter int COMPLETED_W = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cg_en,
    input logic [`ZDMA_ADDR_W-1:0] head_addr,
    input logic                    start,
    input logic                    abort,
    input logic [     HDATA_W-1:0] m_hrdata,
    input logic                    m_hready,
    input logic                    m_hresp
);

  localparam int NREQ = 2;
  localparam int COUNT_W = `ZDMA_SG_COUNT_W;
  localparam int REQ_SG = 0;
  localparam int REQ_CHAN = 1;
  // Beats of a fetch; the longest zero-wait tenure of either requester is max(BURST_MAX, B_F) + 1
  // cycles, the T of the request-to-grant bound.
  localparam int FETCH_BEATS = (HDATA_W == 64) ? 2 : 4;
  localparam int TENURE_BEATS = (BURST_MAX > FETCH_BEATS) ? BURST_MAX : FETCH_BEATS;

  // Fetcher pins.
  logic                             busy;
  logic                             done;
  logic                             error;
  logic [    `ZDMA_SG_STATUS_W-1:0] status;
  logic                             start_ignored;
  logic                             irq;
  logic [          COMPLETED_W-1:0] completed;
  logic [         `ZDMA_ADDR_W-1:0] desc_addr;
  logic [     `ZDMA_SG_STATE_W-1:0] sg_state;

  // Fetcher to channel.
  logic [         `ZDMA_ADDR_W-1:0] chan_src_addr;
  logic [         `ZDMA_ADDR_W-1:0] chan_dst_addr;
  logic [              COUNT_W-1:0] chan_word_count;
  logic                             chan_start;
  logic                             chan_abort;
  logic                             chan_busy;
  logic                             chan_done;
  logic                             chan_error;
  logic [       `ZDMA_STATUS_W-1:0] chan_status;
  logic                             chan_start_ignored;
  logic [    `ZDMA_CTL_STATE_W-1:0] chan_ctl_state;
  logic [    `ZDMA_MST_STATE_W-1:0] chan_mst_state;

  // Both masters' AHB outputs, requester i at [i*W +: W] as the multiplexer takes them.
  logic [    NREQ*`ZDMA_ADDR_W-1:0] req_haddr;
  logic [               NREQ*2-1:0] req_htrans;
  logic [               NREQ*3-1:0] req_hburst;
  logic [               NREQ*3-1:0] req_hsize;
  logic [                 NREQ-1:0] req_hwrite;
  logic [               NREQ*4-1:0] req_hprot;
  logic [         NREQ*HDATA_W-1:0] req_hwdata;

  // The shared master port.
  logic [         `ZDMA_ADDR_W-1:0] m_haddr;
  logic [                      1:0] m_htrans;
  logic [                      2:0] m_hburst;
  logic [                      2:0] m_hsize;
  logic                             m_hwrite;
  logic [                      3:0] m_hprot;
  logic [              HDATA_W-1:0] m_hwdata;
  logic [          `ZDMA_IDX_W-1:0] m_hmaster;

  // Arbiter side.
  logic [                 NREQ-1:0] arb_req;
  logic [                 NREQ-1:0] arb_cancel;
  logic [                 NREQ-1:0] arb_own;
  logic [                 NREQ-1:0] arb_gnt;
  logic [                 NREQ-1:0] arb_taken;
  logic [NREQ*`ZDMA_HS_STATE_W-1:0] hs_state;
  logic                             step_en;
  logic [        `ZDMA_PHASE_W-1:0] phase;
  logic [    `ZDMA_ARB_STATE_W-1:0] arb_state;
  logic [          `ZDMA_IDX_W-1:0] winner;
  logic [          `ZDMA_IDX_W-1:0] pointer;
  logic [                 NREQ-1:0] pending;

  zdma_sg #(
      .HDATA_W    (HDATA_W),
      .COMPLETED_W(COMPLETED_W)
  ) u_sg (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_addr      (head_addr),
      .start          (start),
      .abort          (abort),
      .busy           (busy),
      .done           (done),
      .error          (error),
      .status         (status),
      .start_ignored  (start_ignored),
      .irq            (irq),
      .completed      (completed),
      .desc_addr      (desc_addr),
      .chan_src_addr  (chan_src_addr),
      .chan_dst_addr  (chan_dst_addr),
      .chan_word_count(chan_word_count),
      .chan_start     (chan_start),
      .chan_abort     (chan_abort),
      .chan_busy      (chan_busy),
      .chan_done      (chan_done),
      .chan_error     (chan_error),
      .chan_status    (chan_status),
      .m_haddr        (req_haddr[REQ_SG*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
      .m_htrans       (req_htrans[REQ_SG*2+:2]),
      .m_hburst       (req_hburst[REQ_SG*3+:3]),
      .m_hsize        (req_hsize[REQ_SG*3+:3]),
      .m_hwrite       (req_hwrite[REQ_SG]),
      .m_hprot        (req_hprot[REQ_SG*4+:4]),
      .m_hwdata       (req_hwdata[REQ_SG*HDATA_W+:HDATA_W]),
      .m_hrdata       (m_hrdata),
      .m_hready       (m_hready),
      .m_hresp        (m_hresp),
      .arb_req        (arb_req[REQ_SG]),
      .arb_cancel     (arb_cancel[REQ_SG]),
      .arb_own        (arb_own[REQ_SG]),
      .arb_gnt        (arb_gnt[REQ_SG]),
      .arb_taken      (arb_taken[REQ_SG]),
      .hs_state       (hs_state[REQ_SG*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W]),
      .sg_state       (sg_state)
  );

  zdma_chan #(
      .HDATA_W  (HDATA_W),
      .BURST_MAX(BURST_MAX),
      .COUNT_W  (COUNT_W)
  ) u_chan (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_addr     (chan_src_addr),
      .dst_addr     (chan_dst_addr),
      .word_count   (chan_word_count),
      .start        (chan_start),
      .abort        (chan_abort),
      .done         (chan_done),
      .error        (chan_error),
      .status       (chan_status),
      .busy         (chan_busy),
      .start_ignored(chan_start_ignored),
      .m_haddr      (req_haddr[REQ_CHAN*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
      .m_htrans     (req_htrans[REQ_CHAN*2+:2]),
      .m_hburst     (req_hburst[REQ_CHAN*3+:3]),
      .m_hsize      (req_hsize[REQ_CHAN*3+:3]),
      .m_hwrite     (req_hwrite[REQ_CHAN]),
      .m_hprot      (req_hprot[REQ_CHAN*4+:4]),
      .m_hwdata     (req_hwdata[REQ_CHAN*HDATA_W+:HDATA_W]),
      .m_hrdata     (m_hrdata),
      .m_hready     (m_hready),
      .m_hresp      (m_hresp),
      .arb_req      (arb_req[REQ_CHAN]),
      .arb_cancel   (arb_cancel[REQ_CHAN]),
      .arb_own      (arb_own[REQ_CHAN]),
      .arb_gnt      (arb_gnt[REQ_CHAN]),
      .arb_taken    (arb_taken[REQ_CHAN]),
      .hs_state     (hs_state[REQ_CHAN*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W]),
      .ctl_state    (chan_ctl_state),
      .mst_state    (chan_mst_state)
  );

  zdma_arb #(
      .NREQ    (NREQ),
      .GATE_DIV(GATE_DIV)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .cg_en    (cg_en),
      .req      (arb_req),
      .cancel   (arb_cancel),
      .own      (arb_own),
      .gnt      (arb_gnt),
      .taken    (arb_taken),
      .step_en  (step_en),
      .phase    (phase),
      .arb_state(arb_state),
      .winner   (winner),
      .pointer  (pointer),
      .pending  (pending)
  );

  zdma_ahb_mux #(
      .NREQ   (NREQ),
      .HDATA_W(HDATA_W)
  ) u_mux (
      .own      (arb_own),
      .s_haddr  (req_haddr),
      .s_htrans (req_htrans),
      .s_hburst (req_hburst),
      .s_hsize  (req_hsize),
      .s_hwrite (req_hwrite),
      .s_hwdata (req_hwdata),
      .m_haddr  (m_haddr),
      .m_htrans (m_htrans),
      .m_hburst (m_hburst),
      .m_hsize  (m_hsize),
      .m_hwrite (m_hwrite),
      .m_hprot  (m_hprot),
      .m_hwdata (m_hwdata),
      .m_hmaster(m_hmaster)
  );

  // No stuck requester, one owner and the pair invariants at NREQ 2, and request-to-grant within
  // L_RG where a task asks for it (the arbiter and requester checkers bind themselves to every
  // zdma_arb and zdma_req_hs).
  zdma_pair_chk #(
      .NREQ     (NREQ),
      .GATE_DIV (GATE_DIV),
      .BURST_MAX(TENURE_BEATS)
  ) u_pair_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .cg_en    (cg_en),
      .step_en  (step_en),
      .arb_state(arb_state),
      .hs_state (hs_state),
      .req      (arb_req),
      .cancel   (arb_cancel),
      .own      (arb_own),
      .gnt      (arb_gnt),
      .taken    (arb_taken),
      .pending  (pending)
  );

  // Pins the checkers read through their binds, and the bus for a trace viewer: read on purpose
  // by nothing else here.
  (* unused *)
  wire unused_pins = ^{busy, done, error, status, start_ignored, irq, completed, desc_addr,
      chan_start_ignored, chan_ctl_state, chan_mst_state, req_hprot, m_haddr, m_hburst, m_hsize,
      m_hwrite, m_hprot, m_hwdata, m_hmaster, phase, winner, pointer};

  // Reset in step 0 and the AHB-Lite slave response rules on the shared port.
  zdma_ahb_slave_env u_slave_env (
      .clk     (clk),
      .rst_n   (rst_n),
      .m_htrans(m_htrans),
      .m_hready(m_hready),
      .m_hresp (m_hresp)
  );

  // Why four covers of the arbiter and requester checkers stay unreached here (they are reached
  // on the arbiter's own bench, whose requesters are free): they all need a requester back in
  // REQ while the arbiter still has it sampled, after a cancel in the cycle of the sample. Here
  // only a stop cancels, and a new request takes a new walk (STOP, IDLE, CHECK, FETCH), longer
  // than the dropped round at GATE_DIV 1 and 2. Asserted and proven, never assumed.
  if (GATE_DIV <= 2) begin : g_no_req_taken
    for (genvar r = 0; r < NREQ; r++) begin : g_req
      a_no_req_taken :
      assert property (@(posedge clk) disable iff (!rst_n) !(arb_req[r] && arb_taken[r]));
      a_no_stale_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
        !pending[r] || (hs_state[r*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W] == `ZDMA_HS_WAIT));
    end
  end

  // Activity the fetcher's checker cannot see from its pins: the channel ending a descriptor
  // with ABORTED under the stop, and the fetcher's request cancelled in a cycle with the step
  // enable low.
  logic chan_busy_prev_reg;
  always_ff @(posedge clk) chan_busy_prev_reg <= chan_busy && rst_n;
  c_chan_aborted :
  cover property (@(posedge clk) disable iff (!rst_n)
    (sg_state == `ZDMA_SG_S_STOP) && chan_busy_prev_reg && !chan_busy && chan_done &&
    (chan_status == `ZDMA_ST_ABORTED));
  if (GATE_DIV > 1) begin : g_step_low
    c_abort_step_low_wait :
    cover property (@(posedge clk) disable iff (!rst_n)
      !step_en && arb_cancel[REQ_SG] &&
      (hs_state[REQ_SG*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W] == `ZDMA_HS_WAIT));
  end

`ifdef ZDMA_SG_FV_ABORT_IDLE
  // The walk's abort-to-idle bound: busy low at most L_AI + 2 cycles after an abort while busy,
  // L_AI = max(2D + 1, T + D) at NREQ 2 with T the longest zero-wait tenure. As in the channel's
  // checker, an abort is measured only when HREADY was high for T + 3 cycles before it and stays
  // high until busy falls, so that a tenure with wait states begun earlier has ended: the
  // zero-wait figure applies.
  localparam int TENURE_CYC = TENURE_BEATS + 1;
  localparam int LAT_AI = (2 * GATE_DIV + 1 > TENURE_CYC + GATE_DIV) ? 2 * GATE_DIV + 1 :
      TENURE_CYC + GATE_DIV;
  localparam int WALK_AI = LAT_AI + 2;
  localparam int AI_CNT_W = 6;
  localparam logic [AI_CNT_W-1:0] AI_QUIET = AI_CNT_W'(TENURE_BEATS + 4);
  localparam logic [AI_CNT_W-1:0] AI_LIMIT = AI_CNT_W'(WALK_AI);
  localparam logic [AI_CNT_W-1:0] AI_MAX = '1;
  logic [AI_CNT_W-1:0] ai_quiet_reg;
  logic                ai_active_reg;
  logic                ai_valid_reg;
  logic [AI_CNT_W-1:0] ai_cnt_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      // After a reset no tenure with wait states is in flight.
      ai_quiet_reg  <= AI_QUIET;
      ai_active_reg <= 1'b0;
      ai_valid_reg  <= 1'b0;
      ai_cnt_reg    <= '0;
    end else begin
      if (!m_hready) ai_quiet_reg <= '0;
      else if (ai_quiet_reg < AI_QUIET) ai_quiet_reg <= ai_quiet_reg + 1'b1;
      if (!busy) begin
        ai_active_reg <= 1'b0;
        ai_valid_reg  <= 1'b0;
        ai_cnt_reg    <= '0;
      end else if (!ai_active_reg) begin
        if (abort) begin
          ai_active_reg <= 1'b1;
          ai_valid_reg  <= m_hready && (ai_quiet_reg >= AI_QUIET);
          ai_cnt_reg    <= AI_CNT_W'(1);
        end
      end else begin
        ai_valid_reg <= ai_valid_reg && m_hready;
        if (ai_cnt_reg != AI_MAX) ai_cnt_reg <= ai_cnt_reg + 1'b1;
      end
    end
  end
  a_walk_abort_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ai_active_reg && ai_valid_reg && busy) || (ai_cnt_reg < AI_LIMIT));
  // The premise is met: a measured abort whose walk ends.
  c_walk_abort_measured :
  cover property (@(posedge clk) disable iff (!rst_n) ai_active_reg && ai_valid_reg && !busy);
`ifdef ZDMA_SG_FV_ABORT_IDLE_TIGHT
  // The bound reached: busy falls exactly L_AI + 2 cycles after a measured abort.
  c_walk_abort_worst :
  cover property (@(posedge clk) disable iff (!rst_n)
    ai_active_reg && ai_valid_reg && !busy && (ai_cnt_reg == AI_LIMIT));
`endif
`endif

endmodule
