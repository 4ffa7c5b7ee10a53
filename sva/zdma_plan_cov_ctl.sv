// zdma_plan_cov_ctl: cover points of the verification plan ("Cover points") in zdma_chan_ctl.
// Each is a clocked cover of one expression, history in helper registers; make coverage reads
// their counts from the merged coverage and needs every one.
`include "zdma_defs.vh"

// Transfer control: done, error and start ignored, each as it rises.
module zdma_plan_cov_ctl (
    input logic clk,
    input logic rst_n,
    input logic done,
    input logic error,
    input logic start_ignored
);

  logic run_prev_reg;
  logic done_prev_reg;
  logic error_prev_reg;
  logic ignored_prev_reg;
  always_ff @(posedge clk) begin
    run_prev_reg     <= rst_n;
    done_prev_reg    <= done;
    error_prev_reg   <= error;
    ignored_prev_reg <= start_ignored;
  end
  wire running = run_prev_reg && rst_n;

  c_plan_done :
  cover property (@(posedge clk) running && done && !done_prev_reg);
  c_plan_error :
  cover property (@(posedge clk) running && error && !error_prev_reg);
  c_plan_start_ignored :
  cover property (@(posedge clk) running && start_ignored && !ignored_prev_reg);

endmodule

bind zdma_chan_ctl zdma_plan_cov_ctl u_plan_cov_ctl (
    .clk          (clk),
    .rst_n        (rst_n),
    .done         (done),
    .error        (error),
    .start_ignored(start_ignored)
);
