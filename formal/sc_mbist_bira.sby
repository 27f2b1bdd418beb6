[tasks]
exact
exact_pdr
cover

[options]
exact: mode prove
exact: depth 2
exact_pdr: mode prove
cover: mode cover
cover: depth 12

[engines]
~exact_pdr: smtbmc yices
exact_pdr: abc pdr

[script]
exact: read_slang --unroll-limit=100000 -G CHECKS=2'b11 --top sc_mbist_bira_props sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_bira_sub.sv sc_mbist_bira_props.sv
exact_pdr: read_slang --unroll-limit=100000 -G CHECKS=2'b11 --top sc_mbist_bira_props sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_bira_sub.sv sc_mbist_bira_props.sv
cover: read_slang --unroll-limit=100000 --top sc_mbist_bira_props sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_bira_sub.sv sc_mbist_bira_props.sv
prep -top sc_mbist_bira_props

[files]
../rtl/sc_mbist_pkg.sv
../rtl/sc_mbist_bira_pkg.sv
../rtl/sc_mbist_bira_sub.sv
sc_mbist_bira_props.sv
