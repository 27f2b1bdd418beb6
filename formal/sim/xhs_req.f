-GTAP_TO_CORE=1
rtl/sc_sync.sv
rtl/sc_sync_rst.sv
rtl/sc_xside.sv
rtl/sc_xhs.sv
formal/sc_xhs_sva.sv
formal/sim/tb_xhs_sva.sv
