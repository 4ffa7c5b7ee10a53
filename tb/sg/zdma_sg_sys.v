// System test wrapper: zdma_sg and its channel beside two plain channels on one zdma_arb and one
// zdma_ahb_mux, sharing one AHB-Lite master port. Requester 0 is the fetcher, 1 its channel, 2 and
// 3 the plain channels; the arbiter's and requesters' vectors leave on pins for the test's models.
`include "zdma_sg_defs.vh"
module zdma_sg_sys #(
    parameter HDATA_W     = 32,
    parameter GATE_DIV    = 2,
    parameter BURST_MAX   = 16,
    parameter COMPLETED_W = 16
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cg_en,
    // The fetcher's control pins.
    input  wire [      `ZDMA_ADDR_W-1:0] sg_head_addr,
    input  wire                          sg_start,
    input  wire                          sg_abort,
    output wire                          sg_busy,
    output wire                          sg_done,
    output wire                          sg_error,
    output wire [ `ZDMA_SG_STATUS_W-1:0] sg_status,
    output wire                          sg_start_ignored,
    output wire                          sg_irq,
    output wire [       COMPLETED_W-1:0] sg_completed,
    output wire [      `ZDMA_ADDR_W-1:0] sg_desc_addr,
    output wire [  `ZDMA_SG_STATE_W-1:0] sg_state,
    output wire [                   3:0] sg_hprot,
    // The fetcher's channel pins and the channel's status.
    output wire [      `ZDMA_ADDR_W-1:0] sc_src_addr,
    output wire [      `ZDMA_ADDR_W-1:0] sc_dst_addr,
    output wire [  `ZDMA_SG_COUNT_W-1:0] sc_word_count,
    output wire                          sc_start,
    output wire                          sc_abort,
    output wire                          sc_busy,
    output wire                          sc_done,
    output wire                          sc_error,
    output wire [    `ZDMA_STATUS_W-1:0] sc_status,
    output wire                          sc_start_ignored,
    // The plain channels, requesters 2 and 3, at [i*W +: W] for i = 0, 1.
    input  wire [    2*`ZDMA_ADDR_W-1:0] pc_src_addr,
    input  wire [    2*`ZDMA_ADDR_W-1:0] pc_dst_addr,
    input  wire [2*`ZDMA_SG_COUNT_W-1:0] pc_word_count,
    input  wire [                   1:0] pc_start,
    input  wire [                   1:0] pc_abort,
    output wire [                   1:0] pc_busy,
    output wire [                   1:0] pc_done,
    output wire [                   1:0] pc_error,
    output wire [  2*`ZDMA_STATUS_W-1:0] pc_status,
    output wire [                   1:0] pc_start_ignored,
    // Arbiter and requesters, for the grant-order model.
    output wire [                   3:0] arb_req,
    output wire [                   3:0] arb_cancel,
    output wire [                   3:0] arb_own,
    output wire [                   3:0] arb_gnt,
    output wire [                   3:0] arb_taken,
    output wire [                   3:0] arb_pending,
    output wire [ `ZDMA_ARB_STATE_W-1:0] arb_state,
    output wire [       `ZDMA_IDX_W-1:0] arb_winner,
    output wire [       `ZDMA_IDX_W-1:0] arb_pointer,
    output wire [     `ZDMA_PHASE_W-1:0] arb_phase,
    output wire                          arb_step_en,
    output wire [4*`ZDMA_HS_STATE_W-1:0] hs_state,
    // The shared AHB-Lite master port.
    output wire [      `ZDMA_ADDR_W-1:0] m_haddr,
    output wire [                   1:0] m_htrans,
    output wire [                   2:0] m_hburst,
    output wire [                   2:0] m_hsize,
    output wire                          m_hwrite,
    output wire [                   3:0] m_hprot,
    output wire [           HDATA_W-1:0] m_hwdata,
    output wire [       `ZDMA_IDX_W-1:0] m_hmaster,
    input  wire [           HDATA_W-1:0] m_hrdata,
    input  wire                          m_hready,
    input  wire                          m_hresp
);

  localparam NREQ = 4;
  localparam COUNT_W = `ZDMA_SG_COUNT_W;

  // Each requester's master outputs, flattened for the multiplexer, requester i at [i*W +: W].
  wire [                     NREQ*`ZDMA_ADDR_W-1:0] req_haddr;
  wire [                                NREQ*2-1:0] req_htrans;
  wire [                                NREQ*3-1:0] req_hburst;
  wire [                                NREQ*3-1:0] req_hsize;
  wire [                                  NREQ-1:0] req_hwrite;
  wire [                                NREQ*4-1:0] req_hprot;
  wire [                          NREQ*HDATA_W-1:0] req_hwdata;
  // The channels' control and master states (requesters 1 to 3), for the channel checkers.
  wire [NREQ*`ZDMA_CTL_STATE_W-1:`ZDMA_CTL_STATE_W] req_ctl_state;
  wire [NREQ*`ZDMA_MST_STATE_W-1:`ZDMA_MST_STATE_W] req_mst_state;

  assign sg_hprot = req_hprot[3:0];

  zdma_sg #(
      .HDATA_W    (HDATA_W),
      .COMPLETED_W(COMPLETED_W)
  ) u_sg (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_addr      (sg_head_addr),
      .start          (sg_start),
      .abort          (sg_abort),
      .busy           (sg_busy),
      .done           (sg_done),
      .error          (sg_error),
      .status         (sg_status),
      .start_ignored  (sg_start_ignored),
      .irq            (sg_irq),
      .completed      (sg_completed),
      .desc_addr      (sg_desc_addr),
      .chan_src_addr  (sc_src_addr),
      .chan_dst_addr  (sc_dst_addr),
      .chan_word_count(sc_word_count),
      .chan_start     (sc_start),
      .chan_abort     (sc_abort),
      .chan_busy      (sc_busy),
      .chan_done      (sc_done),
      .chan_error     (sc_error),
      .chan_status    (sc_status),
      .m_haddr        (req_haddr[0+:`ZDMA_ADDR_W]),
      .m_htrans       (req_htrans[0+:2]),
      .m_hburst       (req_hburst[0+:3]),
      .m_hsize        (req_hsize[0+:3]),
      .m_hwrite       (req_hwrite[0]),
      .m_hprot        (req_hprot[0+:4]),
      .m_hwdata       (req_hwdata[0+:HDATA_W]),
      .m_hrdata       (m_hrdata),
      .m_hready       (m_hready),
      .m_hresp        (m_hresp),
      .arb_req        (arb_req[0]),
      .arb_cancel     (arb_cancel[0]),
      .arb_own        (arb_own[0]),
      .arb_gnt        (arb_gnt[0]),
      .arb_taken      (arb_taken[0]),
      .hs_state       (hs_state[0+:`ZDMA_HS_STATE_W]),
      .sg_state       (sg_state)
  );

  zdma_chan #(
      .HDATA_W  (HDATA_W),
      .BURST_MAX(BURST_MAX),
      .COUNT_W  (COUNT_W)
  ) u_sg_chan (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_addr     (sc_src_addr),
      .dst_addr     (sc_dst_addr),
      .word_count   (sc_word_count),
      .start        (sc_start),
      .abort        (sc_abort),
      .done         (sc_done),
      .error        (sc_error),
      .status       (sc_status),
      .busy         (sc_busy),
      .start_ignored(sc_start_ignored),
      .m_haddr      (req_haddr[`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
      .m_htrans     (req_htrans[2+:2]),
      .m_hburst     (req_hburst[3+:3]),
      .m_hsize      (req_hsize[3+:3]),
      .m_hwrite     (req_hwrite[1]),
      .m_hprot      (req_hprot[4+:4]),
      .m_hwdata     (req_hwdata[HDATA_W+:HDATA_W]),
      .m_hrdata     (m_hrdata),
      .m_hready     (m_hready),
      .m_hresp      (m_hresp),
      .arb_req      (arb_req[1]),
      .arb_cancel   (arb_cancel[1]),
      .arb_own      (arb_own[1]),
      .arb_gnt      (arb_gnt[1]),
      .arb_taken    (arb_taken[1]),
      .hs_state     (hs_state[`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W]),
      .ctl_state    (req_ctl_state[`ZDMA_CTL_STATE_W+:`ZDMA_CTL_STATE_W]),
      .mst_state    (req_mst_state[`ZDMA_MST_STATE_W+:`ZDMA_MST_STATE_W])
  );

  genvar plain;
  generate
    for (plain = 0; plain < 2; plain = plain + 1) begin : g_plain
      zdma_chan #(
          .HDATA_W  (HDATA_W),
          .BURST_MAX(BURST_MAX),
          .COUNT_W  (COUNT_W)
      ) u_chan (
          .clk          (clk),
          .rst_n        (rst_n),
          .src_addr     (pc_src_addr[plain*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
          .dst_addr     (pc_dst_addr[plain*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
          .word_count   (pc_word_count[plain*COUNT_W+:COUNT_W]),
          .start        (pc_start[plain]),
          .abort        (pc_abort[plain]),
          .done         (pc_done[plain]),
          .error        (pc_error[plain]),
          .status       (pc_status[plain*`ZDMA_STATUS_W+:`ZDMA_STATUS_W]),
          .busy         (pc_busy[plain]),
          .start_ignored(pc_start_ignored[plain]),
          .m_haddr      (req_haddr[(plain+2)*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
          .m_htrans     (req_htrans[(plain+2)*2+:2]),
          .m_hburst     (req_hburst[(plain+2)*3+:3]),
          .m_hsize      (req_hsize[(plain+2)*3+:3]),
          .m_hwrite     (req_hwrite[plain+2]),
          .m_hprot      (req_hprot[(plain+2)*4+:4]),
          .m_hwdata     (req_hwdata[(plain+2)*HDATA_W+:HDATA_W]),
          .m_hrdata     (m_hrdata),
          .m_hready     (m_hready),
          .m_hresp      (m_hresp),
          .arb_req      (arb_req[plain+2]),
          .arb_cancel   (arb_cancel[plain+2]),
          .arb_own      (arb_own[plain+2]),
          .arb_gnt      (arb_gnt[plain+2]),
          .arb_taken    (arb_taken[plain+2]),
          .hs_state     (hs_state[(plain+2)*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W]),
          .ctl_state    (req_ctl_state[(plain+2)*`ZDMA_CTL_STATE_W+:`ZDMA_CTL_STATE_W]),
          .mst_state    (req_mst_state[(plain+2)*`ZDMA_MST_STATE_W+:`ZDMA_MST_STATE_W])
      );
    end
  endgenerate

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

  // Checkers with no bind of their own: the pair checker (no stuck requester, one owner, L_RG)
  // on the arbiter's vectors, and the channel checker on each channel, in this arbiter's context.
  zdma_pair_chk #(
      .NREQ     (NREQ),
      .GATE_DIV (GATE_DIV),
      .BURST_MAX(BURST_MAX)
  ) u_pair_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .cg_en    (cg_en),
      .step_en  (arb_step_en),
      .arb_state(arb_state),
      .hs_state (hs_state),
      .req      (arb_req),
      .cancel   (arb_cancel),
      .own      (arb_own),
      .gnt      (arb_gnt),
      .taken    (arb_taken),
      .pending  (arb_pending)
  );

  wire [  3*`ZDMA_ADDR_W-1:0] chk_src = {pc_src_addr, sc_src_addr};
  wire [  3*`ZDMA_ADDR_W-1:0] chk_dst = {pc_dst_addr, sc_dst_addr};
  wire [       3*COUNT_W-1:0] chk_count = {pc_word_count, sc_word_count};
  wire [               3-1:0] chk_start = {pc_start, sc_start};
  wire [               3-1:0] chk_abort = {pc_abort, sc_abort};
  wire [               3-1:0] chk_done = {pc_done, sc_done};
  wire [               3-1:0] chk_error = {pc_error, sc_error};
  wire [3*`ZDMA_STATUS_W-1:0] chk_status = {pc_status, sc_status};
  wire [               3-1:0] chk_busy = {pc_busy, sc_busy};
  wire [               3-1:0] chk_start_ignored = {pc_start_ignored, sc_start_ignored};

  genvar chan;
  for (chan = 1; chan < NREQ; chan = chan + 1) begin : g_chan_chk
    zdma_chan_chk #(
        .HDATA_W  (HDATA_W),
        .BURST_MAX(BURST_MAX),
        .COUNT_W  (COUNT_W),
        .GATE_DIV (GATE_DIV),
        .NREQ     (NREQ)
    ) u_chan_chk (
        .clk          (clk),
        .rst_n        (rst_n),
        .src_addr     (chk_src[(chan-1)*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
        .dst_addr     (chk_dst[(chan-1)*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
        .word_count   (chk_count[(chan-1)*COUNT_W+:COUNT_W]),
        .start        (chk_start[chan-1]),
        .abort_pin    (chk_abort[chan-1]),
        .done         (chk_done[chan-1]),
        .error        (chk_error[chan-1]),
        .status       (chk_status[(chan-1)*`ZDMA_STATUS_W+:`ZDMA_STATUS_W]),
        .busy         (chk_busy[chan-1]),
        .start_ignored(chk_start_ignored[chan-1]),
        .m_haddr      (req_haddr[chan*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]),
        .m_htrans     (req_htrans[chan*2+:2]),
        .m_hburst     (req_hburst[chan*3+:3]),
        .m_hsize      (req_hsize[chan*3+:3]),
        .m_hwrite     (req_hwrite[chan]),
        .m_hprot      (req_hprot[chan*4+:4]),
        .m_hwdata     (req_hwdata[chan*HDATA_W+:HDATA_W]),
        .m_hready     (m_hready),
        .m_hresp      (m_hresp),
        .arb_req      (arb_req[chan]),
        .arb_cancel   (arb_cancel[chan]),
        .arb_own      (arb_own[chan]),
        .arb_gnt      (arb_gnt[chan]),
        .arb_taken    (arb_taken[chan]),
        .hs_state     (hs_state[chan*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W]),
        .ctl_state    (req_ctl_state[chan*`ZDMA_CTL_STATE_W+:`ZDMA_CTL_STATE_W]),
        .mst_state    (req_mst_state[chan*`ZDMA_MST_STATE_W+:`ZDMA_MST_STATE_W])
    );
  end
endmodule
