# Timing constraints for sc_mbist on its own

# Core clock, 80 MHz, and TAP clock, 20 MHz
create_clock -name core_clk -period 12.5 [get_ports i_clk]
create_clock -name tck -period 50.0 [get_ports i_tck]

# The two clocks meet only in the register-access handshakes of the TDR,
# bounded as in sc_top by one period of the faster clock
set crossing_bound 12.5
foreach {launch capture} {tck core_clk core_clk tck} {
  set_max_delay $crossing_bound -ignore_clock_latency -from [get_clocks $launch] -to [get_clocks $capture]
  set_min_delay 0.0 -ignore_clock_latency -from [get_clocks $launch] -to [get_clocks $capture]
}

set_clock_uncertainty -setup 0.25 [get_clocks core_clk]
set_clock_uncertainty -setup 0.5 [get_clocks tck]
set_clock_uncertainty -hold 0.05 [all_clocks]
set_clock_transition 0.15 [all_clocks]

# Core ports get 40 % of the period on the far side (5.0 ns), like the core
# ports of sc_top. The test ports face the sc_top flops of the test bus.
set core_inputs {}
foreach port [all_inputs] {
  if {![string match {i_clk} [get_name $port]] && ![string match {i_tck} [get_name $port]] &&
      ![string match {i_tap_reset} [get_name $port]] && ![string match {i_tdr_*} [get_name $port]]} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {![string match {o_tdr_so} [get_name $port]]} {
    lappend core_outputs $port
  }
}
set_input_delay -clock core_clk -max 5.0 $core_inputs
set_input_delay -clock core_clk -min 0.2 $core_inputs
set_output_delay -clock core_clk -max 5.0 $core_outputs
set_output_delay -clock core_clk -min 0.0 $core_outputs

# The instrument port comes from the network registers on TCK
set tck_inputs [get_ports {i_tap_reset i_tdr_*}]
set_input_delay -clock tck -max 20.0 $tck_inputs
set_input_delay -clock tck -min 0.2 $tck_inputs
set_output_delay -clock tck -max 20.0 [get_ports o_tdr_so]
set_output_delay -clock tck -min 0.0 [get_ports o_tdr_so]

# The Test-Logic-Reset indication enters the core domain only through the
# reset synchronizer of the TDR, so no clock relation is timed from it
set_false_path -from [get_ports i_tap_reset] -to [get_clocks core_clk]

set_driving_cell -lib_cell sg13g2_buf_2 -pin X [concat $core_inputs $tck_inputs]
set_load 0.02 [all_outputs]
