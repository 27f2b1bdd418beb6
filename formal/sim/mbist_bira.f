rtl/sc_mbist_pkg.sv
rtl/sc_mbist_bira_pkg.sv
rtl/sc_mbist_bira_sub.sv
formal/sc_mbist_bira_sva.sv
formal/sim/tb_mbist_bira_sva.sv
