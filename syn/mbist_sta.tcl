# Static timing of the synthesized sc_mbist at the slow corner

set liberty $::env(LIBERTY)
set out_dir $::env(SYN_DIR)

read_liberty $liberty
read_verilog $out_dir/sc_mbist.v
link_design sc_mbist
read_sdc syn/sc_mbist.sdc

check_setup -verbose > $out_dir/check_setup.rpt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack \
  -fields {slew cap input_pins fanout} -digits 3 > $out_dir/setup_paths.rpt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 -sort_by_slack \
  -digits 3 > $out_dir/hold_paths.rpt

# Report the worst flop-to-flop path apart from the port budgets
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -digits 3 > $out_dir/setup_internal.rpt

# Print the worst slacks
puts "SLACK setup worst [format %.3f [worst_slack -max]]"
puts "SLACK hold worst [format %.3f [worst_slack -min]]"
exit
