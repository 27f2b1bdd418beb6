[tasks]
exact
cover

[options]
exact: mode prove
exact: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
exact: read_slang --unroll-limit=100000 -G CHECKS=2'b11 --top sc_mbist_bira_props sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_bira_sub.sv sc_mbist_bira_props.sv
cover: read_slang --unroll-limit=100000 --top sc_mbist_bira_props sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_bira_sub.sv sc_mbist_bira_props.sv
prep -top sc_mbist_bira_props

[files]
../rtl/sc_mbist_pkg.sv
../rtl/sc_mbist_bira_pkg.sv
../rtl/sc_mbist_bira_sub.sv
sc_mbist_bira_props.sv
