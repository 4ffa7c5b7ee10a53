// zdma_hang_mon: raises hang after HANG_CYC consecutive cycles of "a requester waits, the arbiter
// is idle, nothing is pending", and freezes the state vector on its pins until hang_clear.
// Before a hang frozen_state follows state_in one cycle late; a reset clears everything.
`include "zdma_defs.vh"
module zdma_hang_mon #(
    parameter NREQ     = 4,
    parameter STATE_W  = 46,
    parameter HANG_CYC = 64
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [   NREQ-1:0] waiting,
    input  wire               arb_idle,
    input  wire [   NREQ-1:0] pending,
    input  wire [STATE_W-1:0] state_in,
    input  wire               hang_clear,
    output wire               hang,
    output wire [STATE_W-1:0] frozen_state
);

  // Parameter ranges: an illegal value instantiates a module that does not exist.
  generate
    if (NREQ < 1 || NREQ > 16) begin : g_bad_nreq
      zdma_hang_mon_illegal_NREQ u_bad ();
    end
    if (STATE_W < 1 || STATE_W > 256) begin : g_bad_state_w
      zdma_hang_mon_illegal_STATE_W u_bad ();
    end
    if (HANG_CYC < 1 || HANG_CYC > 65535) begin : g_bad_hang_cyc
      zdma_hang_mon_illegal_HANG_CYC u_bad ();
    end
  endgenerate

  // The count runs from 0 to HANG_CYC-1.
  localparam COUNT_W = (HANG_CYC > 1) ? $clog2(HANG_CYC) : 1;
  localparam integer COUNT_LAST_INT = HANG_CYC - 1;
  localparam [COUNT_W-1:0] COUNT_LAST = COUNT_LAST_INT[COUNT_W-1:0];

  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  reg                hang_reg;
  reg                hang_next;
  reg  [STATE_W-1:0] frozen_reg;
  reg  [STATE_W-1:0] frozen_next;

  wire               cond = (waiting != {NREQ{1'b0}}) && arb_idle && (pending == {NREQ{1'b0}});
  wire               count_done = (count_reg == COUNT_LAST);

  always @* begin
    if (hang_clear || hang_reg || !cond || count_done) count_next = {COUNT_W{1'b0}};
    else count_next = count_reg + 1'b1;
    if (hang_reg) hang_next = !hang_clear;
    else hang_next = !hang_clear && cond && count_done;
    if (hang_reg && !hang_clear) frozen_next = frozen_reg;
    else frozen_next = state_in;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg  <= {COUNT_W{1'b0}};
      hang_reg   <= 1'b0;
      frozen_reg <= {STATE_W{1'b0}};
    end else begin
      count_reg  <= count_next;
      hang_reg   <= hang_next;
      frozen_reg <= frozen_next;
    end
  end

  assign hang         = hang_reg;
  assign frozen_state = frozen_reg;

endmodule
