// zdma_trace_bridge_sys: test wrapper, not product RTL. zdma_apb_bridge at its defaults drives
// zdma_trace at its defaults on its first APB slave, with the bridge's pclken on the trace's; the
// other three APB slaves are stubs that answer at once with OKAY and zero data. The APB bus and
// the trace's answers are brought out so that the harness can watch them.
module zdma_trace_bridge_sys (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_hsel,
    input  wire [31:0] s_haddr,
    input  wire [ 1:0] s_htrans,
    input  wire        s_hwrite,
    input  wire [ 2:0] s_hsize,
    input  wire [ 2:0] s_hburst,
    input  wire [ 3:0] s_hprot,
    input  wire [31:0] s_hwdata,
    input  wire        s_hready,
    output wire        s_hreadyout,
    output wire        s_hresp,
    output wire [31:0] s_hrdata,
    input  wire        pclken,
    input  wire [31:0] probe,
    input  wire        ext_trig,
    output wire [ 3:0] m_psel,
    output wire        m_penable,
    output wire [31:0] m_paddr,
    output wire        m_pwrite,
    output wire [31:0] m_pwdata,
    output wire [ 3:0] m_pstrb,
    output wire [ 2:0] m_pprot,
    output wire [31:0] trace_prdata,
    output wire        trace_pready,
    output wire        trace_pslverr,
    output wire [ 1:0] trace_state
);
  // The bridge's default NAPB; the trace sits on slave 0, at the start of the default map.
  localparam NAPB = 4;
  localparam TRACE_SLAVE = 0;
  localparam STUB_COUNT = NAPB - 1;
  // The trace's APB slave sees the byte address within its 4 KB.
  localparam TRACE_ADDR_W = 12;

  wire [NAPB*32-1:0] m_prdata;
  wire [   NAPB-1:0] m_pready;
  wire [   NAPB-1:0] m_pslverr;

  // Slave 0 is the trace; the stubs are always ready, never in error, and read as zero.
  assign m_prdata  = {{STUB_COUNT * 32{1'b0}}, trace_prdata};
  assign m_pready  = {{STUB_COUNT{1'b1}}, trace_pready};
  assign m_pslverr = {{STUB_COUNT{1'b0}}, trace_pslverr};

  zdma_apb_bridge u_bridge (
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

  zdma_trace u_trace (
      .clk      (clk),
      .rst_n    (rst_n),
      .probe    (probe),
      .ext_trig (ext_trig),
      .s_psel   (m_psel[TRACE_SLAVE]),
      .s_penable(m_penable),
      .s_paddr  (m_paddr[TRACE_ADDR_W-1:0]),
      .s_pwrite (m_pwrite),
      .s_pwdata (m_pwdata),
      .s_pstrb  (m_pstrb),
      .s_pprot  (m_pprot),
      .pclken   (pclken),
      .s_prdata (trace_prdata),
      .s_pready (trace_pready),
      .s_pslverr(trace_pslverr),
      .state    (trace_state)
  );
endmodule
