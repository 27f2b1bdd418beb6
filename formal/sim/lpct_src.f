rtl/sc_pkg.sv
rtl/sc_fdm_pkg.sv
rtl/sc_lpct_src.sv
formal/sc_lpct_src_sva.sv
formal/sim/tb_lpct_src_sva.sv
