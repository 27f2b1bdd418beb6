rtl/sc_pkg.sv
rtl/sc_fdm_pkg.sv
rtl/sc_tables_pkg.sv
rtl/sc_crc16.sv
rtl/sc_ring.sv
rtl/sc_lpct_src.sv
rtl/sc_lpct_rx.sv
rtl/sc_lpct_slice.sv
rtl/sc_lpct_seq.sv
rtl/sc_lpct_ctl.sv
rtl/sc_lpct_regs.sv
rtl/sc_lpct.sv
dv/unit/lpct/tb_lpct_ref_pkg.sv
dv/unit/lpct/tb_lpct_occ.sv
dv/unit/lpct/tb_lpct_cwdec.sv
dv/unit/lpct/tb_lpct_release.sv
dv/unit/lpct/tb_lpct.sv
