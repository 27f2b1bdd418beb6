dv/model/sc_model_pkg.sv
dv/model/sc_lbist_model_pkg.sv
dv/common/sc_top_if.sv
dv/tb/sc_tap_bfm_pkg.sv
dv/tb_lbist/tb_lbist_pkg.sv
dv/tb_lbist/tb_lbist_tests_pkg.sv
dv/tb_lbist/tb_lbist_cut.sv
dv/tb_lbist/tb_lbist_func.sv
dv/tb_lbist/tb_lbist_checks.sv
dv/tb_lbist/tb_lbist_fdm.sv
dv/tb_lbist/tb_lbist.sv
dv/common/tb_fault_check.sv
