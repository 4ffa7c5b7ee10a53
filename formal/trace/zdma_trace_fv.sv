// zdma_trace_fv: formal bench top of the trace buffer. The probe and ext_trig are free; the APB
// master keeps the APB4 master rules; reset in step 0, free afterwards. The bound checker carries
// the assertions and covers.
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
    input wire [      2:0] s_pprot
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
      .s_prdata (s_prdata),
      .s_pready (s_pready),
      .s_pslverr(s_pslverr),
      .state    (state)
  );

  // The master's previous cycle.
  reg        init_reg = 1'b1;
  reg        rst_prev_reg;
  reg        setup_prev_reg;
  reg        wait_prev_reg;
  reg [11:0] paddr_prev_reg;
  reg        pwrite_prev_reg;
  reg [31:0] pwdata_prev_reg;
  reg [ 3:0] pstrb_prev_reg;
  reg [ 2:0] pprot_prev_reg;

  always @(posedge clk) begin
    init_reg        <= 1'b0;
    rst_prev_reg    <= !rst_n;
    setup_prev_reg  <= s_psel && !s_penable;
    wait_prev_reg   <= s_psel && s_penable && !s_pready;
    paddr_prev_reg  <= s_paddr;
    pwrite_prev_reg <= s_pwrite;
    pwdata_prev_reg <= s_pwdata;
    pstrb_prev_reg  <= s_pstrb;
    pprot_prev_reg  <= s_pprot;
  end

  wire after_run = !init_reg && !rst_prev_reg;
  wire held = s_paddr == paddr_prev_reg && s_pwrite == pwrite_prev_reg &&
      s_pwdata == pwdata_prev_reg && s_pstrb == pstrb_prev_reg && s_pprot == pprot_prev_reg;

  // Reset in step 0; afterwards rst_n is free, so a reset in operation is part of the proof.
  always @(*) if (init_reg) assume (!rst_n);
  // The master is idle in reset and in the cycle after it.
  m_idle_in_reset :
  assume property (@(posedge clk) after_run || !s_psel);
  // PENABLE only with PSEL.
  m_penable_with_psel :
  assume property (@(posedge clk) !s_penable || s_psel);
  // SETUP is followed by ACCESS; a waited ACCESS stays ACCESS.
  m_setup_then_access :
  assume property (@(posedge clk) !after_run || !(setup_prev_reg || wait_prev_reg) ||
      (s_psel && s_penable));
  // ACCESS only after SETUP or a waited ACCESS.
  m_access_after_setup :
  assume property (@(posedge clk) !s_penable || (after_run && (setup_prev_reg || wait_prev_reg)));
  // Address, direction, data, strobe and protection stable from SETUP through ACCESS.
  m_stable_in_access :
  assume property (@(posedge clk) !after_run || !(setup_prev_reg || wait_prev_reg) || held);
  // PSTRB is all low on reads.
  m_read_strobe_low :
  assume property (@(posedge clk) !s_psel || s_pwrite || s_pstrb == 4'b0000);
endmodule
