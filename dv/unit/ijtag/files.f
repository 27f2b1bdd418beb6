rtl/sc_pkg.sv
rtl/sc_ijtag_pkg.sv
rtl/sc_sync.sv
rtl/sc_tap.sv
rtl/sc_ijtag_sib.sv
rtl/sc_ijtag.sv
dv/unit/ijtag/tb_ijtag_instrument.sv
dv/unit/ijtag/tb_ijtag.sv
