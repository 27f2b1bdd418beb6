# Timing constraints for sc_mbist_collar

# Collar clock, o_cut_clk of sc_top at 80 MHz
create_clock -name core_clk -period 12.5 [get_ports i_clk]

set_clock_uncertainty -setup 0.25 [get_clocks core_clk]
set_clock_uncertainty -hold 0.05 [get_clocks core_clk]
set_clock_transition 0.15 [get_clocks core_clk]

# Every port gets the budget of a core port of sc_top: 40 % of the period on
# the far side, a flop clock-to-output as the minimum input delay and no hold
# time on the far side. The test port faces the registered memory BIST ports
# of sc_top, the memory port faces the memory macro, and the functional port
# the back end. The functional and repair paths pass through the collar
# without a flop and keep what the two budgets leave of the period.
set collar_inputs [get_ports {i_rst_n i_func_* i_test_* i_repair[*] i_mem_rdata[*]}]
set collar_outputs [get_ports {o_*}]
set_input_delay -clock core_clk -max 5.0 $collar_inputs
set_input_delay -clock core_clk -min 0.2 $collar_inputs
set_output_delay -clock core_clk -max 5.0 $collar_outputs
set_output_delay -clock core_clk -min 0.0 $collar_outputs

# Drive every data input from a small buffer and load every output like a few gate inputs
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $collar_inputs
set_load 0.02 [all_outputs]
