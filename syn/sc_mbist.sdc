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

# The APB4 page and the resets are timed against their drivers and loads in
# sc_top, because the verdict of a setup phase passes through the page without
# a flop. Every other core port gets 40 % of the period on the far side
# (5.0 ns), like the core ports of sc_top.

# Split the request into the fields of the setup phase (upper half) and the
# registered access phase with its verdict (lower half and bit 0)
set request_bits [llength [get_ports {i_req[*]}]]
set access_bits [expr {$request_bits - ($request_bits - 1) / 2}]
set setup_inputs [get_ports {i_req_enable}]
set flop_inputs [get_ports {i_rst_n i_por_n i_req_valid}]
for {set bit 0} {$bit < $request_bits} {incr bit} {
  if {$bit < $access_bits} {
    lappend flop_inputs [get_ports "i_req\[$bit\]"]
  } else {
    lappend setup_inputs [get_ports "i_req\[$bit\]"]
  }
}
set page_ports [concat $setup_inputs $flop_inputs]

set core_inputs {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ni {i_clk i_tck i_tap_reset} && ![string match {i_tdr_*} $name] &&
      [lsearch -exact $page_ports $port] < 0} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {![string match {o_tdr_so} [get_name $port]] && ![string match {o_rsp*} [get_name $port]]} {
    lappend core_outputs $port
  }
}
set_input_delay -clock core_clk -max 5.0 $core_inputs
set_input_delay -clock core_clk -min 0.2 $core_inputs
set_output_delay -clock core_clk -max 5.0 $core_outputs
set_output_delay -clock core_clk -min 0.0 $core_outputs

# The setup phase and PENABLE come from the APB4 pins of sc_top (5.0 ns)
# through one gate or the word decoder of the completer
set_input_delay -clock core_clk -max 5.5 $setup_inputs

# The resets, the page valid flag and the access phase leave a flop of a
# reset synchronizer or of the completer, and at most one gate
set_input_delay -clock core_clk -max 1.0 $flop_inputs
set_input_delay -clock core_clk -min 0.2 $page_ports

# The verdict and the read data pass the merge with the other page and the
# answer multiplexer of the completer on their way to its flops
set_output_delay -clock core_clk -max 1.5 [get_ports {o_rsp[*]}]
set_output_delay -clock core_clk -min 0.0 [get_ports {o_rsp[*]}]

# The instrument port comes from the network registers on TCK
set tck_inputs [get_ports {i_tap_reset i_tdr_*}]
set_input_delay -clock tck -max 20.0 $tck_inputs
set_input_delay -clock tck -min 0.2 $tck_inputs
set_output_delay -clock tck -max 20.0 [get_ports o_tdr_so]
set_output_delay -clock tck -min 0.0 [get_ports o_tdr_so]

# The Test-Logic-Reset indication enters the core domain only through the
# reset synchronizer of the TDR, so no clock relation is timed from it
set_false_path -from [get_ports i_tap_reset] -to [get_clocks core_clk]

set_driving_cell -lib_cell sg13g2_buf_2 -pin X [concat $core_inputs $page_ports $tck_inputs]
set_load 0.02 [all_outputs]
