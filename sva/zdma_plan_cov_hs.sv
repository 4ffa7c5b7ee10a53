// zdma_plan_cov_hs: cover points of the verification plan ("Cover points") in zdma_req_hs.
// Each is a clocked cover of one expression, history in helper registers; make coverage reads
// their counts from the merged coverage and needs every one.
`include "zdma_defs.vh"

// Requester: every state and every transition.
module zdma_plan_cov_hs (
    input logic                        clk,
    input logic                        rst_n,
    input logic [`ZDMA_HS_STATE_W-1:0] hs_state
);

  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_IDLE = `ZDMA_HS_IDLE;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_REQ = `ZDMA_HS_REQ;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_WAIT = `ZDMA_HS_WAIT;
  localparam logic [`ZDMA_HS_STATE_W-1:0] HS_OWN = `ZDMA_HS_OWN;

  // The previous state, valid from the second cycle out of reset.
  logic                        run_prev_reg;
  logic [`ZDMA_HS_STATE_W-1:0] prev_reg;
  always_ff @(posedge clk) begin
    run_prev_reg <= rst_n;
    prev_reg     <= hs_state;
  end
  wire moved_from_idle = run_prev_reg && rst_n && (prev_reg == HS_IDLE);
  wire moved_from_req = run_prev_reg && rst_n && (prev_reg == HS_REQ);
  wire moved_from_wait = run_prev_reg && rst_n && (prev_reg == HS_WAIT);
  wire moved_from_own = run_prev_reg && rst_n && (prev_reg == HS_OWN);

  c_plan_hs_idle :
  cover property (@(posedge clk) rst_n && (hs_state == HS_IDLE));
  c_plan_hs_req :
  cover property (@(posedge clk) rst_n && (hs_state == HS_REQ));
  c_plan_hs_wait :
  cover property (@(posedge clk) rst_n && (hs_state == HS_WAIT));
  c_plan_hs_own :
  cover property (@(posedge clk) rst_n && (hs_state == HS_OWN));
  c_plan_hs_idle_idle :
  cover property (@(posedge clk) moved_from_idle && (hs_state == HS_IDLE));
  c_plan_hs_idle_req :
  cover property (@(posedge clk) moved_from_idle && (hs_state == HS_REQ));
  c_plan_hs_req_idle :
  cover property (@(posedge clk) moved_from_req && (hs_state == HS_IDLE));
  c_plan_hs_req_wait :
  cover property (@(posedge clk) moved_from_req && (hs_state == HS_WAIT));
  c_plan_hs_wait_wait :
  cover property (@(posedge clk) moved_from_wait && (hs_state == HS_WAIT));
  c_plan_hs_wait_own :
  cover property (@(posedge clk) moved_from_wait && (hs_state == HS_OWN));
  c_plan_hs_wait_idle :
  cover property (@(posedge clk) moved_from_wait && (hs_state == HS_IDLE));
  c_plan_hs_own_own :
  cover property (@(posedge clk) moved_from_own && (hs_state == HS_OWN));
  c_plan_hs_own_idle :
  cover property (@(posedge clk) moved_from_own && (hs_state == HS_IDLE));

endmodule

bind zdma_req_hs zdma_plan_cov_hs u_plan_cov_hs (
    .clk     (clk),
    .rst_n   (rst_n),
    .hs_state(hs_state)
);
