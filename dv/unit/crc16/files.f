rtl/sc_pkg.sv
rtl/sc_crc16.sv
dv/unit/crc16/tb_crc16.sv
