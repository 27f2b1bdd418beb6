rtl/sc_sync.sv
rtl/sc_sync_rst.sv
rtl/sc_xside.sv
rtl/sc_afifo.sv
formal/sc_afifo_sva.sv
formal/sim/tb_afifo_sva.sv
