# Equivalence of sc_lbist_config with and without a mutant

[gold]
read_slang gold/rtl/sc_pkg.sv gold/rtl/sc_lbist_pkg.sv gold/rtl/sc_lbist_config.sv --top sc_lbist_config --ignore-assertions
prep -top sc_lbist_config

[gate]
read_slang gate/rtl/sc_pkg.sv gate/rtl/sc_lbist_pkg.sv gate/rtl/sc_lbist_config.sv --top sc_lbist_config --ignore-assertions
prep -top sc_lbist_config

# Try the fast SAT induction first, and smtbmc where it gives no proof
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc yices
