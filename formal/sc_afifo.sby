[tasks]
entries
progress
level
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 60

[engines]
# -l turns off the anytime schedule that sby starts pdr with. Its time limit
# per property makes the work of a proof depend on the load of the machine.
~cover: abc pdr -l
cover: smtbmc yices

[script]
entries: read_slang -G CHECKS=3'b001 --top sc_afifo_props sc_sync.sv sc_sync_rst.sv sc_xside.sv sc_afifo.sv sc_afifo_props.sv
progress: read_slang -G CHECKS=3'b010 --top sc_afifo_props sc_sync.sv sc_sync_rst.sv sc_xside.sv sc_afifo.sv sc_afifo_props.sv
level: read_slang -G CHECKS=3'b100 --top sc_afifo_props sc_sync.sv sc_sync_rst.sv sc_xside.sv sc_afifo.sv sc_afifo_props.sv
cover: read_slang --top sc_afifo_props sc_sync.sv sc_sync_rst.sv sc_xside.sv sc_afifo.sv sc_afifo_props.sv
prep -top sc_afifo_props
memory_map
opt_clean
dffunmap
techmap -map sc_tick_map.v t:$dff t:$adff t:$aldff
select -assert-none t:$dff t:$adff t:$dffe t:$adffe t:$sdff t:$sdffe t:$sdffce t:$dffsr t:$dffsre t:$aldff t:$aldffe t:$dlatch t:$adlatch t:$dlatchsr t:$mem_v2

[files]
../rtl/sc_sync.sv
../rtl/sc_sync_rst.sv
../rtl/sc_xside.sv
../rtl/sc_afifo.sv
sc_afifo_props.sv
sc_tick_map.v
