# zdma_cg_ctl: one 50 MHz clock in and the gated clock out; every other port is synchronous to clk.
current_design zdma_cg_ctl

set clk_period 20.0
create_clock -name clk -period $clk_period [get_ports clk]
# Jitter and margin for the clock source of the chip.
set_clock_uncertainty 0.25 [get_clocks clk]

# The gated clock is clk passed or held low by the clock gate: same edges, same period.
create_generated_clock -name gclk -source [get_ports clk] -divide_by 1 \
  [get_pins -hierarchical *u_icg/GCLK]
set_clock_uncertainty 0.25 [get_clocks gclk]

# The neighbours are registers on the same clock with some logic and wiring before or after the
# port: 30% of the period (6 ns) for them, 14 ns left inside the block. Minimum delays of 0 ns
# keep hold checked on every port.
set io_max [expr {0.3 * $clk_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [delete_from_list [all_outputs] [get_ports gclk]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min 0.0 -clock clk $data_inputs
set_output_delay -max $io_max -clock clk $data_outputs
set_output_delay -min 0.0 -clock clk $data_outputs
# gclk carries a clock and, like clk, has no external delay: an output delay on it would time
# the clock as data against itself, a hold check that fails by construction and that the hold
# repair answers with delay cells in the clock. The domain behind gclk is timed at its registers,
# on the generated clock above.

# A small standard cell drives each input; each output sees a few gate inputs and some wire.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X $data_inputs
set_load 0.02 [all_outputs]
