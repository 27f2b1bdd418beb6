rtl/sc_mbist_pkg.sv
rtl/sc_mbist_bira_pkg.sv
rtl/sc_mbist_cmp.sv
rtl/sc_mbist_bira_sub.sv
rtl/sc_mbist_bira.sv
