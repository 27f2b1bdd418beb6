rtl/sc_pkg.sv
rtl/sc_tables_pkg.sv
rtl/sc_sync.sv
rtl/sc_sync_rst.sv
rtl/sc_clkgate.sv
rtl/sc_crc16.sv
rtl/sc_afifo.sv
rtl/sc_xhs.sv
rtl/sc_tap.sv
rtl/sc_ring.sv
rtl/sc_xmask.sv
rtl/sc_cmp.sv
rtl/sc_misr.sv
rtl/sc_occ.sv
rtl/sc_cwdec.sv
rtl/sc_lpct.sv
rtl/sc_top.sv
