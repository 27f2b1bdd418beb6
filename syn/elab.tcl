# Elaboration checks for sc_top

set elab_dir $::env(ELAB_DIR)
set clkgate_count $::env(CLKGATE_COUNT)

# Read the design with module boundaries kept for the latch check
yosys read_slang -f rtl/sc_top.f --top sc_top --best-effort-hierarchy --ignore-assertions
yosys hierarchy -check -top sc_top
yosys proc

# Allow latches only inside the clock gate wrapper
yosys select -assert-none {t:$*latch*} {sc_clkgate*} %d
yosys log "ELAB latches outside clock gates: 0"
yosys select -assert-count $clkgate_count {sc_clkgate*/t:$*latch*}
yosys log "ELAB clock gate latches: $clkgate_count"

# Check the flat netlist for loops and drivers
yosys flatten
yosys opt_clean
yosys check -assert
yosys scc -select
yosys select -assert-none %
yosys select -clear
yosys log "ELAB logic loops: 0"

yosys write_rtlil $elab_dir/sc_top.il
