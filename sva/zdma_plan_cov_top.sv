// zdma_plan_cov_top: cover points of the verification plan ("Cover points") in zdma_top.
// Each is a clocked cover of one expression, history in helper registers; make coverage reads
// their counts from the merged coverage and needs every one.
`include "zdma_defs.vh"

// Top: an abort in a cycle with the step enable low, the requester in WAIT.
module zdma_plan_cov_top #(
    parameter int NREQ = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            step_en,
    input logic [NREQ-1:0] waiting,
    input logic [NREQ-1:0] cancel
);

  c_plan_abort_wait_step_low :
  cover property (@(posedge clk) rst_n && !step_en && ((waiting & cancel) != '0));

endmodule

bind zdma_top zdma_plan_cov_top #(
    .NREQ(NREQ)
) u_plan_cov_top (
    .clk    (clk),
    .rst_n  (rst_n),
    .step_en(arb_step_en),
    .waiting(chan_waiting),
    .cancel (chan_cancel)
);
