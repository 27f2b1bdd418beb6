[tasks]
req_transfers
req_progress
rsp_transfers
rsp_progress
cover covers
rsp_cover covers

[options]
~covers: mode prove
covers: mode cover
cover: depth 50
rsp_cover: depth 60

[engines]
# -l turns off the anytime schedule that sby starts pdr with. Its time limit
# per property makes the work of a proof depend on the load of the machine.
~covers: abc pdr -l
covers: smtbmc yices

[script]
req_transfers: read_slang -G TAP_TO_CORE=1 -G CHECKS=2'b01 --top sc_xhs_props sc_sync.sv sc_sync_rst.sv sc_xside.sv sc_xhs.sv sc_xhs_props.sv
req_progress: read_slang -G TAP_TO_CORE=1 -G CHECKS=2'b10 --top sc_xhs_props sc_sync.sv sc_sync_rst.sv sc_xside.sv sc_xhs.sv sc_xhs_props.sv
rsp_transfers: read_slang -G CORE_PER_TCK=3 -G TAP_TO_CORE=0 -G CHECKS=2'b01 --top sc_xhs_props sc_sync.sv sc_sync_rst.sv sc_xside.sv sc_xhs.sv sc_xhs_props.sv
rsp_progress: read_slang -G CORE_PER_TCK=3 -G TAP_TO_CORE=0 -G CHECKS=2'b10 --top sc_xhs_props sc_sync.sv sc_sync_rst.sv sc_xside.sv sc_xhs.sv sc_xhs_props.sv
cover: read_slang -G TAP_TO_CORE=1 --top sc_xhs_props sc_sync.sv sc_sync_rst.sv sc_xside.sv sc_xhs.sv sc_xhs_props.sv
rsp_cover: read_slang -G CORE_PER_TCK=3 -G TAP_TO_CORE=0 --top sc_xhs_props sc_sync.sv sc_sync_rst.sv sc_xside.sv sc_xhs.sv sc_xhs_props.sv
prep -top sc_xhs_props
memory_map
opt_clean
dffunmap
techmap -map sc_tick_map.v t:$dff t:$adff t:$aldff
select -assert-none t:$dff t:$adff t:$dffe t:$adffe t:$sdff t:$sdffe t:$sdffce t:$dffsr t:$dffsre t:$aldff t:$aldffe t:$dlatch t:$adlatch t:$dlatchsr t:$mem_v2

[files]
../rtl/sc_sync.sv
../rtl/sc_sync_rst.sv
../rtl/sc_xside.sv
../rtl/sc_xhs.sv
sc_xhs_props.sv
sc_tick_map.v
