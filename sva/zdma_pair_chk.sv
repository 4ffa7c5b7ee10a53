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

  // Latency figures for every pattern of cg_en: T the longest tenure, P the longest arbitration
  // round (sample, GRANT and pulse, or a release just missed by an enabled cycle), F the first
  // round, which waits for a third channel's tenure only where that channel can ask again in time.
  localparam int TENURE_MAX = BURST_MAX + 1;
  localparam int ROUND_CYC = (3 * GATE_DIV > TENURE_MAX + GATE_DIV) ? 3 * GATE_DIV :
      TENURE_MAX + GATE_DIV;
  localparam int FIRST_CYC = ((NREQ >= 4) || ((NREQ == 3) && (GATE_DIV >= 2))) &&
      (TENURE_MAX + GATE_DIV - 1 > 3 * GATE_DIV) ? TENURE_MAX + GATE_DIV - 1 : 3 * GATE_DIV;
  localparam int LAT_RG = (NREQ - 1) * ROUND_CYC + FIRST_CYC;
  localparam int LAT_W = $clog2(LAT_RG + 2);
  localparam int TENURE_W = $clog2(TENURE_MAX + 2);
  localparam int PHASE_CNT_W = 4;
  localparam int unsigned TENURE_MAX_U = TENURE_MAX;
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

  // Request-to-grant: per requester, the cycles from its request pulse, valid in WAIT for any
  // pattern of cg_en while every tenure in the wait stays within T. The count holds the WAIT
  // cycles before this one and is zero outside WAIT: a requester leaves WAIT on its grant or its
  // cancel, and stays otherwise.
  logic [NREQ-1:0] lat_armed;
`ifdef ZDMA_CHK_LATENCY_COVER
  logic [NREQ-1:0] lat_reached;
`endif
  logic [NREQ-1:0] lat_cg_switched;
  for (genvar r = 0; r < NREQ; r++) begin : g_lat
    logic [LAT_W-1:0] wait_cnt_reg;
    logic             lat_void_reg;
    wire              wait_stays = waiting[r] && !gnt[r] && !cancel[r];
    wire  [LAT_W-1:0] lat_now = (wait_cnt_reg == '1) ? wait_cnt_reg : wait_cnt_reg + 1'b1;
    assign lat_armed[r] = waiting[r] && !lat_void_reg && !tenure_over;
`ifdef ZDMA_CHK_LATENCY_COVER
    assign lat_reached[r] = lat_armed[r] && gnt[r] && (32'(lat_now) == LAT_RG_U);
`endif
    always_ff @(posedge clk) begin
      if (!rst_n || !wait_stays) wait_cnt_reg <= '0;
      else if (wait_cnt_reg != '1) wait_cnt_reg <= wait_cnt_reg + 1'b1;
    end
    // cg_en at the request, and whether it has changed since, for the cover of a switch.
    logic cg_at_req_reg;
    logic cg_switch_reg;
    assign lat_cg_switched[r] = cg_switch_reg || (cg_en != cg_at_req_reg);
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cg_at_req_reg <= 1'b0;
        cg_switch_reg <= 1'b0;
      end else if (in_req[r]) begin
        cg_at_req_reg <= cg_en;
        cg_switch_reg <= 1'b0;
      end else begin
        cg_switch_reg <= lat_cg_switched[r];
      end
    end
    always_ff @(posedge clk) begin
      if (!rst_n) lat_void_reg <= 1'b0;
      else if (in_req[r]) lat_void_reg <= tenure_over;
      else lat_void_reg <= wait_stays && (lat_void_reg || tenure_over);
    end
`ifndef ZDMA_CHK_NO_ASSERT
`ifndef ZDMA_CHK_NO_LATENCY
    a_latency_rg :
    assert property (@(posedge clk) disable iff (!rst_n)
      !lat_armed[r] || (32'(lat_now) <= LAT_RG_U));
`endif
`endif
  end

`ifndef ZDMA_CHK_NO_ASSERT
`ifndef ZDMA_CHK_NO_LATENCY
`ifdef ZDMA_CHK_LATENCY_INV
  // Strengthening of the bound for its proofs, given tenures of at most T cycles, each lemma an
  // assertion. The progress lemma: a waiting requester's count, plus the worst time W to the
  // next grant pulse, plus P for each grant the round robin may still give before its own, stays
  // within L_RG. It holds where F >= P - 1, the corners whose first round waits for a tenure.
  localparam int unsigned GATE_DIV_U = GATE_DIV;
  localparam int unsigned NREQ_U = NREQ;
  localparam int unsigned ROUND_CYC_U = ROUND_CYC;
  localparam logic [`ZDMA_IDX_W-1:0] IDX_LAST = `ZDMA_IDX_W'(NREQ - 1);
  localparam logic [`ZDMA_ARB_STATE_W-1:0] ARB_SAMPLE = `ZDMA_ARB_SAMPLE;
  localparam logic [`ZDMA_ARB_STATE_W-1:0] ARB_GRANT = `ZDMA_ARB_GRANT;

  // The last sampled winner (NREQ-1 after reset, so that the next search starts at 0).
  logic [`ZDMA_IDX_W-1:0] last_win_reg;
  logic [`ZDMA_IDX_W-1:0] taken_idx;
  logic [       NREQ-1:0] last_win_hot;
  always_comb begin
    taken_idx = '0;
    for (int unsigned k = 0; k < NREQ_U; k++) if (taken[k]) taken_idx = `ZDMA_IDX_W'(k);
  end
  wire [`ZDMA_IDX_W-1:0] win_now = (taken != '0) ? taken_idx : last_win_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) last_win_reg <= IDX_LAST;
    else last_win_reg <= win_now;
  end
  always_comb begin
    for (int unsigned k = 0; k < NREQ_U; k++) last_win_hot[k] = (last_win_reg == `ZDMA_IDX_W'(k));
  end

  // W from the arbiter state, the cycles to the next enabled cycle and the owner's release.
  int unsigned next_step;
  int unsigned release_in;
  int unsigned release_worst;
  int unsigned grant_worst;
  always_comb begin
    next_step = step_en ? 0 : GATE_DIV_U - 32'(phase_seen);
    release_in = (own == '0) ? 0 : TENURE_MAX_U + 1 - 32'(tenure_now);
    release_worst = (release_in >= 2) ? release_in - 1 + GATE_DIV_U : 0;
    case (arb_state)
      ARB_GRANT: begin
        grant_worst = (next_step > release_worst) ? next_step : release_worst;
        if ((release_in == 1) && step_en) grant_worst = GATE_DIV_U;
      end
      ARB_SAMPLE:
      grant_worst = (next_step + GATE_DIV_U > release_worst) ? next_step + GATE_DIV_U :
          release_worst;
      default:
      grant_worst = (next_step + 2 * GATE_DIV_U > release_worst) ? next_step + 2 * GATE_DIV_U :
          release_worst;
    endcase
  end

  a_lat_tenure_within :
  assert property (@(posedge clk) disable iff (!rst_n) !tenure_over);
  a_lat_phase_seen :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(phase_seen) < GATE_DIV_U);
  // A sample comes after the owner's first cycle; with the arbiter IDLE the owner is the last
  // winner, as no sample has come since its grant.
  a_lat_busy_tenure :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arb_state == ARB_IDLE) || (own == '0) || (32'(tenure_now) >= 2));
  a_lat_idle_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arb_state != ARB_IDLE) || (own == '0) || (own == last_win_hot));

  for (genvar r = 0; r < NREQ; r++) begin : g_lat_inv
    localparam int REQ_IDX = r;
    // Grants the round robin may give before this requester's: the winner's if it is another,
    // and one for each index from the search start up to this one.
    int unsigned ahead;
    always_comb begin
      int offset;
      offset = REQ_IDX - int'(win_now) - ((arb_state == ARB_IDLE) ? 1 : 0);
      if (offset < 0) offset = offset + NREQ;
      ahead = unsigned'(offset);
    end
    a_lat_cnt_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
      (g_lat[r].wait_cnt_reg == '0) || waiting[r]);
    a_lat_not_void :
    assert property (@(posedge clk) disable iff (!rst_n) !g_lat[r].lat_void_reg);
    if (FIRST_CYC + 1 >= ROUND_CYC) begin : g_progress
      a_lat_progress :
      assert property (@(posedge clk) disable iff (!rst_n)
        !waiting[r] || (32'(g_lat[r].lat_now) + grant_worst + ahead * ROUND_CYC_U <= LAT_RG_U));
    end
  end
`endif
`endif
`endif

  // Ordinary activity: a grant given, an abort taken, a burst done.
  c_grant_given :
  cover property (@(posedge clk) disable iff (!rst_n) (gnt & waiting) != '0);
  c_abort_taken :
  cover property (@(posedge clk) disable iff (!rst_n) abort_taken);
  c_burst_done :
  cover property (@(posedge clk) disable iff (!rst_n) run_prev_reg &&
    ((owning_prev_reg & ~owning) != '0));

`ifdef ZDMA_CHK_LATENCY_COVER
  // The bound is tight: a grant taken exactly L_RG cycles after the request. Its own runs only,
  // as the wait is deeper than the other cover runs reach.
  c_latency_rg_reached :
  cover property (@(posedge clk) disable iff (!rst_n) lat_reached != '0);
`endif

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
  // A grant within the bound to a request whose wait saw cg_en switch.
  c_latency_cg_switch :
  cover property (@(posedge clk) disable iff (!rst_n) (lat_armed & gnt & lat_cg_switched) != '0);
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
