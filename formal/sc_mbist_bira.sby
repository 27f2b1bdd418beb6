[tasks]
invariant
decision
cover

[options]
invariant: mode prove
invariant: depth 2
decision: mode prove
decision: depth 1
cover: mode cover
cover: depth 8

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
invariant: read_slang --unroll-limit=100000 -G CHECKS=2'b01 --top sc_mbist_bira_props sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_bira_sub.sv sc_mbist_bira_props.sv
decision: read_slang --unroll-limit=100000 -G CHECKS=2'b10 -G ASSUME_INVARIANT=1 --top sc_mbist_bira_props sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_bira_sub.sv sc_mbist_bira_props.sv
cover: read_slang --unroll-limit=100000 -G CHECKS=2'b00 --top sc_mbist_bira_props sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_bira_sub.sv sc_mbist_bira_props.sv
prep -top sc_mbist_bira_props

[files]
../rtl/sc_mbist_pkg.sv
../rtl/sc_mbist_bira_pkg.sv
../rtl/sc_mbist_bira_sub.sv
sc_mbist_bira_props.sv
