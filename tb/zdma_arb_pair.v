// Test wrapper: one zdma_arb with NREQ zdma_req_hs requesters, channel-side inputs as vectors.
// Shared by the arbiter's unit tests and its formal bench; not part of the product.
`include "zdma_defs.vh"
module zdma_arb_pair #(
    parameter NREQ     = 4,
    parameter GATE_DIV = 2
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             cg_en,
    input  wire [                 NREQ-1:0] need,
    input  wire [                 NREQ-1:0] abort,
    input  wire [                 NREQ-1:0] burst_end,
    output wire [                 NREQ-1:0] req,
    output wire [                 NREQ-1:0] cancel,
    output wire [                 NREQ-1:0] own,
    output wire [                 NREQ-1:0] grant_take,
    output wire [                 NREQ-1:0] gnt,
    output wire [                 NREQ-1:0] taken,
    output wire [NREQ*`ZDMA_HS_STATE_W-1:0] hs_state,
    output wire                             step_en,
    output wire [        `ZDMA_PHASE_W-1:0] phase,
    output wire [    `ZDMA_ARB_STATE_W-1:0] arb_state,
    output wire [          `ZDMA_IDX_W-1:0] winner,
    output wire [          `ZDMA_IDX_W-1:0] pointer,
    output wire [                 NREQ-1:0] pending
);

  genvar idx;
  generate
    for (idx = 0; idx < NREQ; idx = idx + 1) begin : g_req
      zdma_req_hs u_req_hs (
          .clk       (clk),
          .rst_n     (rst_n),
          .need      (need[idx]),
          .abort     (abort[idx]),
          .burst_end (burst_end[idx]),
          .gnt       (gnt[idx]),
          .taken     (taken[idx]),
          .req       (req[idx]),
          .cancel    (cancel[idx]),
          .own       (own[idx]),
          .grant_take(grant_take[idx]),
          .hs_state  (hs_state[idx*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W])
      );
    end
  endgenerate

  zdma_arb #(
      .NREQ    (NREQ),
      .GATE_DIV(GATE_DIV)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .cg_en    (cg_en),
      .req      (req),
      .cancel   (cancel),
      .own      (own),
      .gnt      (gnt),
      .taken    (taken),
      .step_en  (step_en),
      .phase    (phase),
      .arb_state(arb_state),
      .winner   (winner),
      .pointer  (pointer),
      .pending  (pending)
  );

endmodule
