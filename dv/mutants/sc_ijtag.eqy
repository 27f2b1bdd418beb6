# Equivalence of sc_ijtag with and without a mutant

[gold]
read_slang gold/rtl/sc_ijtag_pkg.sv gold/rtl/sc_ijtag_sib.sv gold/rtl/sc_ijtag.sv --top sc_ijtag --ignore-assertions
prep -top sc_ijtag

[gate]
read_slang gate/rtl/sc_ijtag_pkg.sv gate/rtl/sc_ijtag_sib.sv gate/rtl/sc_ijtag.sv --top sc_ijtag --ignore-assertions
prep -top sc_ijtag

# Try the fast SAT induction first, and smtbmc where it gives no proof
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc yices
