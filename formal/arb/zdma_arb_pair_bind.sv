// Binds the pair checker and the formal environment into the arbiter-pair test wrapper.
`ifndef ZDMA_BURST_MAX
`define ZDMA_BURST_MAX 16
`endif
bind zdma_arb_pair zdma_pair_chk #(
    .NREQ     (NREQ),
    .GATE_DIV (GATE_DIV),
    .BURST_MAX(`ZDMA_BURST_MAX)
) u_pair_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .cg_en    (cg_en),
    .step_en  (step_en),
    .arb_state(arb_state),
    .hs_state (hs_state),
    .req      (req),
    .cancel   (cancel),
    .own      (own),
    .gnt      (gnt),
    .taken    (taken),
    .pending  (pending)
);
