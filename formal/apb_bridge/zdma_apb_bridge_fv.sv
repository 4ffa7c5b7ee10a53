// zdma_apb_bridge_fv: formal bench top of the AHB-Lite to APB4 bridge. The bridge is the only slave
// on its AHB-Lite bus, so HREADY is its own HREADYOUT; the master keeps the AHB-Lite master rules,
// the APB slaves and pclken are free. The bound checker carries the assertions and covers.
module zdma_apb_bridge_fv #(
    parameter NAPB = 4,
    // 0: the default map; 1: overlapping regions, a base and a size off the word grid, a region
    // running past 2^32 and one ending at it (NAPB 2 or 4).
    parameter MAP  = 0
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_hsel,
    input wire [       31:0] s_haddr,
    input wire [        1:0] s_htrans,
    input wire               s_hwrite,
    input wire [        2:0] s_hsize,
    input wire [        2:0] s_hburst,
    input wire [        3:0] s_hprot,
    input wire [       31:0] s_hwdata,
    input wire [NAPB*32-1:0] m_prdata,
    input wire [   NAPB-1:0] m_pready,
    input wire [   NAPB-1:0] m_pslverr,
    input wire               pclken
);
  localparam [127:0] MAP1_BASE = {32'h8000_0000, 32'hFFFF_FF00, 32'h4000_1000, 32'h4000_0002};
  localparam [127:0] MAP1_SIZE = {32'h8000_0000, 32'h0000_1000, 32'h0000_2000, 32'h0000_1FFE};

  function [NAPB*32-1:0] default_base;
    input integer count;
    integer k;
    begin
      default_base = {NAPB * 32{1'b0}};
      for (k = 0; k < count; k = k + 1) default_base[32*k+:32] = 32'h4000_0000 + k * 32'h1000;
    end
  endfunction

  localparam [NAPB*32-1:0] APB_BASE = MAP == 1 ? MAP1_BASE[NAPB*32-1:0] : default_base(NAPB);
  localparam [NAPB*32-1:0] APB_SIZE = MAP == 1 ? MAP1_SIZE[NAPB*32-1:0] : {NAPB{32'h0000_1000}};

  wire            s_hready;
  wire            s_hreadyout;
  wire            s_hresp;
  wire [    31:0] s_hrdata;
  wire [NAPB-1:0] m_psel;
  wire            m_penable;
  wire [    31:0] m_paddr;
  wire            m_pwrite;
  wire [    31:0] m_pwdata;
  wire [     3:0] m_pstrb;
  wire [     2:0] m_pprot;

  // A single slave on the bus: HREADY is its HREADYOUT.
  assign s_hready = s_hreadyout;

  zdma_apb_bridge #(
      .NAPB    (NAPB),
      .APB_BASE(APB_BASE),
      .APB_SIZE(APB_SIZE)
  ) u_zdma_apb_bridge (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_hsel     (s_hsel),
      .s_haddr    (s_haddr),
      .s_htrans   (s_htrans),
      .s_hwrite   (s_hwrite),
      .s_hsize    (s_hsize),
      .s_hburst   (s_hburst),
      .s_hprot    (s_hprot),
      .s_hwdata   (s_hwdata),
      .s_hready   (s_hready),
      .s_hreadyout(s_hreadyout),
      .s_hresp    (s_hresp),
      .s_hrdata   (s_hrdata),
      .m_psel     (m_psel),
      .m_penable  (m_penable),
      .m_paddr    (m_paddr),
      .m_pwrite   (m_pwrite),
      .m_pwdata   (m_pwdata),
      .m_pstrb    (m_pstrb),
      .m_pprot    (m_pprot),
      .m_prdata   (m_prdata),
      .m_pready   (m_pready),
      .m_pslverr  (m_pslverr),
      .pclken     (pclken)
  );

  // The master's previous cycle: a transfer pending (NONSEQ or SEQ with HREADY low), its address
  // and control, and a write data phase still waiting.
  reg        init_reg = 1'b1;
  reg        pending_prev_reg;
  reg        first_error_prev_reg;
  reg        hsel_prev_reg;
  reg [31:0] haddr_prev_reg;
  reg [ 1:0] htrans_prev_reg;
  reg        hwrite_prev_reg;
  reg [ 2:0] hsize_prev_reg;
  reg [ 2:0] hburst_prev_reg;
  reg [ 3:0] hprot_prev_reg;
  reg [31:0] hwdata_prev_reg;
  reg        write_phase_reg;
  reg        write_wait_prev_reg;

  always @(posedge clk) begin
    init_reg             <= 1'b0;
    pending_prev_reg     <= s_htrans[1] && !s_hready;
    first_error_prev_reg <= s_hresp && !s_hreadyout;
    hsel_prev_reg        <= s_hsel;
    haddr_prev_reg       <= s_haddr;
    htrans_prev_reg      <= s_htrans;
    hwrite_prev_reg      <= s_hwrite;
    hsize_prev_reg       <= s_hsize;
    hburst_prev_reg      <= s_hburst;
    hprot_prev_reg       <= s_hprot;
    hwdata_prev_reg      <= s_hwdata;
    write_wait_prev_reg  <= write_phase_reg && !s_hready;
    if (!rst_n) write_phase_reg <= 1'b0;
    else if (s_hready) write_phase_reg <= s_hsel && s_htrans[1] && s_hwrite;
  end

  wire control_held = s_hsel == hsel_prev_reg && s_haddr == haddr_prev_reg &&
      s_htrans == htrans_prev_reg && s_hwrite == hwrite_prev_reg && s_hsize == hsize_prev_reg &&
      s_hburst == hburst_prev_reg && s_hprot == hprot_prev_reg;

  // Reset in step 0; afterwards rst_n is free, so a reset in operation is part of the proof.
  always @(*) if (init_reg) assume (!rst_n);
  // A master holds the address and control of a transfer in a wait state. In the first cycle of
  // an ERROR it may cancel the next transfer, changing HTRANS to IDLE.
  m_address_control_held :
  assume property (@(posedge clk)
      init_reg || !pending_prev_reg || control_held ||
      (first_error_prev_reg && s_htrans == 2'b00));
  // A master holds HWDATA through a waited write data phase.
  m_write_data_held :
  assume property (@(posedge clk) init_reg || !write_wait_prev_reg || s_hwdata == hwdata_prev_reg);
endmodule
