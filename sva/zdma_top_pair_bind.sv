// Binds the requester/arbiter pair checker onto zdma_top's internal vectors, so its properties
// (no stuck requester, one owner, the pair invariants, L_RG) run in every top-level build.
bind zdma_top zdma_pair_chk #(
    .NREQ     (NREQ),
    .GATE_DIV (GATE_DIV),
    .BURST_MAX(BURST_MAX)
) u_pair_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .cg_en    (cg_en),
    .step_en  (arb_step_en),
    .arb_state(arb_state),
    .hs_state (chan_hs_state),
    .req      (chan_req),
    .cancel   (chan_cancel),
    .own      (chan_own),
    .gnt      (arb_gnt),
    .taken    (arb_taken),
    .pending  (arb_pending)
);
