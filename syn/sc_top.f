rtl/sc_pkg.sv
rtl/sc_lbist_pkg.sv
rtl/sc_apb_pkg.sv
rtl/sc_mbist_pkg.sv
rtl/sc_mbist_bira_pkg.sv
rtl/sc_mbist_fuse_pkg.sv
rtl/sc_mbist_seq_pkg.sv
rtl/sc_mbist_regs_pkg.sv
rtl/sc_mbist_tdr_pkg.sv
rtl/sc_mbist_ctl_pkg.sv
rtl/sc_fdm_pkg.sv
rtl/sc_fdm_table_pkg.sv
rtl/sc_tables_pkg.sv
rtl/sc_ijtag_pkg.sv
rtl/sc_sync.sv
rtl/sc_sync_rst.sv
syn/sc_rst_and_sg13g2.sv
rtl/sc_xside.sv
syn/sc_clkgate_sg13g2.sv
rtl/sc_crc16.sv
rtl/sc_afifo.sv
rtl/sc_xhs.sv
rtl/sc_tap.sv
rtl/sc_ijtag_sib.sv
rtl/sc_ijtag.sv
rtl/sc_ring.sv
rtl/sc_xmask.sv
rtl/sc_cmp.sv
rtl/sc_misr.sv
syn/sc_ram_1p_sg13g2.sv
rtl/sc_lbist_table.sv
rtl/sc_lbist_config.sv
rtl/sc_lbist_regs.sv
rtl/sc_lbist_seq_abort.sv
rtl/sc_lbist_seq_load.sv
rtl/sc_lbist_seq.sv
rtl/sc_lbist.sv
rtl/sc_apb_fe.sv
rtl/sc_occ.sv
rtl/sc_cwdec_dict.sv
rtl/sc_cwdec.sv
rtl/sc_lpct_src.sv
rtl/sc_lpct_rx.sv
rtl/sc_lpct_slice.sv
rtl/sc_lpct_seq.sv
rtl/sc_lpct_ctl.sv
rtl/sc_lpct_regs.sv
rtl/sc_lpct.sv
rtl/sc_fdm_part.sv
rtl/sc_fdm_capture.sv
rtl/sc_fdm.sv
rtl/sc_mbist_seq.sv
rtl/sc_mbist_fuse.sv
rtl/sc_mbist_regs.sv
rtl/sc_mbist_tdr.sv
rtl/sc_mbist_cmp.sv
rtl/sc_mbist_bira_sub.sv
rtl/sc_mbist_bira.sv
rtl/sc_mbist_ctl.sv
rtl/sc_mbist_core.sv
rtl/sc_mbist.sv
rtl/sc_top.sv
