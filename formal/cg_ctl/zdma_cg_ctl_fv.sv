// zdma_cg_ctl_fv: formal bench top of the clock-gating controller. Every input is free; the only
// assumption is reset first. The bound checker carries the controller's assertions and covers;
// the bench adds a register of the gated domain and asserts that the shared reset reaches it.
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
    input wire             test_en,
    // Data of the gated domain's register.
    input wire             domain_data
);
  localparam [1:0] MODE_OFF = 2'd2;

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

  // A register of the gated domain on the shared synchronous reset. Single-clock proofs read the
  // gate's cycle-level abstraction, where gclk high in a step is a pulse: the domain's edge at the
  // end of that cycle. Multiclock proofs clock it on gclk itself, behind the latch model.
  reg domain_state_reg;
`ifdef ZDMA_CG_GATE_ABSTRACT
  always @(posedge clk) begin
    if (gclk) begin
      if (!rst_n) domain_state_reg <= 1'b0;
      else domain_state_reg <= domain_data;
    end
  end
`else
  always @(posedge gclk) begin
    if (!rst_n) domain_state_reg <= 1'b0;
    else domain_state_reg <= domain_data;
  end
`endif

  // reset_edge_reg: the last rising edge of clk sampled rst_n low. reset_off_set_reg: that edge
  // ended a reset cycle in operation, in OFF, with the domain's register set.
  reg reset_edge_reg;
  reg reset_off_set_reg;
  always @(posedge clk) begin
    reset_edge_reg    <= !rst_n;
    reset_off_set_reg <= !before_edge_reg && !rst_n && mode == MODE_OFF && domain_state_reg;
  end

  // From every edge that sampled the reset up to the next edge, the domain is in its reset state,
  // however short the reset and whatever the mode.
  always @(*) begin
    if (!before_edge_reg && reset_edge_reg) a_domain_reset_taken : assert (!domain_state_reg);
    if (!before_edge_reg) c_domain_reset_in_off : cover (reset_off_set_reg);
  end
endmodule
