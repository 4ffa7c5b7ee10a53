// Formal bench top of zdma_ahb_timeout: one master, the block and one other slave on the bus, the
// bus's HREADY from the slave of the data phase. Both slaves are free and may hang for ever. The
// assumptions are reset in step 0 and the master's AHB-Lite rules; the checker asserts and covers.
`include "zdma_defs.vh"
module zdma_ahb_timeout_fv #(
    parameter int HDATA_W = 32,
    parameter int TIMEOUT_CYC = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_hsel,
    input logic [`ZDMA_ADDR_W-1:0] s_haddr,
    input logic [             1:0] s_htrans,
    input logic                    s_hwrite,
    input logic [             2:0] s_hsize,
    input logic [             2:0] s_hburst,
    input logic [             3:0] s_hprot,
    input logic [     HDATA_W-1:0] s_hwdata,
    input logic [ `ZDMA_IDX_W-1:0] s_hmaster,
    input logic                    other_hreadyout,
    input logic                    m_hreadyout,
    input logic                    m_hresp,
    input logic [     HDATA_W-1:0] m_hrdata,
    input logic                    timeout_clear
);
  localparam logic [1:0] TR_IDLE = `ZDMA_HTRANS_IDLE;
  localparam logic RESP_ERROR = `ZDMA_HRESP_ERROR;

  logic                    s_hready;
  logic                    s_hreadyout;
  logic                    s_hresp;
  logic [     HDATA_W-1:0] s_hrdata;
  logic                    m_hsel;
  logic [`ZDMA_ADDR_W-1:0] m_haddr;
  logic [             1:0] m_htrans;
  logic                    m_hwrite;
  logic [             2:0] m_hsize;
  logic [             2:0] m_hburst;
  logic [             3:0] m_hprot;
  logic [     HDATA_W-1:0] m_hwdata;
  logic                    m_hready;
  logic                    blocked;
  logic                    timeout_flag;
  logic [             7:0] timeout_count;
  logic [`ZDMA_ADDR_W-1:0] timeout_addr;
  logic                    timeout_write;
  logic [ `ZDMA_IDX_W-1:0] timeout_master;

  // The bus's HREADY multiplexer: the other slave's HREADYOUT while its data phase runs (a
  // transfer accepted with s_hsel low), else the block's.
  logic                    other_dp_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) other_dp_reg <= 1'b0;
    else if (s_hready) other_dp_reg <= !s_hsel && s_htrans[1];
  end
  assign s_hready = other_dp_reg ? other_hreadyout : s_hreadyout;

  zdma_ahb_timeout #(
      .HDATA_W    (HDATA_W),
      .TIMEOUT_CYC(TIMEOUT_CYC)
  ) u_zdma_ahb_timeout (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_hsel        (s_hsel),
      .s_haddr       (s_haddr),
      .s_htrans      (s_htrans),
      .s_hwrite      (s_hwrite),
      .s_hsize       (s_hsize),
      .s_hburst      (s_hburst),
      .s_hprot       (s_hprot),
      .s_hwdata      (s_hwdata),
      .s_hmaster     (s_hmaster),
      .s_hready      (s_hready),
      .s_hreadyout   (s_hreadyout),
      .s_hresp       (s_hresp),
      .s_hrdata      (s_hrdata),
      .m_hsel        (m_hsel),
      .m_haddr       (m_haddr),
      .m_htrans      (m_htrans),
      .m_hwrite      (m_hwrite),
      .m_hsize       (m_hsize),
      .m_hburst      (m_hburst),
      .m_hprot       (m_hprot),
      .m_hwdata      (m_hwdata),
      .m_hready      (m_hready),
      .m_hreadyout   (m_hreadyout),
      .m_hresp       (m_hresp),
      .m_hrdata      (m_hrdata),
      .blocked       (blocked),
      .timeout_flag  (timeout_flag),
      .timeout_clear (timeout_clear),
      .timeout_count (timeout_count),
      .timeout_addr  (timeout_addr),
      .timeout_write (timeout_write),
      .timeout_master(timeout_master)
  );

  // Formal-only step marker: its initial value defines step 0 of every trace.
  logic init_step_reg = 1'b1;
  always_ff @(posedge clk) init_step_reg <= 1'b0;

  // Reset in step 0; afterwards rst_n is free, so a reset in operation is part of the proof.
  always_comb if (init_step_reg) f_reset_step0 : assume (!rst_n);

  // The address phase of the previous cycle, and whether the bus held it (HREADY low).
  logic                    held_reg;
  logic                    err_first_reg;
  logic                    hsel_reg;
  logic [`ZDMA_ADDR_W-1:0] haddr_reg;
  logic [             1:0] htrans_reg;
  logic                    hwrite_reg;
  logic [             2:0] hsize_reg;
  logic [             2:0] hburst_reg;
  logic [             3:0] hprot_reg;
  logic [ `ZDMA_IDX_W-1:0] hmaster_reg;
  always_ff @(posedge clk) begin
    held_reg      <= rst_n && s_htrans != TR_IDLE && !s_hready;
    err_first_reg <= s_hresp == RESP_ERROR && !s_hready;
    hsel_reg      <= s_hsel;
    haddr_reg     <= s_haddr;
    htrans_reg    <= s_htrans;
    hwrite_reg    <= s_hwrite;
    hsize_reg     <= s_hsize;
    hburst_reg    <= s_hburst;
    hprot_reg     <= s_hprot;
    hmaster_reg   <= s_hmaster;
  end
  wire address_held = s_hsel == hsel_reg && s_haddr == haddr_reg && s_htrans == htrans_reg
      && s_hwrite == hwrite_reg && s_hsize == hsize_reg && s_hburst == hburst_reg
      && s_hprot == hprot_reg && s_hmaster == hmaster_reg;

  // AHB-Lite master, one master on the bus: a transfer or BUSY presented while HREADY is low is
  // held, address, control and master index, until HREADY is high; after the first cycle of an
  // ERROR response the master may cancel it to IDLE instead.
  m_address_held_in_wait :
  assume property (@(posedge clk) disable iff (!rst_n)
      !held_reg || address_held || (err_first_reg && s_htrans == TR_IDLE));
  // Strengthening invariants for k-induction, proven in the pdr tasks and never assumed. They
  // tie the design's registers (by hierarchical reference: the pending slave, the wait count and
  // the recorded transfer) to the checker's records of the same things, and the data phases of
  // the two slaves to each other.
  localparam int CHK_WAIT_W = $clog2(TIMEOUT_CYC + 3);
  wire dut_pending = u_zdma_ahb_timeout.pending_reg;
  wire [CHK_WAIT_W-1:0] dut_wait = CHK_WAIT_W'(u_zdma_ahb_timeout.wait_reg);
  wire [`ZDMA_ADDR_W-1:0] dut_rec_addr = u_zdma_ahb_timeout.rec_addr_reg;
  wire dut_rec_write = u_zdma_ahb_timeout.rec_write_reg;
  wire [`ZDMA_IDX_W-1:0] dut_rec_master = u_zdma_ahb_timeout.rec_master_reg;
  wire chk_bus_dp = u_zdma_ahb_timeout.u_zdma_ahb_timeout_chk.bus_dp_reg;
  wire chk_slave_dp = u_zdma_ahb_timeout.u_zdma_ahb_timeout_chk.slave_dp_reg;
  wire [CHK_WAIT_W-1:0] chk_wait = u_zdma_ahb_timeout.u_zdma_ahb_timeout_chk.wait_reg;
  wire chk_slave_legal = u_zdma_ahb_timeout.u_zdma_ahb_timeout_chk.slave_legal_now;
  wire [`ZDMA_ADDR_W-1:0] chk_rec_addr = u_zdma_ahb_timeout.u_zdma_ahb_timeout_chk.rec_addr_reg;
  wire chk_rec_write = u_zdma_ahb_timeout.u_zdma_ahb_timeout_chk.rec_write_reg;
  wire [`ZDMA_IDX_W-1:0] chk_rec_master = u_zdma_ahb_timeout.u_zdma_ahb_timeout_chk.rec_master_reg;
  logic recorded_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) recorded_reg <= 1'b0;
    else if (s_hsel && s_htrans[1] && s_hready) recorded_reg <= 1'b1;
  end
  always_comb begin
    if (rst_n && !init_step_reg) begin
      inv_pending : assert (dut_pending == chk_slave_dp);
      inv_wait : assert (blocked || dut_wait == chk_wait);
      inv_one_dp : assert (!(other_dp_reg && chk_bus_dp));
      inv_recorded : assert (!chk_bus_dp || recorded_reg);
      if (recorded_reg)
        inv_record :
        assert (dut_rec_addr == chk_rec_addr && dut_rec_write == chk_rec_write
                && dut_rec_master == chk_rec_master);
      inv_pass_dp : assert (blocked || !chk_slave_legal || chk_bus_dp == chk_slave_dp);
    end
  end
endmodule
