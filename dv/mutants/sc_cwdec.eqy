# Equivalence of sc_cwdec with and without a mutant

[gold]
read_slang gold/rtl/sc_pkg.sv gold/rtl/sc_fdm_pkg.sv gold/rtl/sc_cwdec_dict.sv gold/rtl/sc_cwdec.sv --top sc_cwdec --ignore-assertions
prep -top sc_cwdec

[gate]
read_slang gate/rtl/sc_pkg.sv gate/rtl/sc_fdm_pkg.sv gate/rtl/sc_cwdec_dict.sv gate/rtl/sc_cwdec.sv --top sc_cwdec --ignore-assertions
prep -top sc_cwdec

# Try the fast SAT induction first, and smtbmc where it gives no proof
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc yices
