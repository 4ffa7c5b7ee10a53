// zdma_trace_sys: test wrapper, not product RTL. The trace buffer watches zdma_top through its
// frozen_state pins (the live state one cycle late until a hang, then held): requester states,
// arbiter state, pending bits and step enable, with hang as the external trigger.
`include "zdma_defs.vh"
module zdma_trace_sys #(
    parameter NREQ    = 4,
    parameter DEPTH   = 128,
    parameter DELTA_W = 16
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           cg_en,
    input  wire [  NREQ*`ZDMA_ADDR_W-1:0] src_addr,
    input  wire [  NREQ*`ZDMA_ADDR_W-1:0] dst_addr,
    input  wire [            NREQ*16-1:0] word_count,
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
    output wire [                   31:0] m_hwdata,
    output wire [        `ZDMA_IDX_W-1:0] m_hmaster,
    input  wire [                   31:0] m_hrdata,
    input  wire                           m_hready,
    input  wire                           m_hresp,
    output wire                           hang,
    input  wire                           hang_clear,
    output wire [          9*NREQ+14-1:0] frozen_state,
    input  wire                           s_psel,
    input  wire                           s_penable,
    input  wire [                   11:0] s_paddr,
    input  wire                           s_pwrite,
    input  wire [                   31:0] s_pwdata,
    input  wire [                    3:0] s_pstrb,
    input  wire [                    2:0] s_pprot,
    output wire [                   31:0] s_prdata,
    output wire                           s_pready,
    output wire                           s_pslverr,
    output wire [                    1:0] trace_state
);
  localparam ARB_BASE = 8 * NREQ;
  localparam PROBE_W = 3 * NREQ + 3;

  // Probe: requester states (2 bits each), arbiter state, pending bits, step enable.
  wire [PROBE_W-1:0] probe;
  genvar i;
  generate
    for (i = 0; i < NREQ; i = i + 1) begin : g_probe
      assign probe[2*i+:2] = frozen_state[8*i+:2];
    end
  endgenerate
  assign probe[2*NREQ+:2] = frozen_state[ARB_BASE+:2];
  assign probe[2*NREQ+2+:NREQ] = frozen_state[ARB_BASE+10+:NREQ];
  assign probe[3*NREQ+2] = frozen_state[ARB_BASE+13+NREQ];

  zdma_top #(
      .NREQ(NREQ)
  ) u_top (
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

  zdma_trace #(
      .WIDTH  (PROBE_W),
      .DEPTH  (DEPTH),
      .DELTA_W(DELTA_W)
  ) u_trace (
      .clk      (clk),
      .rst_n    (rst_n),
      .probe    (probe),
      .ext_trig (hang),
      .s_psel   (s_psel),
      .s_penable(s_penable),
      .s_paddr  (s_paddr),
      .s_pwrite (s_pwrite),
      .s_pwdata (s_pwdata),
      .s_pstrb  (s_pstrb),
      .s_pprot  (s_pprot),
      // The test's APB master steps every cycle.
      .pclken   (1'b1),
      .s_prdata (s_prdata),
      .s_pready (s_pready),
      .s_pslverr(s_pslverr),
      .state    (trace_state)
  );
endmodule
