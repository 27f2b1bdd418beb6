# Synthesis for IHP SG13G2

set liberty $::env(LIBERTY)
set sram_liberty $::env(SRAM_LIBERTY)
set out_dir $::env(SYN_DIR)
set clock_ps $::env(CLOCK_PS)
set top $::env(SYN_TOP)

# Read the library cells, the RAM macro as a black box, and the design
yosys read_liberty -lib $liberty
yosys read_liberty -lib $sram_liberty
yosys read_slang -f $::env(SYN_F) --top $top --ignore-assertions
yosys hierarchy -check -top $top

# Map to generic logic, flattened. FSM recoding is off, so the state codes
# that the fault detection tables list stay the codes in the gates.
yosys synth -top $top -flatten -noabc -nofsm

# Write the design with every name of each net for the netlist checks
yosys write_json $out_dir/design.json
yosys opt_clean -purge

# Map flops and logic to the library
yosys dfflibmap -liberty $liberty
yosys rename -wire -suffix _reg t:sg13g2_df*
yosys opt
yosys abc -liberty $liberty -D $clock_ps -constr syn/abc.constr -script syn/abc.script
yosys opt_clean -purge

# Tie constants and buffer port feedthroughs
yosys setundef -zero
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys insbuf -buf sg13g2_buf_1 A X
yosys opt_clean -purge
yosys check -mapped -assert

# Report and write the netlist
yosys tee -o $out_dir/stat.rpt stat -liberty $liberty -liberty $sram_liberty
yosys write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
