// zdma_plan_cov_hang: cover points of the verification plan ("Cover points") in zdma_hang_mon.
// Each is a clocked cover of one expression, history in helper registers; make coverage reads
// their counts from the merged coverage and needs every one.
`include "zdma_defs.vh"

// Hang monitor: hang raised, cleared while the condition holds, raised again after a clear.
module zdma_plan_cov_hang (
    input logic clk,
    input logic rst_n,
    input logic hang,
    input logic hang_clear,
    input logic cond
);

  logic hang_prev_reg;
  logic cleared_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hang_prev_reg <= 1'b0;
      cleared_reg   <= 1'b0;
    end else begin
      hang_prev_reg <= hang;
      cleared_reg   <= cleared_reg || (hang && hang_clear);
    end
  end
  wire hang_rise = rst_n && hang && !hang_prev_reg;

  c_plan_hang_raised :
  cover property (@(posedge clk) hang_rise);
  c_plan_hang_clear_cond :
  cover property (@(posedge clk) rst_n && hang && hang_clear && cond);
  c_plan_hang_rearmed :
  cover property (@(posedge clk) hang_rise && cleared_reg);

endmodule

bind zdma_hang_mon zdma_plan_cov_hang u_plan_cov_hang (
    .clk       (clk),
    .rst_n     (rst_n),
    .hang      (hang),
    .hang_clear(hang_clear),
    .cond      (cond)
);
