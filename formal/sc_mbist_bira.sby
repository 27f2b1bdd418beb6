[tasks]
invariant
decision
bounded
cover

[options]
invariant: mode prove
invariant: depth 2
decision: mode prove
decision: depth 1
bounded: mode bmc
bounded: depth 14
cover: mode cover
cover: depth 12

[engines]
~bounded: smtbmc yices
bounded: abc bmc3

[script]
invariant: read_slang --unroll-limit=100000 -G CHECKS=2'b01 --top sc_mbist_bira_props sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_bira_sub.sv sc_mbist_bira_props.sv
decision: read_slang --unroll-limit=100000 -G CHECKS=2'b10 -G ASSUME_INVARIANT=1 --top sc_mbist_bira_props sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_bira_sub.sv sc_mbist_bira_props.sv
bounded: read_slang --unroll-limit=100000 -G CHECKS=2'b10 --top sc_mbist_bira_props sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_bira_sub.sv sc_mbist_bira_props.sv
cover: read_slang --unroll-limit=100000 --top sc_mbist_bira_props sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_bira_sub.sv sc_mbist_bira_props.sv
prep -top sc_mbist_bira_props

[files]
../rtl/sc_mbist_pkg.sv
../rtl/sc_mbist_bira_pkg.sv
../rtl/sc_mbist_bira_sub.sv
sc_mbist_bira_props.sv
