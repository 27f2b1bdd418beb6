+incdir+dv/common
-f rtl/sc_top.f
dv/common/sc_top_if.sv
dv/unit/ijtag/tb_ijtag_instrument.sv
dv/unit/ijtag/tb_ijtag.sv
