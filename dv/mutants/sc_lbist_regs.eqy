# Equivalence of sc_lbist_regs with and without a mutant

[gold]
read_slang gold/rtl/sc_pkg.sv gold/rtl/sc_lbist_pkg.sv gold/rtl/sc_fdm_pkg.sv gold/rtl/sc_lbist_regs.sv --top sc_lbist_regs --ignore-assertions
prep -top sc_lbist_regs

[gate]
read_slang gate/rtl/sc_pkg.sv gate/rtl/sc_lbist_pkg.sv gate/rtl/sc_fdm_pkg.sv gate/rtl/sc_lbist_regs.sv --top sc_lbist_regs --ignore-assertions
prep -top sc_lbist_regs

# Try the fast SAT induction first, and smtbmc where it gives no proof
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc yices
