// Equivalence harness around each side: gnt and stuck are compared from the cycle after the first
// reset on, since the project's registers have no initial values and only reset defines them; reset
// in the first cycle is one of the compared cases. HS2_EQY_DUT names the side under comparison.
module hs2_eqy_top (
    input  wire clk,
    input  wire rst,
    input  wire start,
    input  wire abort,
    input  wire dma_en,
    input  wire cg_en,
    output wire gnt,
    output wire stuck
);

  wire dut_gnt;
  wire dut_stuck;
  // Bench state, not design state: an initial value is the point here, as nothing is compared yet.
  reg  rst_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (rst) rst_seen_reg <= 1'b1;
  end

  `HS2_EQY_DUT u_dut (
      .clk   (clk),
      .rst   (rst),
      .start (start),
      .abort (abort),
      .dma_en(dma_en),
      .cg_en (cg_en),
      .gnt   (dut_gnt),
      .stuck (dut_stuck)
  );

  assign gnt   = rst_seen_reg && dut_gnt;
  assign stuck = rst_seen_reg && dut_stuck;

endmodule
