// Bound checker of zdma_arb: grant and taken rules, pending-bit rules, round robin at the sample,
// the gated side frozen while the step enable is low, the phase rule and range invariants, with
// covers of every state, transition and branch of the arbiter (the arbiter specification).
`include "zdma_defs.vh"
module zdma_arb_chk #(
    parameter int NREQ     = 4,
    parameter int GATE_DIV = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cg_en,
    input logic [             NREQ-1:0] req,
    input logic [             NREQ-1:0] cancel,
    input logic [             NREQ-1:0] own,
    input logic [             NREQ-1:0] gnt,
    input logic [             NREQ-1:0] taken,
    input logic                         step_en,
    input logic [`ZDMA_ARB_STATE_W-1:0] arb_state,
    input logic [      `ZDMA_IDX_W-1:0] winner,
    input logic [      `ZDMA_IDX_W-1:0] pointer,
    input logic [             NREQ-1:0] pending,
    input logic [    `ZDMA_PHASE_W-1:0] phase
);

  localparam logic [`ZDMA_ARB_STATE_W-1:0] ARB_IDLE = `ZDMA_ARB_IDLE;
  localparam logic [`ZDMA_ARB_STATE_W-1:0] ARB_SAMPLE = `ZDMA_ARB_SAMPLE;
  localparam logic [`ZDMA_ARB_STATE_W-1:0] ARB_GRANT = `ZDMA_ARB_GRANT;
  // Index arithmetic one bit wider than an index, so that pointer + offset does not wrap.
  localparam int SUM_W = `ZDMA_IDX_W + 1;
  localparam logic [SUM_W-1:0] NREQ_SUM = SUM_W'(NREQ);
  localparam logic [`ZDMA_PHASE_W-1:0] PHASE_LAST = `ZDMA_PHASE_W'(GATE_DIV - 1);
  localparam int unsigned NREQ_U = NREQ;
  localparam int unsigned GATE_DIV_U = GATE_DIV;

  // Next phase from the step-enable table: 0 with cg_en low, else one on, wrapping at GATE_DIV-1.
  wire [`ZDMA_PHASE_W-1:0] phase_model = (!cg_en || (phase == PHASE_LAST)) ? '0 : phase + 1'b1;

  // One-hot of the winner, for the grant and taken rules.
  logic [NREQ-1:0] winner_hot;
  always_comb begin
    for (int unsigned k = 0; k < NREQ_U; k++) winner_hot[k] = (winner == `ZDMA_IDX_W'(k));
  end

  // Round-robin reference: rotate the pending bits down by the pointer, take the first set
  // offset, and add it back to the pointer, cyclically.
  wire  [2*NREQ-1:0] pending_rotated = {pending, pending} >> pointer;
  logic [ SUM_W-1:0] rr_offset;
  always_comb begin
    rr_offset = '0;
    for (int unsigned k = NREQ_U; k > 0; k--) begin
      if (pending_rotated[k-1]) rr_offset = SUM_W'(k - 1);
    end
  end
  wire  [      SUM_W-1:0] rr_sum = {1'b0, pointer} + rr_offset;
  // The wrapped sum is below NREQ and fits an index.
  wire  [`ZDMA_IDX_W-1:0] rr_pick = `ZDMA_IDX_W'((rr_sum >= NREQ_SUM) ? rr_sum - NREQ_SUM : rr_sum);
  wire  [`ZDMA_IDX_W-1:0] rr_pointer = (32'(rr_pick) == NREQ_U - 1) ? '0 : rr_pick + 1'b1;
  wire                    sample_now = step_en && (arb_state == ARB_IDLE) && (pending != '0);

  // Pending-bit reference: cancel clears, else request sets, else grant clears, else hold.
  logic [       NREQ-1:0] pending_model;
  always_comb begin
    for (int k = 0; k < NREQ; k++) begin
      if (cancel[k]) pending_model[k] = 1'b0;
      else if (req[k]) pending_model[k] = 1'b1;
      else if (gnt[k]) pending_model[k] = 1'b0;
      else pending_model[k] = pending[k];
    end
  end

  // Gated-side reference: the state table, applied only with the step enable high.
  logic [`ZDMA_ARB_STATE_W-1:0] state_model;
  always_comb begin
    if (!step_en) state_model = arb_state;
    else begin
      case (arb_state)
        ARB_IDLE:   state_model = (pending != '0) ? ARB_SAMPLE : ARB_IDLE;
        ARB_SAMPLE: state_model = ARB_GRANT;
        ARB_GRANT:  state_model = (own == '0) ? ARB_IDLE : ARB_GRANT;
        default:    state_model = ARB_IDLE;
      endcase
    end
  end

  // History for the one-expression properties.
  logic                         run_prev_reg;
  logic                         step_prev_reg;
  logic                         sample_prev_reg;
  logic [`ZDMA_ARB_STATE_W-1:0] state_prev_reg;
  logic [`ZDMA_ARB_STATE_W-1:0] state_expect_reg;
  logic [      `ZDMA_IDX_W-1:0] winner_prev_reg;
  logic [      `ZDMA_IDX_W-1:0] pointer_prev_reg;
  logic [      `ZDMA_IDX_W-1:0] rr_pick_reg;
  logic [      `ZDMA_IDX_W-1:0] rr_pointer_reg;
  logic [             NREQ-1:0] pending_expect_reg;
  logic [    `ZDMA_PHASE_W-1:0] phase_expect_reg;
  always_ff @(posedge clk) begin
    run_prev_reg       <= rst_n;
    step_prev_reg      <= step_en;
    sample_prev_reg    <= sample_now;
    state_prev_reg     <= arb_state;
    state_expect_reg   <= state_model;
    winner_prev_reg    <= winner;
    pointer_prev_reg   <= pointer;
    rr_pick_reg        <= rr_pick;
    rr_pointer_reg     <= rr_pointer;
    pending_expect_reg <= pending_model;
    phase_expect_reg   <= phase_model;
  end

  wire gnt_cond = step_en && (arb_state == ARB_GRANT) && (own == '0);
  wire state_held = (arb_state == state_prev_reg) && (winner == winner_prev_reg) &&
      (pointer == pointer_prev_reg);

`ifndef ZDMA_CHK_NO_ASSERT
  // At most one grant; a grant only with the step enable, in GRANT, to the winner, nobody owning.
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & (gnt - 1'b1)) == '0);
  a_gnt_rule :
  assert property (@(posedge clk) disable iff (!rst_n) gnt == (gnt_cond ? winner_hot : '0));
  a_taken_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken == ((arb_state != ARB_IDLE) ? winner_hot : '0));
  // Pending bits follow their priority rule every cycle and are clear after reset.
  a_pending_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending == (run_prev_reg ? pending_expect_reg : '0));
  // The sample latches the first pending at or after the pointer and moves the pointer past it.
  a_rr_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(run_prev_reg && sample_prev_reg) ||
    ((winner == rr_pick_reg) && (pointer == rr_pointer_reg)));
  // Winner and pointer change only at a sample.
  a_rr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !run_prev_reg || sample_prev_reg ||
    ((winner == winner_prev_reg) && (pointer == pointer_prev_reg)));
  // The state table; IDLE after reset.
  a_state_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_state == (run_prev_reg ? state_expect_reg : ARB_IDLE));
  // Nothing on the gated side moves in a cycle after one with the step enable low.
  a_gated_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
    !run_prev_reg || step_prev_reg || state_held);
  // The divider phase: 0 after reset, then the step-enable table; step_en marks phase 0.
  a_phase_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    phase == (run_prev_reg ? phase_expect_reg : '0));
  a_step_phase :
  assert property (@(posedge clk) disable iff (!rst_n) step_en == (phase == '0));
  // At GATE_DIV 1 every cycle is enabled.
  if (GATE_DIV == 1) begin : g_div1
    a_phase_div1 :
    assert property (@(posedge clk) disable iff (!rst_n) phase == '0);
  end
  // Range invariants.
  a_winner_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(winner) < NREQ_U);
  a_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pointer) < NREQ_U);
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(phase) < GATE_DIV_U);
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arb_state == ARB_IDLE) || (arb_state == ARB_SAMPLE) || (arb_state == ARB_GRANT));
`endif

`ifndef ZDMA_CHK_NO_FSM_COVER
  wire stepped = run_prev_reg && step_prev_reg;
  wire held = run_prev_reg && !step_prev_reg;
  c_arb_idle :
  cover property (@(posedge clk) disable iff (!rst_n) arb_state == ARB_IDLE);
  c_arb_sample :
  cover property (@(posedge clk) disable iff (!rst_n) arb_state == ARB_SAMPLE);
  c_arb_grant :
  cover property (@(posedge clk) disable iff (!rst_n) arb_state == ARB_GRANT);
  c_arb_idle_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    stepped && (state_prev_reg == ARB_IDLE) && (arb_state == ARB_IDLE));
  c_arb_idle_sample :
  cover property (@(posedge clk) disable iff (!rst_n)
    stepped && (state_prev_reg == ARB_IDLE) && (arb_state == ARB_SAMPLE));
  c_arb_sample_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
    stepped && (state_prev_reg == ARB_SAMPLE) && (arb_state == ARB_GRANT));
  c_arb_grant_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    stepped && (state_prev_reg == ARB_GRANT) && (arb_state == ARB_IDLE));
  // The grant waits for the owner's release.
  c_arb_grant_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
    stepped && (state_prev_reg == ARB_GRANT) && (arb_state == ARB_GRANT));
  c_arb_hold_idle :
  cover property (@(posedge clk) disable iff (!rst_n) held && (state_prev_reg == ARB_IDLE));
  c_arb_hold_sample :
  cover property (@(posedge clk) disable iff (!rst_n) held && (state_prev_reg == ARB_SAMPLE));
  c_arb_hold_grant :
  cover property (@(posedge clk) disable iff (!rst_n) held && (state_prev_reg == ARB_GRANT));
  // A sample that wraps past the last index, and one that does not.
  c_rr_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) sample_now && (rr_pick < pointer));
  c_rr_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) sample_now && (rr_pick >= pointer));
  // Pending-bit priorities.
  c_pend_cancel_over_req :
  cover property (@(posedge clk) disable iff (!rst_n) (cancel & req) != '0);
  c_pend_cancel_clear :
  cover property (@(posedge clk) disable iff (!rst_n) (cancel & pending) != '0);
  c_pend_req_over_gnt :
  cover property (@(posedge clk) disable iff (!rst_n) (req & gnt) != '0);
  c_pend_gnt_clear :
  cover property (@(posedge clk) disable iff (!rst_n) (gnt & pending & ~req & ~cancel) != '0);
  c_all_pending :
  cover property (@(posedge clk) disable iff (!rst_n) pending == '1);
  // The divider restarts when gating is switched off mid-count.
  c_phase_restart :
  cover property (@(posedge clk) disable iff (!rst_n) (phase != '0) && !cg_en);
  for (genvar p = 0; p < GATE_DIV; p++) begin : g_phase_cov
    localparam int unsigned PHASE_U = p;
    c_phase :
    cover property (@(posedge clk) disable iff (!rst_n) phase == `ZDMA_PHASE_W'(PHASE_U));
  end
  for (genvar r = 0; r < NREQ; r++) begin : g_req_cov
    localparam int unsigned REQ_U = r;
    c_sample_won :
    cover property (@(posedge clk) disable iff (!rst_n)
      sample_now && (rr_pick == `ZDMA_IDX_W'(REQ_U)));
    c_gnt :
    cover property (@(posedge clk) disable iff (!rst_n) gnt[r]);
  end
`endif

endmodule

bind zdma_arb zdma_arb_chk #(
    .NREQ    (NREQ),
    .GATE_DIV(GATE_DIV)
) u_arb_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .cg_en    (cg_en),
    .req      (req),
    .cancel   (cancel),
    .own      (own),
    .gnt      (gnt),
    .taken    (taken),
    .step_en  (step_en),
    .arb_state(arb_state),
    .winner   (winner),
    .pointer  (pointer),
    .pending  (pending),
    .phase    (phase)
);
