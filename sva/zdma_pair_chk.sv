// Checker of a requester/arbiter pair on generic vectors: no stuck requester, one owner, the
// pair invariants and the request-to-grant bound L_RG of the latency specification, with covers
// of stuck (kept for its own run), of ordinary activity and of the abort in each divider phase.
`include "zdma_defs.vh"
module zdma_pair_chk #(
    parameter int NREQ      = 4,
    parameter int GATE_DIV  = 2,
    parameter int BURST_MAX = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             cg_en,
    input logic                             step_en,
    input logic [    `ZDMA_ARB_STATE_W-1:0] arb_state,
    input logic [NREQ*`ZDMA_HS_STATE_W-1:0] hs_state,
    input logic [                 NREQ-1:0] req,
    input logic [                 NREQ-1:0] cancel,
    input logic [                 NREQ-1:0] own,
    input logic [                 NREQ-1:0] gnt,
    input logic [                 NREQ-1:0] taken,
    input logic [                 NREQ-1:0] pending
);

  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_IDLE = `ZDMA_HS_IDLE;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_REQ = `ZDMA_HS_REQ;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_WAIT = `ZDMA_HS_WAIT;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_OWN = `ZDMA_HS_OWN;
  localparam logic [`ZDMA_ARB_STATE_W-1:0] ARB_IDLE = `ZDMA_ARB_IDLE;

  // Latency figures: T the longest tenure, P the longest arbitration round, L_RG the bound.
  localparam int TENURE_MAX = BURST_MAX + 1;
  localparam int ROUND_STEPS = (BURST_MAX + 2 + GATE_DIV - 1) / GATE_DIV;
  localparam int ROUND_CYC = GATE_DIV * ((ROUND_STEPS > 3) ? ROUND_STEPS : 3);
  // The first round waits for a third channel's tenure only where one can request again in time.
  localparam bit FIRST_WAITS_OWNER = (NREQ >= 4) || ((NREQ == 3) && (GATE_DIV >= 2));
  localparam int FIRST_OWNER_CYC = (3 * GATE_DIV > ROUND_CYC - GATE_DIV) ? 3 * GATE_DIV :
      ROUND_CYC - GATE_DIV;
  localparam int FIRST_CYC = FIRST_WAITS_OWNER ? FIRST_OWNER_CYC : 3 * GATE_DIV;
  localparam int LAT_RG = (NREQ - 1) * ROUND_CYC + FIRST_CYC;
  localparam int LAT_W = $clog2(LAT_RG + 2);
  localparam int TENURE_W = $clog2(TENURE_MAX + 2);
  // cg_en counts as high throughout when it was high since before the current owner's grant,
  // at most T cycles before the request, plus one divider period.
  localparam int CG_SETTLE = TENURE_MAX + GATE_DIV;
  localparam int CG_RUN_W = $clog2(CG_SETTLE + 1);
  localparam int PHASE_CNT_W = 4;
  localparam int unsigned TENURE_MAX_U = TENURE_MAX;
  localparam int unsigned CG_SETTLE_U = CG_SETTLE;
  localparam int unsigned LAT_RG_U = LAT_RG;

  logic [NREQ-1:0] in_idle;
  logic [NREQ-1:0] in_req;
  logic [NREQ-1:0] waiting;
  logic [NREQ-1:0] owning;
  always_comb begin
    for (int k = 0; k < NREQ; k++) begin
      in_idle[k] = hs_state[k*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W] == HS_IDLE;
      in_req[k]  = hs_state[k*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W] == HS_REQ;
      waiting[k] = hs_state[k*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W] == HS_WAIT;
      owning[k]  = hs_state[k*`ZDMA_HS_STATE_W+:`ZDMA_HS_STATE_W] == HS_OWN;
    end
  end

  // A requester waits for a grant that nothing pending or sampled will ever give.
  wire  [       NREQ-1:0] stuck_vec = waiting & ~pending & ~taken;
  wire                    stuck = stuck_vec != '0;

  // Divider phase as seen from the step enable: cycles since the last enabled cycle.
  logic [PHASE_CNT_W-1:0] since_step_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) since_step_reg <= '0;
    else if (step_en) since_step_reg <= PHASE_CNT_W'(1);
    else if (since_step_reg != '1) since_step_reg <= since_step_reg + 1'b1;
  end
  wire  [PHASE_CNT_W-1:0] phase_seen = step_en ? '0 : since_step_reg;

  logic [       NREQ-1:0] owning_prev_reg;
  logic                   run_prev_reg;
  always_ff @(posedge clk) begin
    owning_prev_reg <= owning;
    run_prev_reg    <= rst_n;
  end

  // Length of the current tenure, this cycle included; over T voids the latency check.
  logic [TENURE_W-1:0] tenure_reg;
  wire  [TENURE_W-1:0] tenure_now = (own == '0) ? '0 :
      (tenure_reg == '1) ? tenure_reg : tenure_reg + 1'b1;
  wire tenure_over = 32'(tenure_now) > TENURE_MAX_U;
  always_ff @(posedge clk) begin
    if (!rst_n) tenure_reg <= '0;
    else tenure_reg <= tenure_now;
  end

  // Consecutive cycles with cg_en high before this one, saturating at CG_SETTLE.
  logic [CG_RUN_W-1:0] cg_run_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || !cg_en) cg_run_reg <= '0;
    else if (32'(cg_run_reg) < CG_SETTLE_U) cg_run_reg <= cg_run_reg + 1'b1;
  end
  wire cg_settled = cg_en && (32'(cg_run_reg) == CG_SETTLE_U);

  wire abort_taken = (cancel & waiting) != '0;

`ifndef ZDMA_CHK_NO_ASSERT
  a_no_stuck :
  assert property (@(posedge clk) disable iff (!rst_n) !stuck);
  a_own_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (own & (own - 1'b1)) == '0);
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & (gnt - 1'b1)) == '0);
  // The request and own vectors agree with the requesters' states.
  a_req_state :
  assert property (@(posedge clk) disable iff (!rst_n) req == in_req);
  a_own_state :
  assert property (@(posedge clk) disable iff (!rst_n) own == owning);
  // Invariants: an owner is never pending and never sampled.
  a_own_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (owning & pending) == '0);
  a_own_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (own & taken) == '0);
  a_idle_pending_not_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arb_state != ARB_IDLE) || ((pending & owning) == '0));
`endif

  // Request-to-grant: cycles since the request pulse, valid while cg_en stays high (and was
  // high for CG_SETTLE cycles before the request) and every tenure in the wait stays within T.
  logic [NREQ-1:0] lat_armed;
  for (genvar r = 0; r < NREQ; r++) begin : g_lat
    logic [LAT_W-1:0] wait_cnt_reg;
    logic             lat_valid_reg;
    assign lat_armed[r] = waiting[r] && lat_valid_reg && !tenure_over;
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_cnt_reg  <= '0;
        lat_valid_reg <= 1'b0;
      end else if (in_req[r]) begin
        wait_cnt_reg  <= LAT_W'(1);
        lat_valid_reg <= cg_settled && !tenure_over;
      end else if (waiting[r]) begin
        if (wait_cnt_reg != '1) wait_cnt_reg <= wait_cnt_reg + 1'b1;
        lat_valid_reg <= lat_valid_reg && cg_en && !tenure_over;
      end else begin
        wait_cnt_reg  <= '0;
        lat_valid_reg <= 1'b0;
      end
    end
`ifndef ZDMA_CHK_NO_ASSERT
`ifndef ZDMA_CHK_NO_LATENCY
    a_latency_rg :
    assert property (@(posedge clk) disable iff (!rst_n)
      !lat_armed[r] || (32'(wait_cnt_reg) <= LAT_RG_U));
`endif
`endif
  end

  // Ordinary activity: a grant given, an abort taken, a burst done.
  c_grant_given :
  cover property (@(posedge clk) disable iff (!rst_n) (gnt & waiting) != '0);
  c_abort_taken :
  cover property (@(posedge clk) disable iff (!rst_n) abort_taken);
  c_burst_done :
  cover property (@(posedge clk) disable iff (!rst_n) run_prev_reg &&
    ((owning_prev_reg & ~owning) != '0));

`ifndef ZDMA_CHK_NO_STUCK_COVER
  c_stuck :
  cover property (@(posedge clk) disable iff (!rst_n) stuck);
`endif

`ifndef ZDMA_CHK_NO_FSM_COVER
  // An abort taken in each divider phase, and in a cycle with the step enable low.
  for (genvar p = 0; p < GATE_DIV; p++) begin : g_abort_phase
    localparam int unsigned PHASE_U = p;
    c_abort_phase :
    cover property (@(posedge clk) disable iff (!rst_n)
      abort_taken && (phase_seen == PHASE_CNT_W'(PHASE_U)));
  end
  c_abort_step_low :
  cover property (@(posedge clk) disable iff (!rst_n) abort_taken && !step_en);
  // A grant that reaches a requester not in WAIT is dropped.
  c_dropped_grant :
  cover property (@(posedge clk) disable iff (!rst_n) (gnt & ~waiting) != '0);
  // A request the latency bound applies to: the bound is not void.
  c_latency_armed :
  cover property (@(posedge clk) disable iff (!rst_n) lat_armed != '0);
  c_all_pending :
  cover property (@(posedge clk) disable iff (!rst_n) pending == '1);
  // A pending bit left by an abort in REQ after a stale sample, seen with the arbiter IDLE and
  // the requester back in REQ; with every cycle enabled the arbiter samples it first.
  if (GATE_DIV > 1) begin : g_left_req
    c_pending_left_req :
    cover property (@(posedge clk) disable iff (!rst_n)
      (arb_state == ARB_IDLE) && (waiting == '0) && ((pending & in_req) != '0));
  end
  c_pending_left_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    (arb_state == ARB_IDLE) && (waiting == '0) && ((pending & in_idle) != '0));
`endif

endmodule
