// zdma_trace_fv: formal bench top of the trace buffer. The probe, ext_trig and pclken are free; the
// APB master keeps the APB4 master rules at APB edges (cycles with pclken high) and holds every APB
// signal between them; reset in step 0, free afterwards. The bound checker carries the assertions
// and covers.
module zdma_trace_fv #(
    parameter WIDTH   = 2,
    parameter DEPTH   = 4,
    parameter DELTA_W = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire [WIDTH-1:0] probe,
    input wire             ext_trig,
    input wire             s_psel,
    input wire             s_penable,
    input wire [     11:0] s_paddr,
    input wire             s_pwrite,
    input wire [     31:0] s_pwdata,
    input wire [      3:0] s_pstrb,
    input wire [      2:0] s_pprot,
    input wire             pclken
);
  wire [31:0] s_prdata;
  wire        s_pready;
  wire        s_pslverr;
  wire [ 1:0] state;

  zdma_trace #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .DELTA_W(DELTA_W)
  ) u_zdma_trace (
      .clk      (clk),
      .rst_n    (rst_n),
      .probe    (probe),
      .ext_trig (ext_trig),
      .s_psel   (s_psel),
      .s_penable(s_penable),
      .s_paddr  (s_paddr),
      .s_pwrite (s_pwrite),
      .s_pwdata (s_pwdata),
      .s_pstrb  (s_pstrb),
      .s_pprot  (s_pprot),
      .pclken   (pclken),
      .s_prdata (s_prdata),
      .s_pready (s_pready),
      .s_pslverr(s_pslverr),
      .state    (state)
  );

  // The master's previous cycle.
  reg        init_reg = 1'b1;
  reg        rst_prev_reg;
  reg        pclken_prev_reg;
  reg        psel_prev_reg;
  reg        penable_prev_reg;
  reg        pready_prev_reg;
  reg [11:0] paddr_prev_reg;
  reg        pwrite_prev_reg;
  reg [31:0] pwdata_prev_reg;
  reg [ 3:0] pstrb_prev_reg;
  reg [ 2:0] pprot_prev_reg;

  always @(posedge clk) begin
    init_reg         <= 1'b0;
    rst_prev_reg     <= !rst_n;
    pclken_prev_reg  <= pclken;
    psel_prev_reg    <= s_psel;
    penable_prev_reg <= s_penable;
    pready_prev_reg  <= s_pready;
    paddr_prev_reg   <= s_paddr;
    pwrite_prev_reg  <= s_pwrite;
    pwdata_prev_reg  <= s_pwdata;
    pstrb_prev_reg   <= s_pstrb;
    pprot_prev_reg   <= s_pprot;
  end

  wire after_run = !init_reg && !rst_prev_reg;
  // The previous cycle was a SETUP edge, an ACCESS edge with PREADY low (a wait state), or an
  // ACCESS cycle between edges: the transfer goes on in ACCESS.
  wire setup_edge_prev = psel_prev_reg && !penable_prev_reg && pclken_prev_reg;
  wire wait_edge_prev = psel_prev_reg && penable_prev_reg && pclken_prev_reg && !pready_prev_reg;
  wire access_held_prev = psel_prev_reg && penable_prev_reg && !pclken_prev_reg;
  wire held = s_paddr == paddr_prev_reg && s_pwrite == pwrite_prev_reg &&
      s_pwdata == pwdata_prev_reg && s_pstrb == pstrb_prev_reg && s_pprot == pprot_prev_reg;

  // Reset in step 0; afterwards rst_n is free, so a reset in operation is part of the proof.
  always @(*) if (init_reg) assume (!rst_n);
  // The master is idle in reset and in the cycle after it.
  m_idle_in_reset :
  assume property (@(posedge clk) after_run || !s_psel);
  // The master steps only at APB edges: after a cycle with pclken low it holds every APB signal.
  m_hold_between_edges :
  assume property (@(posedge clk) !after_run || pclken_prev_reg ||
      (held && s_psel == psel_prev_reg && s_penable == penable_prev_reg));
  // PENABLE only with PSEL.
  m_penable_with_psel :
  assume property (@(posedge clk) !s_penable || s_psel);
  // A SETUP edge is followed by ACCESS; an ACCESS edge with PREADY low stays in ACCESS.
  m_setup_then_access :
  assume property (@(posedge clk) !after_run || !(setup_edge_prev || wait_edge_prev) ||
      (s_psel && s_penable));
  // ACCESS only after a SETUP edge, a waited ACCESS edge, or an ACCESS cycle between edges.
  m_access_after_setup :
  assume property (@(posedge clk) !s_penable ||
      (after_run && (setup_edge_prev || wait_edge_prev || access_held_prev)));
  // Address, direction, data, strobe and protection stable from SETUP through ACCESS: across
  // the SETUP edge and a waited ACCESS edge here, between edges by m_hold_between_edges.
  m_stable_in_access :
  assume property (@(posedge clk) !after_run || !(setup_edge_prev || wait_edge_prev) || held);
  // PSTRB is all low on reads.
  m_read_strobe_low :
  assume property (@(posedge clk) !s_psel || s_pwrite || s_pstrb == 4'b0000);
endmodule
