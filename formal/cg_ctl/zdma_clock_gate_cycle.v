// Cycle-level abstraction of zdma_clock_gate for the single-clock proofs, in which a step is a
// whole cycle of clk: gclk high in a step means a pulse in that cycle. The latch inside the cycle
// is proven with both edges of clk in the gate's own multiclock tasks.
module zdma_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire gclk
);
  (* keep *) wire unused_clk = clk;
  assign gclk = enable || test_enable;
endmodule
