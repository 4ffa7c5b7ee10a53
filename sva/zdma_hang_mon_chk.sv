// zdma_hang_mon_chk: bound checker of the hang monitor. It counts the armed condition on its own,
// from the ports only, and checks hang timing, the freeze, clear and reset against that count.
// History lives in helper registers, so each property is one clocked expression that Verilator
// and Yosys both read.
module zdma_hang_mon_chk #(
    parameter NREQ     = 4,
    parameter STATE_W  = 46,
    parameter HANG_CYC = 64
) (
    input wire               clk,
    input wire               rst_n,
    input wire [   NREQ-1:0] waiting,
    input wire               arb_idle,
    input wire [   NREQ-1:0] pending,
    input wire [STATE_W-1:0] state_in,
    input wire               hang_clear,
    input wire               hang,
    input wire [STATE_W-1:0] frozen_state
);
  localparam RUN_W = $clog2(HANG_CYC + 1);
  localparam [RUN_W-1:0] RUN_FULL = HANG_CYC[RUN_W-1:0];
  localparam [RUN_W-1:0] RUN_LAST = RUN_FULL - 1'b1;

  wire               cond = (waiting != {NREQ{1'b0}}) && arb_idle && (pending == {NREQ{1'b0}});
  // A cycle counts towards a hang only with the monitor armed: no hang yet and no clear.
  wire               armed_cond = cond && !hang && !hang_clear;

  // run_reg: consecutive armed-condition cycles up to the previous one, saturating at HANG_CYC.
  reg  [  RUN_W-1:0] run_reg;
  reg                hang_prev_reg;
  reg                clear_prev_reg;
  reg  [STATE_W-1:0] state_prev_reg;
  reg  [STATE_W-1:0] frozen_prev_reg;
  reg  [STATE_W-1:0] completing_state_reg;
  reg                hang_cleared_reg;
  // Not reset: it records the reset itself.
  reg                rst_prev_reg;
  // Checker only, an initial value: tells the power-up reset from a reset in operation for two
  // covers. No design register relies on an initial value.
  reg                past_valid_reg;
  initial past_valid_reg = 1'b0;

  always @(posedge clk) begin
    rst_prev_reg   <= !rst_n;
    past_valid_reg <= 1'b1;
    if (!rst_n) begin
      run_reg          <= {RUN_W{1'b0}};
      hang_prev_reg    <= 1'b0;
      clear_prev_reg   <= 1'b0;
      hang_cleared_reg <= 1'b0;
    end else begin
      if (!armed_cond) run_reg <= {RUN_W{1'b0}};
      else if (run_reg != RUN_FULL) run_reg <= run_reg + 1'b1;
      hang_prev_reg  <= hang;
      clear_prev_reg <= hang_clear;
      if (hang && hang_clear) hang_cleared_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    state_prev_reg  <= state_in;
    frozen_prev_reg <= frozen_state;
    if (armed_cond && run_reg == RUN_LAST) completing_state_reg <= state_in;
  end

  wire hang_rose = hang && !hang_prev_reg;
  wire hang_kept = hang_prev_reg && !clear_prev_reg;

  // The condition held armed in the last HANG_CYC cycles: hang is high now.
  a_hang_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) run_reg != RUN_FULL || hang);
  // Hang rises only after HANG_CYC armed-condition cycles: never earlier, never without them.
  a_hang_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) !hang_rose || run_reg == RUN_FULL);
  // Hang holds until a clear, whatever the condition does.
  a_hang_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !hang_kept || hang);
  // A clear drops hang in the next cycle and lets no new hang rise in it.
  a_clear_drops :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_prev_reg || !hang);
  // Not frozen: the pins show the state of the previous cycle.
  a_frozen_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      hang_kept || rst_prev_reg || frozen_state == state_prev_reg);
  // Frozen: the pins hold while hang stays high.
  a_frozen_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hang_kept || frozen_state == frozen_prev_reg);
  // While hung, the pins show the state of the cycle that completed the count.
  a_frozen_is_completing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hang || frozen_state == completing_state_reg);
  // A reset clears hang and the pins.
  a_reset_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg || (!hang && frozen_state == {STATE_W{1'b0}}));

  c_hang_raised :
  cover property (@(posedge clk) disable iff (!rst_n) hang_rose);
  c_hang_set :
  cover property (@(posedge clk) disable iff (!rst_n) armed_cond && run_reg == RUN_LAST);
  c_hang_hold :
  cover property (@(posedge clk) disable iff (!rst_n) hang_kept && hang && !hang_clear);
  c_hang_hold_after_cond :
  cover property (@(posedge clk) disable iff (!rst_n) hang_kept && !cond);
  c_frozen_against_change :
  cover property (@(posedge clk) disable iff (!rst_n) hang_kept && state_in != frozen_state);
  c_hang_clear :
  cover property (@(posedge clk) disable iff (!rst_n) hang && hang_clear);
  c_clear_while_cond :
  cover property (@(posedge clk) disable iff (!rst_n) hang && hang_clear && cond);
  c_rearmed :
  cover property (@(posedge clk) disable iff (!rst_n) hang_rose && hang_cleared_reg);
  c_reset_while_hung :
  cover property (@(posedge clk) past_valid_reg && !rst_n && hang);

  // The count branches exist only when the count has more than one value.
  generate
    if (HANG_CYC > 1) begin : g_count_covers
      c_count_increment :
      cover property (@(posedge clk) disable iff (!rst_n)
          armed_cond && run_reg != {RUN_W{1'b0}} && run_reg != RUN_LAST);
      c_count_reset_on_cond :
      cover property (@(posedge clk) disable iff (!rst_n) !cond && run_reg != {RUN_W{1'b0}});
      c_count_reset_on_clear :
      cover property (@(posedge clk) disable iff (!rst_n)
          cond && !hang && hang_clear && run_reg != {RUN_W{1'b0}});
      c_reset_while_counting :
      cover property (@(posedge clk) past_valid_reg && !rst_n && run_reg != {RUN_W{1'b0}});
    end
  endgenerate
endmodule

bind zdma_hang_mon zdma_hang_mon_chk #(
    .NREQ    (NREQ),
    .STATE_W (STATE_W),
    .HANG_CYC(HANG_CYC)
) u_zdma_hang_mon_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .waiting     (waiting),
    .arb_idle    (arb_idle),
    .pending     (pending),
    .state_in    (state_in),
    .hang_clear  (hang_clear),
    .hang        (hang),
    .frozen_state(frozen_state)
);
