// System test wrapper: zdma_cg_ctl drives zdma_top's cg_en. The channels' request pulses, taken by
// hierarchical reference to zdma_top's chan_req, are its wake requests; the channels' busy pins its
// activity (ACT_BUSY 1) or nothing (ACT_BUSY 0, wake only). A test wrapper, not part of the RTL.
`include "zdma_defs.vh"
module zdma_top_cg_sys #(
    parameter NREQ      = 4,
    parameter GATE_DIV  = 2,
    parameter HDATA_W   = 32,
    parameter BURST_MAX = 16,
    parameter HANG_CYC  = 64,
    parameter COUNT_W   = 16,
    parameter IDLE_CYC  = 4,
    parameter ACT_BUSY  = 1
) (
    input  wire                           clk,
    input  wire                           rst_n,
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
    output wire [          9*NREQ+14-1:0] frozen_state,
    input  wire                           force_on,
    input  wire                           idle_off,
    input  wire                           test_en,
    output wire                           gclk,
    output wire                           gate_en,
    output wire [                    1:0] cg_mode,
    output wire                           cg_running,
    output wire                           cg_en,
    output wire [               NREQ-1:0] wake_pending,
    output wire [               NREQ-1:0] wake
);
  wire [NREQ-1:0] activity = (ACT_BUSY != 0) ? busy : {NREQ{1'b0}};

  // The request pulses of the channels' requesters, inside zdma_top.
  assign wake = u_zdma_top.chan_req;

  zdma_cg_ctl #(
      .NACT    (NREQ),
      .NWAKE   (NREQ),
      .DIV     (GATE_DIV),
      .IDLE_CYC(IDLE_CYC)
  ) u_zdma_cg_ctl (
      .clk         (clk),
      .rst_n       (rst_n),
      .activity    (activity),
      .wake        (wake),
      .force_on    (force_on),
      .idle_off    (idle_off),
      .test_en     (test_en),
      .gclk        (gclk),
      .gate_en     (gate_en),
      .mode        (cg_mode),
      .running     (cg_running),
      .cg_en       (cg_en),
      .wake_pending(wake_pending)
  );

  zdma_top #(
      .NREQ     (NREQ),
      .GATE_DIV (GATE_DIV),
      .HDATA_W  (HDATA_W),
      .BURST_MAX(BURST_MAX),
      .HANG_CYC (HANG_CYC),
      .COUNT_W  (COUNT_W)
  ) u_zdma_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .cg_en        (cg_en),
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
      .m_haddr      (m_haddr),
      .m_htrans     (m_htrans),
      .m_hburst     (m_hburst),
      .m_hsize      (m_hsize),
      .m_hwrite     (m_hwrite),
      .m_hprot      (m_hprot),
      .m_hwdata     (m_hwdata),
      .m_hmaster    (m_hmaster),
      .m_hrdata     (m_hrdata),
      .m_hready     (m_hready),
      .m_hresp      (m_hresp),
      .hang         (hang),
      .hang_clear   (hang_clear),
      .frozen_state (frozen_state)
  );
endmodule
