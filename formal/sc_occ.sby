[tasks]
ownership
pulses
progress
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 60

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
ownership: read_slang -G CHECKS=3'b001 --top sc_occ_props sc_pkg.sv sc_lbist_pkg.sv sc_fdm_pkg.sv sc_clkgate.sv sc_occ.sv sc_occ_props.sv
pulses: read_slang -G CHECKS=3'b010 --top sc_occ_props sc_pkg.sv sc_lbist_pkg.sv sc_fdm_pkg.sv sc_clkgate.sv sc_occ.sv sc_occ_props.sv
progress: read_slang -G CHECKS=3'b100 --top sc_occ_props sc_pkg.sv sc_lbist_pkg.sv sc_fdm_pkg.sv sc_clkgate.sv sc_occ.sv sc_occ_props.sv
cover: read_slang --top sc_occ_props sc_pkg.sv sc_lbist_pkg.sv sc_fdm_pkg.sv sc_clkgate.sv sc_occ.sv sc_occ_props.sv
prep -top sc_occ_props
memory_map
opt_clean
dffunmap
techmap -map sc_tick_map.v t:$dff t:$adff t:$aldff
select -assert-none t:$dff t:$adff t:$dffe t:$adffe t:$sdff t:$sdffe t:$sdffce t:$dffsr t:$dffsre t:$aldff t:$aldffe t:$adlatch t:$dlatchsr t:$mem_v2

[files]
../rtl/sc_pkg.sv
../rtl/sc_lbist_pkg.sv
../rtl/sc_fdm_pkg.sv
../rtl/sc_clkgate.sv
../rtl/sc_occ.sv
sc_occ_props.sv
sc_tick_map.v
