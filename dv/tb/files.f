dv/model/sc_model_pkg.sv
dv/model/sc_lbist_model_pkg.sv
dv/model/sc_mbist_model_pkg.sv
dv/common/sc_top_if.sv
dv/tb/sc_tb_mem_if.sv
dv/tb/sc_tb_pkg.sv
dv/tb/sc_tb_lbist_regs_pkg.sv
dv/tb/sc_tap_bfm_pkg.sv
dv/tb/sc_tb_tests_pkg.sv
dv/tb/sc_tb_rx_tests_pkg.sv
dv/tb/sc_tb_cw_tests_pkg.sv
dv/tb/sc_tb_release_tests_pkg.sv
dv/tb/sc_tb_mbist_pkg.sv
dv/tb/sc_tb_mbist_tests_pkg.sv
dv/tb/sc_tb_apb_tests_pkg.sv
dv/tb/sc_chan_bfm.sv
dv/tb/sc_cut_model.sv
dv/tb/sc_func_model.sv
dv/tb/sc_tb_checks.sv
dv/tb/sc_tb_stall.sv
dv/mbist/tb_mbist_mem.sv
dv/mbist/tb_mbist_collars.sv
dv/mbist/tb_mbist_fuse_box.sv
dv/tb/sc_tb_mem_side.sv
dv/tb/tb_top.sv
dv/common/tb_fault_check.sv
formal/sc_mbist_select_sva.sv
