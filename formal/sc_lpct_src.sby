[tasks]
nibbles
progress
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 40

[engines]
# -l turns off the anytime schedule that sby starts pdr with. Its time limit
# per property makes the work of a proof depend on the load of the machine.
~cover: abc pdr -l
cover: smtbmc yices

[script]
nibbles: read_slang -G CHECKS=2'b01 --top sc_lpct_src_props sc_pkg.sv sc_fdm_pkg.sv sc_lpct_src.sv sc_lpct_src_props.sv
progress: read_slang -G CHECKS=2'b10 --top sc_lpct_src_props sc_pkg.sv sc_fdm_pkg.sv sc_lpct_src.sv sc_lpct_src_props.sv
cover: read_slang --top sc_lpct_src_props sc_pkg.sv sc_fdm_pkg.sv sc_lpct_src.sv sc_lpct_src_props.sv
prep -top sc_lpct_src_props

[files]
../rtl/sc_pkg.sv
../rtl/sc_fdm_pkg.sv
../rtl/sc_lpct_src.sv
sc_lpct_src_props.sv
