rtl/sc_sync.sv
rtl/sc_sync_rst.sv
rtl/sc_xside.sv
rtl/sc_afifo.sv
dv/unit/afifo/tb_afifo.sv
