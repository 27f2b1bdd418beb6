rtl/sc_mbist_pkg.sv
rtl/sc_mbist_seq_pkg.sv
rtl/sc_mbist_seq.sv
