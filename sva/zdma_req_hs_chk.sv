// Bound checker of zdma_req_hs: the requester's next-state table and outputs, written from the
// specification, with covers of every state, every transition and the abort branches.
`include "zdma_defs.vh"
module zdma_req_hs_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        need,
    input logic                        abort,
    input logic                        burst_end,
    input logic                        gnt,
    input logic                        taken,
    input logic                        req,
    input logic                        cancel,
    input logic                        own,
    input logic                        grant_take,
    input logic [`ZDMA_HS_STATE_W-1:0] hs_state
);

  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_IDLE = `ZDMA_HS_IDLE;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_REQ = `ZDMA_HS_REQ;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_WAIT = `ZDMA_HS_WAIT;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_OWN = `ZDMA_HS_OWN;

  // Next state per the requester table, first match wins.
  logic [`ZDMA_HS_STATE_W-1:0] state_model;
  always_comb begin
    case (hs_state)
      HS_IDLE: state_model = need ? HS_REQ : HS_IDLE;
      HS_REQ:  state_model = abort ? HS_IDLE : HS_WAIT;
      HS_WAIT: begin
        if (gnt) state_model = HS_OWN;
        else if (abort && !taken) state_model = HS_IDLE;
        else state_model = HS_WAIT;
      end
      default: state_model = burst_end ? HS_IDLE : HS_OWN;
    endcase
  end

  // History for the one-expression properties: the previous cycle's reset, state and model.
  logic                        run_prev_reg;
  logic [`ZDMA_HS_STATE_W-1:0] state_prev_reg;
  logic [`ZDMA_HS_STATE_W-1:0] state_expect_reg;
  always_ff @(posedge clk) begin
    run_prev_reg     <= rst_n;
    state_prev_reg   <= hs_state;
    state_expect_reg <= state_model;
  end

  // One bit per transition, indexed {previous state, state}, set only out of reset.
  localparam int MOVES = 1 << (2 * `ZDMA_HS_STATE_W);
  logic [MOVES-1:0] move_hot;
  assign move_hot = run_prev_reg ? (MOVES'(1) << {state_prev_reg, hs_state}) : '0;

`ifndef ZDMA_CHK_NO_ASSERT
  // The state follows the table; the first cycle after reset is IDLE.
  a_hs_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    hs_state == (run_prev_reg ? state_expect_reg : HS_IDLE));
  a_hs_req :
  assert property (@(posedge clk) disable iff (!rst_n) req == (hs_state == HS_REQ));
  a_hs_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) cancel == (abort && !taken));
  a_hs_own :
  assert property (@(posedge clk) disable iff (!rst_n) own == (hs_state == HS_OWN));
  a_hs_grant_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_take == ((hs_state == HS_WAIT) && gnt));
`endif

`ifndef ZDMA_CHK_NO_FSM_COVER
  c_hs_idle :
  cover property (@(posedge clk) disable iff (!rst_n) hs_state == HS_IDLE);
  c_hs_req :
  cover property (@(posedge clk) disable iff (!rst_n) hs_state == HS_REQ);
  c_hs_wait :
  cover property (@(posedge clk) disable iff (!rst_n) hs_state == HS_WAIT);
  c_hs_own :
  cover property (@(posedge clk) disable iff (!rst_n) hs_state == HS_OWN);
  c_hs_idle_idle :
  cover property (@(posedge clk) disable iff (!rst_n) move_hot[{HS_IDLE, HS_IDLE}]);
  c_hs_idle_req :
  cover property (@(posedge clk) disable iff (!rst_n) move_hot[{HS_IDLE, HS_REQ}]);
  c_hs_req_idle :
  cover property (@(posedge clk) disable iff (!rst_n) move_hot[{HS_REQ, HS_IDLE}]);
  c_hs_req_wait :
  cover property (@(posedge clk) disable iff (!rst_n) move_hot[{HS_REQ, HS_WAIT}]);
  c_hs_wait_wait :
  cover property (@(posedge clk) disable iff (!rst_n) move_hot[{HS_WAIT, HS_WAIT}]);
  c_hs_wait_own :
  cover property (@(posedge clk) disable iff (!rst_n) move_hot[{HS_WAIT, HS_OWN}]);
  c_hs_wait_idle :
  cover property (@(posedge clk) disable iff (!rst_n) move_hot[{HS_WAIT, HS_IDLE}]);
  c_hs_own_own :
  cover property (@(posedge clk) disable iff (!rst_n) move_hot[{HS_OWN, HS_OWN}]);
  c_hs_own_idle :
  cover property (@(posedge clk) disable iff (!rst_n) move_hot[{HS_OWN, HS_IDLE}]);
  // A grant and an abort in the same cycle: the grant wins.
  c_hs_grant_over_abort :
  cover property (@(posedge clk) disable iff (!rst_n) (hs_state == HS_WAIT) && gnt && abort);
  // An abort after the sample: the requester keeps waiting for the grant it must hand back.
  c_hs_abort_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
    (hs_state == HS_WAIT) && abort && taken && !gnt);
  // A cancel is raised in every state, not only in WAIT.
  c_hs_cancel_idle :
  cover property (@(posedge clk) disable iff (!rst_n) (hs_state == HS_IDLE) && cancel);
  c_hs_cancel_req :
  cover property (@(posedge clk) disable iff (!rst_n) (hs_state == HS_REQ) && cancel);
  c_hs_cancel_wait :
  cover property (@(posedge clk) disable iff (!rst_n) (hs_state == HS_WAIT) && cancel);
  c_hs_cancel_own :
  cover property (@(posedge clk) disable iff (!rst_n) (hs_state == HS_OWN) && cancel);
  // An abort in REQ after a stale sample: the requester leaves, its pending bit stays set.
  c_hs_req_abort_taken :
  cover property (@(posedge clk) disable iff (!rst_n) (hs_state == HS_REQ) && abort && taken);
  // A grant outside WAIT is ignored.
  c_hs_gnt_outside_wait :
  cover property (@(posedge clk) disable iff (!rst_n) (hs_state != HS_WAIT) && gnt);
`endif

endmodule

bind zdma_req_hs zdma_req_hs_chk u_req_hs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .need      (need),
    .abort     (abort),
    .burst_end (burst_end),
    .gnt       (gnt),
    .taken     (taken),
    .req       (req),
    .cancel    (cancel),
    .own       (own),
    .grant_take(grant_take),
    .hs_state  (hs_state)
);
