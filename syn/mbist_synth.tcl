# Synthesis of sc_mbist for IHP SG13G2

set liberty $::env(LIBERTY)
set out_dir $::env(SYN_DIR)
set clock_ps $::env(CLOCK_PS)

# Read the library cells and the design
yosys read_liberty -lib $liberty
yosys read_slang {*}$::env(SYN_DEPS) -f $::env(SYN_F) --top sc_mbist --ignore-assertions
yosys hierarchy -check -top sc_mbist

# Map to generic logic, flattened, with the state codes kept
yosys synth -top sc_mbist -flatten -noabc -nofsm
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
yosys tee -o $out_dir/stat.rpt stat -liberty $liberty
yosys write_verilog -noattr -noexpr -nohex -nodec $out_dir/sc_mbist.v
