rtl/sc_pkg.sv
rtl/sc_fdm_pkg.sv
rtl/sc_cwdec_dict.sv
rtl/sc_cwdec.sv
dv/unit/cwdec/tb_cwdec.sv
