// zdma_cg_ctl_fv: formal bench top of the clock-gating controller. Every input is free; the only
// assumption is reset first. The bound checker carries the assertions and covers.
module zdma_cg_ctl_fv #(
    parameter NACT     = 1,
    parameter NWAKE    = 4,
    parameter DIV      = 2,
    parameter IDLE_CYC = 16
) (
    input wire             clk,
    input wire             rst_n,
    input wire [ NACT-1:0] activity,
    input wire [NWAKE-1:0] wake,
    input wire             force_on,
    input wire             idle_off,
    input wire             test_en
);
  wire             gclk;
  wire             gate_en;
  wire [      1:0] mode;
  wire             running;
  wire             cg_en;
  wire [NWAKE-1:0] wake_pending;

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

  // Reset first: in step 0 of a single-clock proof; in a multiclock proof in every step up to the
  // first rising edge of clk, so the first edge the registers see is a reset. Afterwards rst_n is
  // free, so a reset in operation is part of the proof.
  reg before_edge_reg = 1'b1;
  always @(posedge clk) before_edge_reg <= 1'b0;
  always @(*) if (before_edge_reg) m_reset_first : assume (!rst_n);
endmodule
