// zdma_ahb_mux: routes the owning channel's AHB-Lite master outputs onto the one master port.
// The output is the OR over channels of own[i] AND channel i: with one owner it routes the
// owner, with none it drives zeros, which is HTRANS IDLE. Only registered inputs pass through.
`include "zdma_defs.vh"
module zdma_ahb_mux #(
    parameter NREQ    = 4,
    parameter HDATA_W = 32
) (
    input  wire [             NREQ-1:0] own,
    input  wire [NREQ*`ZDMA_ADDR_W-1:0] s_haddr,
    input  wire [           NREQ*2-1:0] s_htrans,
    input  wire [           NREQ*3-1:0] s_hburst,
    input  wire [           NREQ*3-1:0] s_hsize,
    input  wire [             NREQ-1:0] s_hwrite,
    input  wire [     NREQ*HDATA_W-1:0] s_hwdata,
    output reg  [     `ZDMA_ADDR_W-1:0] m_haddr,
    output reg  [                  1:0] m_htrans,
    output reg  [                  2:0] m_hburst,
    output reg  [                  2:0] m_hsize,
    output reg                          m_hwrite,
    output wire [                  3:0] m_hprot,
    output reg  [          HDATA_W-1:0] m_hwdata,
    output reg  [      `ZDMA_IDX_W-1:0] m_hmaster
);

  generate
    if (NREQ < 1 || NREQ > 16) begin : g_bad_nreq
      zdma_ahb_mux_illegal_NREQ u_bad ();
    end
    if (HDATA_W != 32 && HDATA_W != 64) begin : g_bad_hdata_w
      zdma_ahb_mux_illegal_HDATA_W u_bad ();
    end
  endgenerate

  assign m_hprot = `ZDMA_HPROT_DATA;

  integer i;
  always @* begin
    m_haddr   = {`ZDMA_ADDR_W{1'b0}};
    m_htrans  = `ZDMA_HTRANS_IDLE;
    m_hburst  = 3'b000;
    m_hsize   = 3'b000;
    m_hwrite  = 1'b0;
    m_hwdata  = {HDATA_W{1'b0}};
    m_hmaster = {`ZDMA_IDX_W{1'b0}};
    for (i = 0; i < NREQ; i = i + 1) begin
      m_haddr   = m_haddr | ({`ZDMA_ADDR_W{own[i]}} & s_haddr[i*`ZDMA_ADDR_W+:`ZDMA_ADDR_W]);
      m_htrans  = m_htrans | ({2{own[i]}} & s_htrans[i*2+:2]);
      m_hburst  = m_hburst | ({3{own[i]}} & s_hburst[i*3+:3]);
      m_hsize   = m_hsize | ({3{own[i]}} & s_hsize[i*3+:3]);
      m_hwrite  = m_hwrite | (own[i] & s_hwrite[i]);
      m_hwdata  = m_hwdata | ({HDATA_W{own[i]}} & s_hwdata[i*HDATA_W+:HDATA_W]);
      m_hmaster = m_hmaster | ({`ZDMA_IDX_W{own[i]}} & i[`ZDMA_IDX_W-1:0]);
    end
  end

endmodule
