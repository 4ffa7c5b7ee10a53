# zdma_sg: one 50 MHz clock; every other port is synchronous to clk.
current_design zdma_sg

set clk_period 20.0
create_clock -name clk -period $clk_period [get_ports clk]
# Jitter and margin for the clock source of the chip.
set_clock_uncertainty 0.25 [get_clocks clk]

# The neighbours are registers on the same clock with some logic and wiring before or after the
# port: 30% of the period (6 ns) for them, 14 ns left inside the block. Minimum delays of 0 ns
# keep hold checked on every port.
set io_max [expr {0.3 * $clk_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min 0.0 -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min 0.0 -clock clk [all_outputs]

# A small standard cell drives each input; each output sees a few gate inputs and some wire.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X $data_inputs
set_load 0.02 [all_outputs]
