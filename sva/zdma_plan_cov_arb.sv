// zdma_plan_cov_arb: cover points of the verification plan ("Cover points") in zdma_arb.
// Each is a clocked cover of one expression, history in helper registers; make coverage reads
// their counts from the merged coverage and needs every one.
`include "zdma_defs.vh"

// Arbiter: every state and transition, grant given, all pending, an abort taken in each divider
// phase, and the corner of all 16 requesters raising in one cycle at GATE_DIV 8.
module zdma_plan_cov_arb #(
    parameter int NREQ     = 4,
    parameter int GATE_DIV = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [             NREQ-1:0] req,
    input logic [             NREQ-1:0] cancel,
    input logic [             NREQ-1:0] gnt,
    input logic                         step_en,
    input logic [`ZDMA_ARB_STATE_W-1:0] arb_state,
    input logic [             NREQ-1:0] pending,
    input logic [    `ZDMA_PHASE_W-1:0] phase
);

  localparam logic [`ZDMA_ARB_STATE_W-1:0] ARB_IDLE = `ZDMA_ARB_IDLE;
  localparam logic [`ZDMA_ARB_STATE_W-1:0] ARB_SAMPLE = `ZDMA_ARB_SAMPLE;
  localparam logic [`ZDMA_ARB_STATE_W-1:0] ARB_GRANT = `ZDMA_ARB_GRANT;
  localparam logic [NREQ-1:0] ALL_REQ = {NREQ{1'b1}};
  localparam int PHASE_LAST = GATE_DIV - 1;

  // The previous state and step enable, valid from the second cycle out of reset.
  logic                         run_prev_reg;
  logic                         step_prev_reg;
  logic [`ZDMA_ARB_STATE_W-1:0] prev_reg;
  always_ff @(posedge clk) begin
    run_prev_reg  <= rst_n;
    step_prev_reg <= step_en;
    prev_reg      <= arb_state;
  end
  wire stepped = run_prev_reg && rst_n && step_prev_reg;
  wire held = run_prev_reg && rst_n && !step_prev_reg;
  // A cancel that clears a pending request: the abort is taken before the sample.
  wire abort_taken = rst_n && ((cancel & pending) != '0);

  c_plan_arb_idle :
  cover property (@(posedge clk) rst_n && (arb_state == ARB_IDLE));
  c_plan_arb_sample :
  cover property (@(posedge clk) rst_n && (arb_state == ARB_SAMPLE));
  c_plan_arb_grant :
  cover property (@(posedge clk) rst_n && (arb_state == ARB_GRANT));
  c_plan_arb_idle_idle :
  cover property (@(posedge clk) stepped && (prev_reg == ARB_IDLE) && (arb_state == ARB_IDLE));
  c_plan_arb_idle_sample :
  cover property (@(posedge clk) stepped && (prev_reg == ARB_IDLE) && (arb_state == ARB_SAMPLE));
  c_plan_arb_sample_grant :
  cover property (@(posedge clk) stepped && (prev_reg == ARB_SAMPLE) && (arb_state == ARB_GRANT));
  c_plan_arb_grant_grant :
  cover property (@(posedge clk) stepped && (prev_reg == ARB_GRANT) && (arb_state == ARB_GRANT));
  c_plan_arb_grant_idle :
  cover property (@(posedge clk) stepped && (prev_reg == ARB_GRANT) && (arb_state == ARB_IDLE));
  c_plan_arb_held_idle :
  cover property (@(posedge clk) held && (prev_reg == ARB_IDLE) && (arb_state == ARB_IDLE));
  c_plan_arb_held_sample :
  cover property (@(posedge clk) held && (prev_reg == ARB_SAMPLE) && (arb_state == ARB_SAMPLE));
  c_plan_arb_held_grant :
  cover property (@(posedge clk) held && (prev_reg == ARB_GRANT) && (arb_state == ARB_GRANT));
  c_plan_grant_given :
  cover property (@(posedge clk) rst_n && (gnt != '0));
  c_plan_all_pending :
  cover property (@(posedge clk) rst_n && (pending == ALL_REQ));
  c_plan_all16_raise_div8 :
  cover property (@(posedge clk) rst_n && (NREQ == 16) && (GATE_DIV == 8) && (req == ALL_REQ));
  // Divider phases exist up to GATE_DIV - 1; the higher ones are reached at GATE_DIV 8 only.
  c_plan_abort_phase0 :
  cover property (@(posedge clk) abort_taken && (32'(phase) == 0));
  c_plan_abort_phase1 :
  cover property (@(posedge clk) abort_taken && (PHASE_LAST >= 1) && (32'(phase) == 1));
  c_plan_abort_phase2 :
  cover property (@(posedge clk) abort_taken && (PHASE_LAST >= 2) && (32'(phase) == 2));
  c_plan_abort_phase3 :
  cover property (@(posedge clk) abort_taken && (PHASE_LAST >= 3) && (32'(phase) == 3));
  c_plan_abort_phase4 :
  cover property (@(posedge clk) abort_taken && (PHASE_LAST >= 4) && (32'(phase) == 4));
  c_plan_abort_phase5 :
  cover property (@(posedge clk) abort_taken && (PHASE_LAST >= 5) && (32'(phase) == 5));
  c_plan_abort_phase6 :
  cover property (@(posedge clk) abort_taken && (PHASE_LAST >= 6) && (32'(phase) == 6));
  c_plan_abort_phase7 :
  cover property (@(posedge clk) abort_taken && (PHASE_LAST >= 7) && (32'(phase) == 7));

endmodule

bind zdma_arb zdma_plan_cov_arb #(
    .NREQ    (NREQ),
    .GATE_DIV(GATE_DIV)
) u_plan_cov_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (req),
    .cancel   (cancel),
    .gnt      (gnt),
    .step_en  (step_en),
    .arb_state(arb_state),
    .pending  (pending),
    .phase    (phase)
);
