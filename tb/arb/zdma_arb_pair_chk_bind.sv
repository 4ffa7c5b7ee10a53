// Binds the pair checker into the arbiter-pair test wrapper for the unit tests' Verilator builds;
// the arbiter and requester checkers bind themselves to their modules.
bind zdma_arb_pair zdma_pair_chk #(
    .NREQ     (NREQ),
    .GATE_DIV (GATE_DIV),
    .BURST_MAX(16)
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
