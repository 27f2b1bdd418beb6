rtl/sc_pkg.sv
rtl/sc_ijtag_pkg.sv
rtl/sc_tap.sv
rtl/sc_ijtag_sib.sv
rtl/sc_ijtag.sv
formal/sc_ijtag_ref.sv
formal/sc_ijtag_path.sv
formal/sc_ijtag_sva.sv
formal/sim/tb_ijtag_sva.sv
