// zdma_clock_gate_fv: the clock gate's simulation model alone, clk, enable and test_enable free
// in every step (multiclock): gclk is low while clk is low and holds, through each high phase,
// the enable of the rising edge, whatever the enable does meanwhile. No assumption.
module zdma_clock_gate_fv (
    input wire clk,
    input wire enable,
    input wire test_enable
);
  wire gclk;

  zdma_clock_gate u_zdma_clock_gate (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .gclk       (gclk)
  );

  reg open_rise_reg;
  reg test_rise_reg;
  // Bench only: no rising edge seen yet, so the latch holds nothing known.
  reg seen_rise_reg = 1'b0;
  always @(posedge clk) begin
    open_rise_reg <= enable || test_enable;
    test_rise_reg <= test_enable;
    seen_rise_reg <= 1'b1;
  end

  always @* begin
    if (!clk) a_low_while_clk_low : assert (!gclk);
    if (seen_rise_reg && clk) a_held_through_high : assert (gclk == open_rise_reg);
    if (seen_rise_reg && clk) a_test_enable_wins : assert (!test_rise_reg || gclk);
    if (seen_rise_reg && clk) c_pulse : cover (gclk && !test_rise_reg);
    if (seen_rise_reg && clk) c_test_pulse : cover (gclk && test_rise_reg && !enable);
    if (seen_rise_reg && clk) c_blocked : cover (!gclk);
    if (seen_rise_reg && clk) c_enable_rises_in_high : cover (!gclk && (enable || test_enable));
    if (seen_rise_reg && clk) c_enable_falls_in_high : cover (gclk && !enable && !test_enable);
  end
endmodule
