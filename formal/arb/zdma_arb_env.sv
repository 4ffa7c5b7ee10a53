// Formal environment of the arbiter pair: the bench's assumptions, each named for its rule.
// Nothing else is assumed; need, abort, burst_end and cg_en are free inputs.
`ifndef ZDMA_BURST_MAX
`define ZDMA_BURST_MAX 16
`endif
module zdma_arb_env #(
    parameter int NREQ      = 4,
    parameter int BURST_MAX = 16
) (
    input logic            clk,
    input logic            rst_n,
    input logic [NREQ-1:0] own,
    input logic [NREQ-1:0] burst_end
);

  // Formal-only step marker: its initial value defines step 0 of every trace.
  logic init_step_reg = 1'b1;
  always_ff @(posedge clk) init_step_reg <= 1'b0;

  // Reset in step 0: rst_n low in the initial step, high afterwards.
  always_comb assume_reset_step0 : assume (rst_n == !init_step_reg);

`ifdef ZDMA_FORMAL_TENURE_BOUND
  // The channel's tenure at a zero-wait slave (latency runs only): an owner's burst ends in its
  // T-th cycle of ownership at the latest, T = BURST_MAX + 1.
  localparam int TENURE_MAX = BURST_MAX + 1;
  localparam int RUN_W = $clog2(TENURE_MAX + 1);
  for (genvar r = 0; r < NREQ; r++) begin : g_tenure
    logic [RUN_W-1:0] own_run_reg;
    always_ff @(posedge clk) begin
      if (!rst_n || !own[r]) own_run_reg <= '0;
      else if (32'(own_run_reg) < TENURE_MAX) own_run_reg <= own_run_reg + 1'b1;
    end
    always_comb
      assume_tenure_bound : assume (!own[r] || (32'(own_run_reg) < TENURE_MAX - 1) || burst_end[r]);
  end
`endif

endmodule

bind zdma_arb_pair zdma_arb_env #(
    .NREQ     (NREQ),
    .BURST_MAX(`ZDMA_BURST_MAX)
) u_env (
    .clk      (clk),
    .rst_n    (rst_n),
    .own      (own),
    .burst_end(burst_end)
);
