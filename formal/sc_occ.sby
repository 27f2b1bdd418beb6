[tasks]
ownership pulses progress: pdr
sequence cover: smt

[options]
~cover: mode prove
cover: mode cover
cover: depth 60
sequence: depth 4

[engines]
# -l turns off the anytime schedule that sby starts pdr with. Its time limit
# per property makes the work of a proof depend on the load of the machine.
pdr: abc pdr -l
smt: smtbmc yices

[script]
ownership: read_slang -G CHECKS=4'b0001 --top sc_occ_props sc_pkg.sv sc_lbist_pkg.sv sc_fdm_pkg.sv sc_clkgate.sv sc_occ.sv sc_occ_props.sv
pulses: read_slang -G CHECKS=4'b0010 --top sc_occ_props sc_pkg.sv sc_lbist_pkg.sv sc_fdm_pkg.sv sc_clkgate.sv sc_occ.sv sc_occ_props.sv
progress: read_slang -G CHECKS=4'b0100 --top sc_occ_props sc_pkg.sv sc_lbist_pkg.sv sc_fdm_pkg.sv sc_clkgate.sv sc_occ.sv sc_occ_props.sv
sequence: read_slang -G CHECKS=4'b1000 --top sc_occ_props sc_pkg.sv sc_lbist_pkg.sv sc_fdm_pkg.sv sc_clkgate.sv sc_occ.sv sc_occ_props.sv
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
