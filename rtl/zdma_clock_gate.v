// zdma_clock_gate: the integrated clock gate of zugzwang-dma, the only place a clock is gated.
// Simulation: a latch transparent while clk is low and an AND. With ZDMA_SKY130_ICG defined
// (the flow settings define it) the sky130hd scan clock-gate cell stands in its place.
module zdma_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire gclk
);

`ifdef ZDMA_SKY130_ICG
  // Drive 2: the gate feeds the root of the domain's clock tree, which the chip's clock tree
  // synthesis buffers from this pin.
  sky130_fd_sc_hd__sdlclkp_2 u_icg (
      .GCLK(gclk),
      .SCE (test_enable),
      .GATE(enable),
      .CLK (clk)
  );
`else
  reg enable_latch;

  // The one intended latch of the project. It is transparent only while clk is low and holds
  // the enable through the high phase, so a late change of the enable can neither cut a pulse
  // short nor add a glitch to gclk: the behaviour of the library's integrated clock gate.
  always @(clk or enable or test_enable) begin
    if (!clk) enable_latch <= enable || test_enable;
  end

  assign gclk = clk && enable_latch;
`endif

endmodule
