+incdir+dv/common
rtl/sc_pkg.sv
rtl/sc_ijtag_pkg.sv
dv/common/sc_top_if.sv
dv/unit/apb_requester/tb_apb_requester.sv
