# Timing constraints for sc_top

# Core clock, 80 MHz
create_clock -name core_clk -period 12.5 [get_ports i_clk]

# TAP clock, 20 MHz
create_clock -name tck -period 50.0 [get_ports i_tck]

# The CUT clock is the core clock through the clock gate in sc_occ, and leaves
# at o_cut_clk. The clock ports i_clk, i_tck and o_cut_clk get no port delay.

# The core and TAP clocks are asynchronous. Every path between them starts or
# ends in a crossing structure: the Gray pointers and the memory of the CWDATA
# FIFO, the held data and toggles of the register and status handshakes, and
# the reset indications, each of which enters the other domain only through a
# synchronizer. The held data and the FIFO words stay stable for at least two
# cycles of the receiving clock after their toggle or pointer is seen, and a
# Gray pointer changes one bit per write. Bounding each path by one period of
# the faster clock, without clock latency, therefore keeps every word and
# pointer value coherent at the receiving flops. The hold check between the two
# clocks has no meaning, so its bound is zero.
set crossing_bound 12.5
foreach {launch capture} {tck core_clk core_clk tck} {
  set_max_delay $crossing_bound -ignore_clock_latency -from [get_clocks $launch] -to [get_clocks $capture]
  set_min_delay 0.0 -ignore_clock_latency -from [get_clocks $launch] -to [get_clocks $capture]
}

# Setup margin for jitter, hold margin for skew before the clock tree exists
set_clock_uncertainty -setup 0.25 [get_clocks core_clk]
set_clock_uncertainty -setup 0.5 [get_clocks tck]
set_clock_uncertainty -hold 0.05 [all_clocks]
set_clock_transition 0.15 [all_clocks]

# Core ports get 40 % of the period on the far side (5.0 ns), which leaves
# 7.5 ns for the logic here. The minimum input delay is a flop clock-to-output
# of the library, the minimum output delay assumes no hold time on the far side.
# The fuse box runs on i_clk, so its read port is a core port too.
set core_inputs [get_ports {i_chan[*] i_quiesce_ack i_wake_req i_lbist_start i_psel i_penable i_pwrite i_paddr[*] i_pwdata[*] i_pstrb[*] i_pprot[*] i_mbist_start i_fuse_valid i_fuse_rdata[*]}]
set core_outputs [get_ports {o_resp[*] o_quiesce_req o_pready o_prdata[*] o_pslverr o_fault o_irq o_fuse_req o_fuse_addr[*]}]
set_input_delay -clock core_clk -max 5.0 $core_inputs
set_input_delay -clock core_clk -min 0.2 $core_inputs
set_output_delay -clock core_clk -max 5.0 $core_outputs
set_output_delay -clock core_clk -min 0.0 $core_outputs

# The chain, scan enable and CUT reset ports face CUT flops clocked by
# o_cut_clk, and so do the memory BIST collar ports: every collar port has a
# flop on both sides, and the collars run on o_cut_clk, which passes every
# i_clk pulse while the memory BIST holds the path. The delays of these ports
# get the budget of the core ports and refer to the core clock as it leaves at
# o_cut_clk. A generated clock on o_cut_clk would not do, because OpenSTA takes
# its source latency over all corners, and the hold check at the fast corner
# would then see the CUT clock of the slow corner.
set cut_clock_port [get_ports o_cut_clk]
set cut_inputs [get_ports {i_chain_so[*] i_mem_test_rdata[*]}]
set cut_outputs [get_ports {o_chain_si[*] o_scan_en o_cut_rst_n o_mem_test_req[*] o_mem_test_select[*] o_mem_repair[*]}]
set_input_delay -clock core_clk -reference_pin $cut_clock_port -max 5.0 $cut_inputs
set_input_delay -clock core_clk -reference_pin $cut_clock_port -min 0.2 $cut_inputs
set_output_delay -clock core_clk -reference_pin $cut_clock_port -max 5.0 $cut_outputs
set_output_delay -clock core_clk -reference_pin $cut_clock_port -min 0.0 $cut_outputs

# The tester changes TMS, TDI and the TRST release on the falling edge of TCK
# and takes TDO on the rising edge, as IEEE 1149.1 has it. The input delay
# after the falling edge and the output delay before the rising edge stand for
# the pad and board (10 ns each).
set tap_inputs [get_ports {i_tms i_tdi i_trst_n}]
set tap_outputs [get_ports {o_tdo o_tdo_en}]
set_input_delay -clock tck -clock_fall -max 10.0 $tap_inputs
set_input_delay -clock tck -clock_fall -min 0.0 $tap_inputs
set_output_delay -clock tck -max 10.0 $tap_outputs
set_output_delay -clock tck -min 0.0 $tap_outputs

# The boundary-scan register sits on chip and runs on the rising edge of TCK,
# so its ports get 40 % of the period (20 ns).
set bsr_inputs [get_ports {i_bsr_tdo}]
set bsr_outputs [get_ports {o_bsr_capture o_bsr_shift o_bsr_update o_bsr_extest}]
set_input_delay -clock tck -max 20.0 $bsr_inputs
set_input_delay -clock tck -min 0.2 $bsr_inputs
set_output_delay -clock tck -max 20.0 $bsr_outputs
set_output_delay -clock tck -min 0.0 $bsr_outputs

# The external instruments of the IEEE 1687 network are TCK registers on chip
# and are timed like the boundary-scan register. The scan input of the first
# instrument of a segment is TDI itself, a half-cycle path from the falling
# edge, so the scan inputs get 10 ns on the far side instead of 20 ns.
set ijtag_inputs [get_ports {i_ijtag_so[*]}]
set ijtag_outputs [get_ports {o_ijtag_sel[*] o_ijtag_capture o_ijtag_shift o_ijtag_update o_ijtag_reset}]
set ijtag_scan_outputs [get_ports {o_ijtag_si[*]}]
set_input_delay -clock tck -max 20.0 $ijtag_inputs
set_input_delay -clock tck -min 0.2 $ijtag_inputs
set_output_delay -clock tck -max 20.0 $ijtag_outputs
set_output_delay -clock tck -min 0.0 $ijtag_outputs
set_output_delay -clock tck -max 10.0 $ijtag_scan_outputs
set_output_delay -clock tck -min 0.0 $ijtag_scan_outputs

# The core and power-on resets are synchronous to i_clk and are timed like any
# core input.
set reset_inputs [get_ports {i_rst_n i_por_n}]
set_input_delay -clock core_clk -max 5.0 $reset_inputs
set_input_delay -clock core_clk -min 0.2 $reset_inputs

# i_por_n also clears every TAP-side flop asynchronously, as TRST does. Its
# release there is asynchronous to TCK and is not timed: TCK is stopped, or
# TMS is high in Test-Logic-Reset, when i_por_n rises, and every TAP-side flop
# then loads its reset value at the next edge anyway.
set_false_path -from [get_ports i_por_n] -to [get_clocks tck]

# Drive every data input from a small buffer and load every output like a few gate inputs
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [concat $core_inputs $cut_inputs $tap_inputs $bsr_inputs $ijtag_inputs $reset_inputs]
set_load 0.02 [all_outputs]
