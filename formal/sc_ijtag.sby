[tasks]
enables
hold
path
parity
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 100

[engines]
# -l turns off the anytime schedule that sby starts pdr with. Its time limit
# per property makes the work of a proof depend on the load of the machine.
~cover: abc pdr -l
cover: smtbmc yices

[script]
enables: read_slang -G CHECKS=4'b0001 --top sc_ijtag_props sc_pkg.sv sc_ijtag_pkg.sv sc_tap.sv sc_ijtag_sib.sv sc_ijtag.sv sc_ijtag_ref.sv sc_ijtag_path.sv sc_ijtag_props.sv
hold: read_slang -G CHECKS=4'b0010 --top sc_ijtag_props sc_pkg.sv sc_ijtag_pkg.sv sc_tap.sv sc_ijtag_sib.sv sc_ijtag.sv sc_ijtag_ref.sv sc_ijtag_path.sv sc_ijtag_props.sv
path: read_slang -G CHECKS=4'b0100 --top sc_ijtag_props sc_pkg.sv sc_ijtag_pkg.sv sc_tap.sv sc_ijtag_sib.sv sc_ijtag.sv sc_ijtag_ref.sv sc_ijtag_path.sv sc_ijtag_props.sv
parity: read_slang -G CHECKS=4'b1000 --top sc_ijtag_props sc_pkg.sv sc_ijtag_pkg.sv sc_tap.sv sc_ijtag_sib.sv sc_ijtag.sv sc_ijtag_ref.sv sc_ijtag_path.sv sc_ijtag_props.sv
cover: read_slang --top sc_ijtag_props sc_pkg.sv sc_ijtag_pkg.sv sc_tap.sv sc_ijtag_sib.sv sc_ijtag.sv sc_ijtag_ref.sv sc_ijtag_path.sv sc_ijtag_props.sv
prep -top sc_ijtag_props
memory_map
opt_clean
dffunmap
techmap -map sc_tick_map.v t:$dff t:$adff t:$aldff
select -assert-none t:$dff t:$adff t:$dffe t:$adffe t:$sdff t:$sdffe t:$sdffce t:$dffsr t:$dffsre t:$aldff t:$aldffe t:$dlatch t:$adlatch t:$dlatchsr t:$mem_v2

[files]
../rtl/sc_pkg.sv
../rtl/sc_ijtag_pkg.sv
../rtl/sc_tap.sv
../rtl/sc_ijtag_sib.sv
../rtl/sc_ijtag.sv
sc_ijtag_ref.sv
sc_ijtag_path.sv
sc_ijtag_props.sv
sc_tick_map.v
