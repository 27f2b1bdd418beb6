[tasks]
select
cover

[options]
select: mode prove
select: depth 2
cover: mode cover
cover: depth 60

[engines]
~cover: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top sc_mbist_select_props sc_pkg.sv sc_apb_pkg.sv sc_sync.sv sc_sync_rst.sv sc_xside.sv sc_xhs.sv sc_crc16.sv sc_mbist_pkg.sv sc_mbist_bira_pkg.sv sc_mbist_fuse_pkg.sv sc_mbist_seq_pkg.sv sc_mbist_regs_pkg.sv sc_mbist_ctl_pkg.sv sc_mbist_tdr_pkg.sv sc_mbist_collar.sv sc_mbist_seq.sv sc_mbist_fuse.sv sc_mbist_regs.sv sc_mbist_tdr.sv sc_mbist_cmp.sv sc_mbist_bira_sub.sv sc_mbist_bira.sv sc_mbist_ctl.sv sc_mbist_core.sv sc_mbist.sv sc_mbist_select_props.sv
prep -top sc_mbist_select_props

[files]
../rtl/sc_pkg.sv
../rtl/sc_apb_pkg.sv
../rtl/sc_sync.sv
../rtl/sc_sync_rst.sv
../rtl/sc_xside.sv
../rtl/sc_xhs.sv
../rtl/sc_crc16.sv
../rtl/sc_mbist_pkg.sv
../rtl/sc_mbist_bira_pkg.sv
../rtl/sc_mbist_fuse_pkg.sv
../rtl/sc_mbist_seq_pkg.sv
../rtl/sc_mbist_regs_pkg.sv
../rtl/sc_mbist_ctl_pkg.sv
../rtl/sc_mbist_tdr_pkg.sv
../rtl/sc_mbist_collar.sv
../rtl/sc_mbist_seq.sv
../rtl/sc_mbist_fuse.sv
../rtl/sc_mbist_regs.sv
../rtl/sc_mbist_tdr.sv
../rtl/sc_mbist_cmp.sv
../rtl/sc_mbist_bira_sub.sv
../rtl/sc_mbist_bira.sv
../rtl/sc_mbist_ctl.sv
../rtl/sc_mbist_core.sv
../rtl/sc_mbist.sv
sc_mbist_select_props.sv
