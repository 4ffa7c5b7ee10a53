// zdma_cg_ctl_chk: bound checker of the clock-gating controller and of its clock gate's
// simulation model. Helper registers follow the mode, DIV phase, idle count and wake deadline as
// the specification gives them; the design's registers and its phase count (phase_cnt) come
// through the bind.
module zdma_cg_ctl_chk #(
    parameter NACT     = 1,
    parameter NWAKE    = 4,
    parameter DIV      = 2,
    parameter IDLE_CYC = 16,
    // Width of the design's phase count.
    parameter PHASE_W  = (DIV > 1) ? $clog2(DIV) : 1
) (
    input wire               clk,
    input wire               rst_n,
    input wire [   NACT-1:0] activity,
    input wire [  NWAKE-1:0] wake,
    input wire               force_on,
    input wire               idle_off,
    input wire               test_en,
    input wire               gate_en,
    input wire               gclk,
    input wire [        1:0] mode,
    input wire               running,
    input wire               cg_en,
    input wire [  NWAKE-1:0] wake_pending,
    input wire [        1:0] mode_reg,
    input wire               gate_en_reg,
    input wire [  NWAKE-1:0] wake_pending_reg,
    input wire [PHASE_W-1:0] phase_cnt
);
  localparam [1:0] MODE_RUN = 2'd0;
  localparam [1:0] MODE_DIV = 2'd1;
  localparam [1:0] MODE_OFF = 2'd2;
  localparam [2:0] PHASE_LAST = 3'(DIV - 1);
  localparam [15:0] IDLE_LAST = 16'(IDLE_CYC - 1);
  localparam [3:0] L_WAKE = (DIV > 1) ? 4'(DIV) : 4'd1;

  wire             in_run = (mode == MODE_RUN);
  wire             in_div = (mode == MODE_DIV);
  wire             in_off = (mode == MODE_OFF);
  wire             wake_any = (wake != {NWAKE{1'b0}});
  wire             pending_any = (wake_pending != {NWAKE{1'b0}});
  wire             busy = (activity != {NACT{1'b0}});
  wire             run_request = wake_any || pending_any || force_on || busy;

  // phase_reg: cycles since the DIV spell began, modulo DIV. idle_reg: quiet RUN cycles in a row,
  // back to 0 after the IDLE_CYC-th. due_reg: cycles left until the RUN cycle a wake has made due
  // (0: none).
  reg  [      2:0] phase_reg;
  reg  [     15:0] idle_reg;
  reg  [      3:0] due_reg;
  reg  [      1:0] mode_prev_reg;
  reg              gate_en_prev_reg;
  reg  [NWAKE-1:0] wake_prev_reg;
  reg  [NWAKE-1:0] pending_prev_reg;
  reg              run_request_prev_reg;
  reg              idle_off_prev_reg;
  reg              test_en_prev_reg;
  reg              period_end_prev_reg;
  reg              step_down_prev_reg;
  // Not reset: they record the reset itself. reset_began_off_reg: the last cycle was the first
  // cycle of a reset in operation, in OFF.
  reg              rst_prev_reg;
  reg              reset_began_off_reg;
  // Checker only, an initial value: tells the power-up reset from a reset in operation for one
  // cover. No design register relies on an initial value.
  reg              past_valid_reg;
  initial past_valid_reg = 1'b0;

  wire period_end = in_div && (phase_reg == PHASE_LAST);
  wire step_down = in_run && !run_request && (idle_reg == IDLE_LAST);
  wire [NWAKE-1:0] cleared = pending_prev_reg & ~wake_pending;

  always @(posedge clk) begin
    rst_prev_reg        <= !rst_n;
    reset_began_off_reg <= past_valid_reg && !rst_prev_reg && !rst_n && in_off;
    past_valid_reg      <= 1'b1;
    if (!rst_n) begin
      phase_reg            <= 3'd0;
      idle_reg             <= 16'd0;
      due_reg              <= 4'd0;
      mode_prev_reg        <= MODE_RUN;
      gate_en_prev_reg     <= 1'b1;
      wake_prev_reg        <= {NWAKE{1'b0}};
      pending_prev_reg     <= {NWAKE{1'b0}};
      run_request_prev_reg <= 1'b0;
      idle_off_prev_reg    <= 1'b0;
      test_en_prev_reg     <= 1'b0;
      period_end_prev_reg  <= 1'b0;
      step_down_prev_reg   <= 1'b0;
    end else begin
      if (in_div && !period_end) phase_reg <= phase_reg + 3'd1;
      else phase_reg <= 3'd0;
      if (in_run && !run_request && !step_down) idle_reg <= idle_reg + 16'd1;
      else idle_reg <= 16'd0;
      // The latency table: OFF 1 cycle, DIV up to the end of the period, RUN none.
      if (wake_any && in_off) due_reg <= 4'd1;
      else if (wake_any && in_div) due_reg <= 4'(unsigned'(DIV)) - 4'(phase_reg);
      else if (due_reg > 4'd1) due_reg <= due_reg - 4'd1;
      else due_reg <= 4'd0;
      mode_prev_reg        <= mode;
      gate_en_prev_reg     <= gate_en;
      wake_prev_reg        <= wake;
      pending_prev_reg     <= wake_pending;
      run_request_prev_reg <= run_request;
      idle_off_prev_reg    <= idle_off;
      test_en_prev_reg     <= test_en;
      period_end_prev_reg  <= period_end;
      step_down_prev_reg   <= step_down;
    end
  end

  wire from_run = (mode_prev_reg == MODE_RUN);
  wire from_div = (mode_prev_reg == MODE_DIV);
  wire from_off = (mode_prev_reg == MODE_OFF);

  // Outputs: the registers and their decodes.
  a_mode_code :
  assert property (@(posedge clk) disable iff (!rst_n) mode != 2'd3);
  a_pins_are_registers :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode == mode_reg && gate_en == gate_en_reg && wake_pending == wake_pending_reg);
  a_running :
  assert property (@(posedge clk) disable iff (!rst_n) running == in_run);
  a_cg_en :
  assert property (@(posedge clk) disable iff (!rst_n) cg_en == in_div);
  // Reset: RUN, clock running, nothing pending.
  a_reset_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_prev_reg || (in_run && gate_en && !pending_any));
  // Every reset cycle is a pulse, whatever the mode, so the edge that samples the reset reaches
  // the domain. Not disabled by the reset: the reset cycle is the one it is about.
  a_gate_en_in_reset :
  assert property (@(posedge clk) rst_n || gate_en);

  // gate_en by mode: every cycle in RUN, phase 0 of each period in DIV, never in OFF.
  a_gate_en_run :
  assert property (@(posedge clk) disable iff (!rst_n) !in_run || gate_en);
  a_gate_en_div :
  assert property (@(posedge clk) disable iff (!rst_n) !in_div || gate_en == (phase_reg == 3'd0));
  a_gate_en_off :
  assert property (@(posedge clk) disable iff (!rst_n) !in_off || !gate_en);

  // The mode machine. RUN steps down only after the IDLE_CYC-th quiet cycle, to the mode
  // idle_off named in that cycle; a wake, a pending wake, force_on or activity holds it.
  a_run_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !from_run || step_down_prev_reg || in_run);
  a_run_steps_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      !step_down_prev_reg || mode == (idle_off_prev_reg ? MODE_OFF : MODE_DIV));
  a_run_no_step_down_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      !from_run || pending_prev_reg == {NWAKE{1'b0}} || in_run);
  // DIV is left only after the last cycle of a period, and then on any reason to run.
  a_div_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !from_div || (period_end_prev_reg && run_request_prev_reg) || in_div);
  a_div_wakes :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(period_end_prev_reg && run_request_prev_reg) || in_run);
  a_off_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !from_off || run_request_prev_reg || in_off);
  a_off_wakes :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(from_off && run_request_prev_reg) || in_run);
  a_legal_transition :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode == mode_prev_reg || (from_run && (in_div || in_off))
      || ((from_div || from_off) && in_run));

  // Wake-on-request: set after a wake, cleared only after a gate_en pulse that saw it, so a
  // pulse forced by test_en clears nothing.
  a_pending_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_pending == (wake_prev_reg | (pending_prev_reg & {NWAKE{!gate_en_prev_reg}})));
  a_no_lost_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      cleared == {NWAKE{1'b0}} || gate_en_prev_reg);
  a_test_en_no_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !test_en_prev_reg || gate_en_prev_reg || cleared == {NWAKE{1'b0}});
  a_pending_not_off :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_any || !in_off);
  // L_WAKE = max(1, DIV): RUN exactly when the table makes it due.
  a_wake_latency :
  assert property (@(posedge clk) disable iff (!rst_n) due_reg != 4'd1 || in_run);
  // While a wake is due the domain is in DIV with it pending, due at the end of the period, or
  // in its first RUN cycle.
  a_wake_due_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_reg == 4'd0 || (in_run && due_reg == 4'd1)
      || (in_div && pending_any && 4'(phase_reg) + due_reg == 4'(unsigned'(DIV + 1))));

  // The design's phase count against the specification's (always 0 at DIV 1).
  a_phase_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_div || phase_cnt == phase_reg[PHASE_W-1:0]);
  a_phase_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_prev_reg || phase_cnt == '0);

  c_run :
  cover property (@(posedge clk) disable iff (!rst_n) in_run && !rst_prev_reg);
  c_div :
  cover property (@(posedge clk) disable iff (!rst_n) in_div);
  c_off :
  cover property (@(posedge clk) disable iff (!rst_n) in_off);
  c_run_to_div :
  cover property (@(posedge clk) disable iff (!rst_n) from_run && in_div);
  c_run_to_off :
  cover property (@(posedge clk) disable iff (!rst_n) from_run && in_off);
  c_div_to_run :
  cover property (@(posedge clk) disable iff (!rst_n) from_div && in_run);
  c_off_to_run :
  cover property (@(posedge clk) disable iff (!rst_n) from_off && in_run);
  c_off_stays :
  cover property (@(posedge clk) disable iff (!rst_n) from_off && in_off);
  // Each reason to leave DIV and OFF on its own.
  c_div_exit_activity :
  cover property (@(posedge clk) disable iff (!rst_n)
      period_end && busy && !force_on && !wake_any && !pending_any);
  c_div_exit_force_on :
  cover property (@(posedge clk) disable iff (!rst_n)
      period_end && force_on && !busy && !wake_any && !pending_any);
  c_div_exit_wake :
  cover property (@(posedge clk) disable iff (!rst_n)
      period_end && wake_any && !busy && !force_on && !pending_any);
  c_div_next_period :
  cover property (@(posedge clk) disable iff (!rst_n) period_end && !run_request);
  c_div_later_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) from_div && in_div && gate_en);
  c_off_exit_activity :
  cover property (@(posedge clk) disable iff (!rst_n) in_off && busy && !force_on && !wake_any);
  c_off_exit_force_on :
  cover property (@(posedge clk) disable iff (!rst_n) in_off && force_on && !busy && !wake_any);
  c_off_exit_wake :
  cover property (@(posedge clk) disable iff (!rst_n) in_off && wake_any && !busy && !force_on);
  c_gate_off :
  cover property (@(posedge clk) disable iff (!rst_n) !gate_en);
  c_div_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) in_div && gate_en);
  c_wake :
  cover property (@(posedge clk) disable iff (!rst_n) wake_any && !in_run);
  c_pending_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) cleared != {NWAKE{1'b0}});
  c_pending_rewoken :
  cover property (@(posedge clk) disable iff (!rst_n) gate_en && (wake_pending & wake) != '0);
  c_wake_latency_max :
  cover property (@(posedge clk) disable iff (!rst_n) due_reg == L_WAKE);
  c_test_en_forced :
  cover property (@(posedge clk) disable iff (!rst_n) test_en && !gate_en);
  c_reset_in_op :
  cover property (@(posedge clk) past_valid_reg && !rst_n && !in_run);
  // A reset of one cycle in OFF, where only the reset term opens the gate: covered in the cycle
  // after it, with rst_n high again.
  c_reset_one_cycle_off :
  cover property (@(posedge clk) reset_began_off_reg && rst_n);

  genvar phase;
  generate
    for (phase = 0; phase < DIV; phase = phase + 1) begin : g_wake_phase
      c_wake_in_phase :
      cover property (@(posedge clk) disable iff (!rst_n)
          in_div && phase_reg == 3'(unsigned'(phase)) && wake_any);
    end
    if (DIV > 1) begin : g_div_covers
      // A level seen in DIV before the last cycle of the period, which DIV does not hold.
      reg level_seen_reg;
      // Not reset: the last cycle was the first cycle of a reset in operation, in a DIV cycle
      // without a pulse (phase other than 0).
      reg reset_began_div_gap_reg;
      always @(posedge clk) begin
        if (!rst_n || !in_div || period_end) level_seen_reg <= 1'b0;
        else if (busy || force_on) level_seen_reg <= 1'b1;
        reset_began_div_gap_reg <= past_valid_reg && !rst_prev_reg && !rst_n && in_div
            && phase_reg != 3'd0;
      end
      c_div_gate_off :
      cover property (@(posedge clk) disable iff (!rst_n) in_div && !gate_en);
      c_div_level_not_held :
      cover property (@(posedge clk) disable iff (!rst_n)
          period_end && !run_request && level_seen_reg);
      c_pending_in_div :
      cover property (@(posedge clk) disable iff (!rst_n) in_div && pending_any && !wake_any);
      c_test_en_pending_kept :
      cover property (@(posedge clk) disable iff (!rst_n) test_en && !gate_en && pending_any);
      c_div_exit_pending :
      cover property (@(posedge clk) disable iff (!rst_n)
          period_end && pending_any && !wake_any && !busy && !force_on);
      // A reset of one cycle between two DIV pulses, where only the reset term opens the gate.
      c_reset_one_cycle_div_gap :
      cover property (@(posedge clk) reset_began_div_gap_reg && rst_n);
    end
    // The count's branches exist only when it has more than one value.
    if (IDLE_CYC > 1) begin : g_idle_covers
      c_idle_count_up :
      cover property (@(posedge clk) disable iff (!rst_n)
          in_run && !run_request && idle_reg != 16'd0 && !step_down);
      c_idle_broken_activity :
      cover property (@(posedge clk) disable iff (!rst_n)
          in_run && idle_reg != 16'd0 && busy && !force_on && !wake_any && !pending_any);
      c_idle_broken_force_on :
      cover property (@(posedge clk) disable iff (!rst_n)
          in_run && idle_reg != 16'd0 && force_on && !busy && !wake_any && !pending_any);
      c_idle_broken_wake :
      cover property (@(posedge clk) disable iff (!rst_n)
          in_run && idle_reg != 16'd0 && wake_any && !busy && !force_on);
      // A pending bit alone holds the count at 0: it is set only after a wake, which already
      // broke the quiet spell.
      c_idle_held_pending :
      cover property (@(posedge clk) disable iff (!rst_n)
          in_run && pending_any && !wake_any && !busy && !force_on);
    end
  endgenerate

  // The clock gate's simulation model: gclk low while clk is low, and through each high phase the
  // enable the latch held at the rising edge, whatever gate_en and test_en do meanwhile. Single-
  // clock proofs read a cycle-level abstraction of the gate instead and define
  // ZDMA_CG_GATE_ABSTRACT; these properties need both edges of clk.
`ifndef ZDMA_CG_GATE_ABSTRACT
  reg open_rise_reg;
  reg test_rise_reg;
  reg enable_rise_reg;
  reg enable_reg_rise_reg;
  // The last rising edge was not the first, so a reset it sampled was a reset in operation.
  reg later_rise_reg;
  // Checker only, an initial value: the latch holds nothing known before the first low phase.
  reg seen_rise_reg;
  initial seen_rise_reg = 1'b0;

  always @(posedge clk) begin
    open_rise_reg       <= gate_en || test_en;
    test_rise_reg       <= test_en;
    enable_rise_reg     <= gate_en;
    enable_reg_rise_reg <= gate_en_reg;
    later_rise_reg      <= seen_rise_reg;
    seen_rise_reg       <= 1'b1;
  end

  // Sampled at the end of each phase of clk.
  a_gclk_low_phase :
  assert property (@(posedge clk) !gclk);
  a_gclk_high_phase :
  assert property (@(negedge clk) !seen_rise_reg || gclk == open_rise_reg);
  a_test_en_wins :
  assert property (@(negedge clk) !seen_rise_reg || !test_rise_reg || gclk);
  // A rising edge that samples rst_n low appears on gclk, so the domain's synchronous reset
  // takes, a single reset cycle in DIV or OFF included.
  a_reset_edge_on_gclk :
  assert property (@(negedge clk) !seen_rise_reg || !rst_prev_reg || gclk);

  c_gclk_pulse :
  cover property (@(negedge clk) seen_rise_reg && gclk && enable_rise_reg && !test_rise_reg);
  c_gclk_test_pulse :
  cover property (@(negedge clk) seen_rise_reg && gclk && test_rise_reg && !enable_rise_reg);
  c_gclk_gated :
  cover property (@(negedge clk) seen_rise_reg && !gclk);
  // A reset in operation whose edge reaches gclk though neither the enable register nor test_en
  // would have passed it.
  c_gclk_reset_pulse :
  cover property (@(negedge clk)
      seen_rise_reg && later_rise_reg && gclk && rst_prev_reg && !enable_reg_rise_reg
      && !test_rise_reg);

`ifdef FORMAL
  // In every step of a multiclock proof, inside each phase too: a change of gate_en or test_en
  // while clk is high can neither cut a pulse short nor add one.
  always @* begin
    if (seen_rise_reg && clk) a_gclk_held_high : assert (gclk == open_rise_reg);
    if (!clk) a_gclk_low_while_clk_low : assert (!gclk);
    if (seen_rise_reg && clk && rst_prev_reg) a_reset_edge_held_high : assert (gclk);
    if (seen_rise_reg && clk) c_enable_moves_in_high : cover (test_en != test_rise_reg);
  end
`endif
`endif
endmodule

bind zdma_cg_ctl zdma_cg_ctl_chk #(
    .NACT    (NACT),
    .NWAKE   (NWAKE),
    .DIV     (DIV),
    .IDLE_CYC(IDLE_CYC)
) u_zdma_cg_ctl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .activity        (activity),
    .wake            (wake),
    .force_on        (force_on),
    .idle_off        (idle_off),
    .test_en         (test_en),
    .gate_en         (gate_en),
    .gclk            (gclk),
    .mode            (mode),
    .running         (running),
    .cg_en           (cg_en),
    .wake_pending    (wake_pending),
    .mode_reg        (mode_reg),
    .gate_en_reg     (gate_en_reg),
    .wake_pending_reg(wake_pending_reg),
    .phase_cnt       (phase_cnt)
);
