// Unit-test wrapper: zdma_sg in front of one zdma_chan, both on one zdma_arb at NREQ 2 (requester 0
// the fetcher, 1 its channel) and one zdma_ahb_mux to a single AHB-Lite port, with the channel and
// pair checkers in this arbiter's context. A test wrapper, not part of the RTL.
`include "zdma_sg_defs.vh"
module zdma_sg_tb #(
    parameter HDATA_W     = 32,
    parameter BURST_MAX   = 16,
    parameter GATE_DIV    = 2,
    parameter COMPLETED_W = 16
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         cg_en,
    input  wire [     `ZDMA_ADDR_W-1:0] head_addr,
    input  wire                         start,
    input  wire                         abort,
    output wire                         busy,
    output wire                         done,
    output wire                         error,
    output wire [`ZDMA_SG_STATUS_W-1:0] status,
    output wire                         start_ignored,
    output wire                         irq,
    output wire [      COMPLETED_W-1:0] completed,
    output wire [     `ZDMA_ADDR_W-1:0] desc_addr,
    output wire [ `ZDMA_SG_STATE_W-1:0] sg_state,
    output wire [ `ZDMA_HS_STATE_W-1:0] sg_hs_state,
    // The channel's pins, as the fetcher drives and sees them.
    output wire [     `ZDMA_ADDR_W-1:0] chan_src_addr,
    output wire [     `ZDMA_ADDR_W-1:0] chan_dst_addr,
    output wire [ `ZDMA_SG_COUNT_W-1:0] chan_word_count,
    output wire                         chan_start,
    output wire                         chan_abort,
    output wire                         chan_busy,
    output wire                         chan_done,
    output wire                         chan_error,
    output wire [   `ZDMA_STATUS_W-1:0] chan_status,
    output wire                         chan_start_ignored,
    output wire [ `ZDMA_HS_STATE_W-1:0] chan_hs_state,
    // The arbiter: bit 0 the fetcher, bit 1 the channel.
    output wire [                  1:0] arb_req,
    output wire [                  1:0] arb_own,
    output wire [                  1:0] arb_gnt,
    output wire [`ZDMA_ARB_STATE_W-1:0] arb_state,
    output wire                         arb_step_en,
    output wire [    `ZDMA_PHASE_W-1:0] arb_phase,
    output wire [      `ZDMA_IDX_W-1:0] arb_winner,
    output wire [      `ZDMA_IDX_W-1:0] arb_pointer,
    // The fetcher's own HPROT: the multiplexer drives a constant on the shared port.
    output wire [                  3:0] sg_hprot,
    // The one AHB-Lite master port.
    output wire [     `ZDMA_ADDR_W-1:0] m_haddr,
    output wire [                  1:0] m_htrans,
    output wire [                  2:0] m_hburst,
    output wire [                  2:0] m_hsize,
    output wire                         m_hwrite,
    output wire [                  3:0] m_hprot,
    output wire [          HDATA_W-1:0] m_hwdata,
    output wire [      `ZDMA_IDX_W-1:0] m_hmaster,
    input  wire [          HDATA_W-1:0] m_hrdata,
    input  wire                         m_hready,
    input  wire                         m_hresp
);

  localparam NREQ = 2;
  // The fetch is the fetcher's longest tenure: 4 beats at HDATA_W 32, 2 at 64.
  localparam FETCH_BEATS = (HDATA_W == 64) ? 2 : 4;
  localparam TENURE_BEATS = (BURST_MAX > FETCH_BEATS) ? BURST_MAX : FETCH_BEATS;

  wire [             NREQ-1:0] arb_cancel;
  wire [             NREQ-1:0] arb_taken;
  wire [             NREQ-1:0] arb_pending;

  wire [     `ZDMA_ADDR_W-1:0] sg_haddr;
  wire [                  1:0] sg_htrans;
  wire [                  2:0] sg_hburst;
  wire [                  2:0] sg_hsize;
  wire                         sg_hwrite;
  wire [          HDATA_W-1:0] sg_hwdata;
  wire [     `ZDMA_ADDR_W-1:0] ch_haddr;
  wire [                  1:0] ch_htrans;
  wire [                  2:0] ch_hburst;
  wire [                  2:0] ch_hsize;
  wire                         ch_hwrite;
  wire [                  3:0] ch_hprot;
  wire [          HDATA_W-1:0] ch_hwdata;
  wire [`ZDMA_CTL_STATE_W-1:0] ch_ctl_state;
  wire [`ZDMA_MST_STATE_W-1:0] ch_mst_state;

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
      .m_haddr        (sg_haddr),
      .m_htrans       (sg_htrans),
      .m_hburst       (sg_hburst),
      .m_hsize        (sg_hsize),
      .m_hwrite       (sg_hwrite),
      .m_hprot        (sg_hprot),
      .m_hwdata       (sg_hwdata),
      .m_hrdata       (m_hrdata),
      .m_hready       (m_hready),
      .m_hresp        (m_hresp),
      .arb_req        (arb_req[0]),
      .arb_cancel     (arb_cancel[0]),
      .arb_own        (arb_own[0]),
      .arb_gnt        (arb_gnt[0]),
      .arb_taken      (arb_taken[0]),
      .hs_state       (sg_hs_state),
      .sg_state       (sg_state)
  );

  zdma_chan #(
      .HDATA_W  (HDATA_W),
      .BURST_MAX(BURST_MAX),
      .COUNT_W  (`ZDMA_SG_COUNT_W)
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
      .m_haddr      (ch_haddr),
      .m_htrans     (ch_htrans),
      .m_hburst     (ch_hburst),
      .m_hsize      (ch_hsize),
      .m_hwrite     (ch_hwrite),
      .m_hprot      (ch_hprot),
      .m_hwdata     (ch_hwdata),
      .m_hrdata     (m_hrdata),
      .m_hready     (m_hready),
      .m_hresp      (m_hresp),
      .arb_req      (arb_req[1]),
      .arb_cancel   (arb_cancel[1]),
      .arb_own      (arb_own[1]),
      .arb_gnt      (arb_gnt[1]),
      .arb_taken    (arb_taken[1]),
      .hs_state     (chan_hs_state),
      .ctl_state    (ch_ctl_state),
      .mst_state    (ch_mst_state)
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
      .s_haddr  ({ch_haddr, sg_haddr}),
      .s_htrans ({ch_htrans, sg_htrans}),
      .s_hburst ({ch_hburst, sg_hburst}),
      .s_hsize  ({ch_hsize, sg_hsize}),
      .s_hwrite ({ch_hwrite, sg_hwrite}),
      .s_hwdata ({ch_hwdata, sg_hwdata}),
      .m_haddr  (m_haddr),
      .m_htrans (m_htrans),
      .m_hburst (m_hburst),
      .m_hsize  (m_hsize),
      .m_hwrite (m_hwrite),
      .m_hprot  (m_hprot),
      .m_hwdata (m_hwdata),
      .m_hmaster(m_hmaster)
  );

  // No stuck requester, one owner and L_RG, with T the longest zero-wait tenure of either.
  zdma_pair_chk #(
      .NREQ     (NREQ),
      .GATE_DIV (GATE_DIV),
      .BURST_MAX(TENURE_BEATS)
  ) u_pair_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .cg_en    (cg_en),
      .step_en  (arb_step_en),
      .arb_state(arb_state),
      .hs_state ({chan_hs_state, sg_hs_state}),
      .req      (arb_req),
      .cancel   (arb_cancel),
      .own      (arb_own),
      .gnt      (arb_gnt),
      .taken    (arb_taken),
      .pending  (arb_pending)
  );

  // The channel checker assumes no other tenure longer than its own BURST_MAX + 1 cycles
  // (abort-to-idle); the fetch is longer at BURST_MAX below the fetch's beats.
  generate
    if (BURST_MAX >= FETCH_BEATS) begin : g_chan_chk
      zdma_chan_chk #(
          .HDATA_W  (HDATA_W),
          .BURST_MAX(BURST_MAX),
          .COUNT_W  (`ZDMA_SG_COUNT_W),
          .GATE_DIV (GATE_DIV),
          .NREQ     (NREQ)
      ) u_chan_chk (
          .clk          (clk),
          .rst_n        (rst_n),
          .src_addr     (chan_src_addr),
          .dst_addr     (chan_dst_addr),
          .word_count   (chan_word_count),
          .start        (chan_start),
          .abort_pin    (chan_abort),
          .done         (chan_done),
          .error        (chan_error),
          .status       (chan_status),
          .busy         (chan_busy),
          .start_ignored(chan_start_ignored),
          .m_haddr      (ch_haddr),
          .m_htrans     (ch_htrans),
          .m_hburst     (ch_hburst),
          .m_hsize      (ch_hsize),
          .m_hwrite     (ch_hwrite),
          .m_hprot      (ch_hprot),
          .m_hwdata     (ch_hwdata),
          .m_hready     (m_hready),
          .m_hresp      (m_hresp),
          .arb_req      (arb_req[1]),
          .arb_cancel   (arb_cancel[1]),
          .arb_own      (arb_own[1]),
          .arb_gnt      (arb_gnt[1]),
          .arb_taken    (arb_taken[1]),
          .hs_state     (chan_hs_state),
          .ctl_state    (ch_ctl_state),
          .mst_state    (ch_mst_state)
      );
    end
  endgenerate

endmodule
