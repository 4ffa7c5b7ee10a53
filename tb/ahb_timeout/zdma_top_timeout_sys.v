// System test wrapper: zdma_ahb_timeout between zdma_top's AHB-Lite master port and one slave,
// the timeout block being the only slave of zdma_top's bus. A test wrapper, not part of the RTL.
`include "zdma_defs.vh"
module zdma_top_timeout_sys #(
    parameter NREQ        = 4,
    parameter GATE_DIV    = 2,
    parameter HDATA_W     = 32,
    parameter BURST_MAX   = 16,
    parameter HANG_CYC    = 64,
    parameter COUNT_W     = 16,
    parameter TIMEOUT_CYC = 16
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
    output wire                           hang,
    input  wire                           hang_clear,
    output wire [          9*NREQ+14-1:0] frozen_state,
    output wire                           slv_hsel,
    output wire [       `ZDMA_ADDR_W-1:0] slv_haddr,
    output wire [                    1:0] slv_htrans,
    output wire                           slv_hwrite,
    output wire [                    2:0] slv_hsize,
    output wire [                    2:0] slv_hburst,
    output wire [                    3:0] slv_hprot,
    output wire [            HDATA_W-1:0] slv_hwdata,
    output wire                           slv_hready,
    input  wire                           slv_hreadyout,
    input  wire                           slv_hresp,
    input  wire [            HDATA_W-1:0] slv_hrdata,
    output wire [        `ZDMA_IDX_W-1:0] bus_hmaster,
    output wire                           blocked,
    output wire                           timeout_flag,
    input  wire                           timeout_clear,
    output wire [                    7:0] timeout_count,
    output wire [       `ZDMA_ADDR_W-1:0] timeout_addr,
    output wire                           timeout_write,
    output wire [        `ZDMA_IDX_W-1:0] timeout_master
);
  wire [`ZDMA_ADDR_W-1:0] bus_haddr;
  wire [             1:0] bus_htrans;
  wire [             2:0] bus_hburst;
  wire [             2:0] bus_hsize;
  wire                    bus_hwrite;
  wire [             3:0] bus_hprot;
  wire [     HDATA_W-1:0] bus_hwdata;
  wire [     HDATA_W-1:0] bus_hrdata;
  wire                    bus_hreadyout;
  wire                    bus_hresp;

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
      .m_haddr      (bus_haddr),
      .m_htrans     (bus_htrans),
      .m_hburst     (bus_hburst),
      .m_hsize      (bus_hsize),
      .m_hwrite     (bus_hwrite),
      .m_hprot      (bus_hprot),
      .m_hwdata     (bus_hwdata),
      .m_hmaster    (bus_hmaster),
      .m_hrdata     (bus_hrdata),
      .m_hready     (bus_hreadyout),
      .m_hresp      (bus_hresp),
      .hang         (hang),
      .hang_clear   (hang_clear),
      .frozen_state (frozen_state)
  );

  // The only slave of zdma_top's bus: always selected, its HREADYOUT is the bus's HREADY.
  zdma_ahb_timeout #(
      .HDATA_W    (HDATA_W),
      .TIMEOUT_CYC(TIMEOUT_CYC)
  ) u_zdma_ahb_timeout (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_hsel        (1'b1),
      .s_haddr       (bus_haddr),
      .s_htrans      (bus_htrans),
      .s_hwrite      (bus_hwrite),
      .s_hsize       (bus_hsize),
      .s_hburst      (bus_hburst),
      .s_hprot       (bus_hprot),
      .s_hwdata      (bus_hwdata),
      .s_hmaster     (bus_hmaster),
      .s_hready      (bus_hreadyout),
      .s_hreadyout   (bus_hreadyout),
      .s_hresp       (bus_hresp),
      .s_hrdata      (bus_hrdata),
      .m_hsel        (slv_hsel),
      .m_haddr       (slv_haddr),
      .m_htrans      (slv_htrans),
      .m_hwrite      (slv_hwrite),
      .m_hsize       (slv_hsize),
      .m_hburst      (slv_hburst),
      .m_hprot       (slv_hprot),
      .m_hwdata      (slv_hwdata),
      .m_hready      (slv_hready),
      .m_hreadyout   (slv_hreadyout),
      .m_hresp       (slv_hresp),
      .m_hrdata      (slv_hrdata),
      .blocked       (blocked),
      .timeout_flag  (timeout_flag),
      .timeout_clear (timeout_clear),
      .timeout_count (timeout_count),
      .timeout_addr  (timeout_addr),
      .timeout_write (timeout_write),
      .timeout_master(timeout_master)
  );
endmodule
