// zdma_req_hs: requester side of the request handshake, one per channel.
// An abort before the arbiter samples the request cancels it in any phase of the step enable;
// a grant wins over an abort in the same cycle and a grant outside WAIT is ignored.
// State encoding (fixed, ZDMA_HS_* in zdma_defs.vh): IDLE 0, REQ 1, WAIT 2, OWN 3.
`include "zdma_defs.vh"
module zdma_req_hs (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        need,
    input  wire                        abort,
    input  wire                        burst_end,
    input  wire                        gnt,
    input  wire                        taken,
    output wire                        req,
    output wire                        cancel,
    output wire                        own,
    output wire                        grant_take,
    output wire [`ZDMA_HS_STATE_W-1:0] hs_state
);

  reg [`ZDMA_HS_STATE_W-1:0] state_reg;
  reg [`ZDMA_HS_STATE_W-1:0] state_next;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      `ZDMA_HS_IDLE: begin
        if (need) state_next = `ZDMA_HS_REQ;
      end
      `ZDMA_HS_REQ: begin
        if (abort) state_next = `ZDMA_HS_IDLE;
        else state_next = `ZDMA_HS_WAIT;
      end
      `ZDMA_HS_WAIT: begin
        if (gnt) state_next = `ZDMA_HS_OWN;
        else if (abort && !taken) state_next = `ZDMA_HS_IDLE;
      end
      `ZDMA_HS_OWN: begin
        if (burst_end) state_next = `ZDMA_HS_IDLE;
      end
      default: state_next = `ZDMA_HS_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) state_reg <= `ZDMA_HS_IDLE;
    else state_reg <= state_next;
  end

  assign req        = (state_reg == `ZDMA_HS_REQ);
  assign cancel     = abort && !taken;
  assign own        = (state_reg == `ZDMA_HS_OWN);
  assign grant_take = (state_reg == `ZDMA_HS_WAIT) && gnt;
  assign hs_state   = state_reg;

endmodule
