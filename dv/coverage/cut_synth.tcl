# Synthesis of the circuit under test for IHP SG13G2

set liberty $::env(LIBERTY)
set out_dir $::env(COVERAGE_DIR)

# Read the library cells and the design
yosys read_liberty -lib $liberty
yosys read_slang -f dv/cut/sc_cut.f -D SYNTHESIS --top sc_cut --ignore-assertions
yosys hierarchy -check -top sc_cut

# Map to generic logic, flattened
yosys synth -top sc_cut -flatten -noabc
yosys opt_clean -purge

# Map flops and logic to the library. Area mapping without buffering, so
# every cell stays a logic gate of the netlist.
yosys dfflibmap -liberty $liberty
yosys rename -wire -suffix _reg t:sg13g2_df*
yosys opt
yosys abc -liberty $liberty -script dv/coverage/cut_abc.script
yosys opt_clean -purge

# Tie constants
yosys setundef -zero
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys opt_clean -purge
yosys check -mapped -assert

# Report and write the netlist
yosys tee -o $out_dir/cut_stat.rpt stat -liberty $liberty
yosys write_verilog -noattr -noexpr -nohex -nodec $out_dir/sc_cut_syn.v
