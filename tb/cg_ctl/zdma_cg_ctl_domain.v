// Unit test wrapper: zdma_cg_ctl with one register of the domain it gates, a counter clocked by
// gclk on the shared synchronous reset, so the tests see whether every reset reaches the gated
// domain. A test wrapper, not part of the RTL.
module zdma_cg_ctl_domain #(
    parameter NACT     = 1,
    parameter NWAKE    = 4,
    parameter DIV      = 2,
    parameter IDLE_CYC = 16,
    parameter DOM_W    = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [ NACT-1:0] activity,
    input  wire [NWAKE-1:0] wake,
    input  wire             force_on,
    input  wire             idle_off,
    input  wire             test_en,
    output wire             gclk,
    output wire             gate_en,
    output wire [      1:0] mode,
    output wire             running,
    output wire             cg_en,
    output wire [NWAKE-1:0] wake_pending,
    output wire [DOM_W-1:0] domain_count
);

  reg [DOM_W-1:0] domain_count_reg;

  zdma_cg_ctl #(
      .NACT    (NACT),
      .NWAKE   (NWAKE),
      .DIV     (DIV),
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
      .mode        (mode),
      .running     (running),
      .cg_en       (cg_en),
      .wake_pending(wake_pending)
  );

  // A register of the gated domain as an integrator writes it: the chip's one synchronous reset,
  // sampled only on the edges that the gate passes.
  always @(posedge gclk) begin
    if (!rst_n) domain_count_reg <= {DOM_W{1'b0}};
    else domain_count_reg <= domain_count_reg + 1'b1;
  end

  assign domain_count = domain_count_reg;

endmodule
