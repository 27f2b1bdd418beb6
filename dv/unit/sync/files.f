rtl/sc_sync.sv
rtl/sc_sync_rst.sv
rtl/sc_clkgate.sv
dv/unit/sync/tb_sync.sv
