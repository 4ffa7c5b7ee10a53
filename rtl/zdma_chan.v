// zdma_chan: one AHB-Lite DMA channel with pin control: the request handshake, the transfer
// control, the AHB-Lite master and the burst buffer. Used alone it sits behind one zdma_arb at
// NREQ 1; in zdma_top its AHB outputs go through the master multiplexer.
`include "zdma_defs.vh"
module zdma_chan #(
    parameter HDATA_W   = 32,
    parameter BURST_MAX = 16,
    parameter COUNT_W   = 16
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [     `ZDMA_ADDR_W-1:0] src_addr,
    input  wire [     `ZDMA_ADDR_W-1:0] dst_addr,
    input  wire [          COUNT_W-1:0] word_count,
    input  wire                         start,
    input  wire                         abort,
    output wire                         done,
    output wire                         error,
    output wire [   `ZDMA_STATUS_W-1:0] status,
    output wire                         busy,
    output wire                         start_ignored,
    output wire [     `ZDMA_ADDR_W-1:0] m_haddr,
    output wire [                  1:0] m_htrans,
    output wire [                  2:0] m_hburst,
    output wire [                  2:0] m_hsize,
    output wire                         m_hwrite,
    output wire [                  3:0] m_hprot,
    output wire [          HDATA_W-1:0] m_hwdata,
    input  wire [          HDATA_W-1:0] m_hrdata,
    input  wire                         m_hready,
    input  wire                         m_hresp,
    output wire                         arb_req,
    output wire                         arb_cancel,
    output wire                         arb_own,
    input  wire                         arb_gnt,
    input  wire                         arb_taken,
    output wire [ `ZDMA_HS_STATE_W-1:0] hs_state,
    output wire [`ZDMA_CTL_STATE_W-1:0] ctl_state,
    output wire [`ZDMA_MST_STATE_W-1:0] mst_state
);

  // Parameter ranges: an illegal value instantiates a module that does not exist.
  generate
    if (HDATA_W != 32 && HDATA_W != 64) begin : g_bad_hdata_w
      zdma_chan_illegal_HDATA_W u_bad ();
    end
    if (BURST_MAX < 1 || BURST_MAX > 16) begin : g_bad_burst_max
      zdma_chan_illegal_BURST_MAX u_bad ();
    end
    if (COUNT_W < 1 || COUNT_W > 16) begin : g_bad_count_w
      zdma_chan_illegal_COUNT_W u_bad ();
    end
  endgenerate

  // A beat count runs 1 to BURST_MAX, a beat index 0 to BURST_MAX-1.
  localparam BEAT_W = $clog2(BURST_MAX + 1);
  localparam IDX_W = (BURST_MAX > 1) ? $clog2(BURST_MAX) : 1;

  wire                    need;
  wire                    abort_active;
  wire                    grant_take;
  wire                    burst_end;
  wire                    bus_error;
  wire                    cmd_write;
  wire [`ZDMA_ADDR_W-1:0] cmd_addr;
  wire [      BEAT_W-1:0] cmd_beats;
  wire [             2:0] cmd_hburst;
  wire                    buf_wr_en;
  wire [       IDX_W-1:0] buf_wr_addr;
  wire [     HDATA_W-1:0] buf_wr_data;
  wire                    buf_rd_en;
  wire [       IDX_W-1:0] buf_rd_addr;
  wire [     HDATA_W-1:0] buf_rd_data;

  zdma_req_hs u_req_hs (
      .clk       (clk),
      .rst_n     (rst_n),
      .need      (need),
      .abort     (abort_active),
      .burst_end (burst_end),
      .gnt       (arb_gnt),
      .taken     (arb_taken),
      .req       (arb_req),
      .cancel    (arb_cancel),
      .own       (arb_own),
      .grant_take(grant_take),
      .hs_state  (hs_state)
  );

  zdma_chan_ctl #(
      .HDATA_W  (HDATA_W),
      .BURST_MAX(BURST_MAX),
      .COUNT_W  (COUNT_W),
      .BEAT_W   (BEAT_W)
  ) u_ctl (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_addr     (src_addr),
      .dst_addr     (dst_addr),
      .word_count   (word_count),
      .start        (start),
      .abort        (abort),
      .done         (done),
      .error        (error),
      .status       (status),
      .busy         (busy),
      .start_ignored(start_ignored),
      .need         (need),
      .abort_active (abort_active),
      .hs_state     (hs_state),
      .arb_taken    (arb_taken),
      .grant_take   (grant_take),
      .cmd_write    (cmd_write),
      .cmd_addr     (cmd_addr),
      .cmd_beats    (cmd_beats),
      .cmd_hburst   (cmd_hburst),
      .burst_end    (burst_end),
      .bus_error    (bus_error),
      .ctl_state    (ctl_state)
  );

  zdma_ahb_master #(
      .HDATA_W  (HDATA_W),
      .BURST_MAX(BURST_MAX),
      .BEAT_W   (BEAT_W),
      .IDX_W    (IDX_W)
  ) u_master (
      .clk        (clk),
      .rst_n      (rst_n),
      .grant_take (grant_take),
      .abort      (abort_active),
      .cmd_write  (cmd_write),
      .cmd_addr   (cmd_addr),
      .cmd_beats  (cmd_beats),
      .cmd_hburst (cmd_hburst),
      .burst_end  (burst_end),
      .bus_error  (bus_error),
      .m_haddr    (m_haddr),
      .m_htrans   (m_htrans),
      .m_hburst   (m_hburst),
      .m_hsize    (m_hsize),
      .m_hwrite   (m_hwrite),
      .m_hprot    (m_hprot),
      .m_hwdata   (m_hwdata),
      .m_hrdata   (m_hrdata),
      .m_hready   (m_hready),
      .m_hresp    (m_hresp),
      .buf_wr_en  (buf_wr_en),
      .buf_wr_addr(buf_wr_addr),
      .buf_wr_data(buf_wr_data),
      .buf_rd_en  (buf_rd_en),
      .buf_rd_addr(buf_rd_addr),
      .buf_rd_data(buf_rd_data),
      .mst_state  (mst_state)
  );

  zdma_buf #(
      .DEPTH (BURST_MAX),
      .WIDTH (HDATA_W),
      .ADDR_W(IDX_W)
  ) u_buf (
      .clk    (clk),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(buf_wr_data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

endmodule
