[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS fv_pkg.sv fv_cluster_pkg.sv fv_tmr_reg.sv fv_secded_enc.sv fv_secded_dec.sv formal_event_list_macro.sv fv_sram_sp.sv fv_dropped_run.sv fv_event_list.sv fv_event_store.sv formal_event_list.sv --top formal_event_list
prep -top formal_event_list
select -assert-count 24 t:$check r:FLAVOR=assert %i

[files]
rtl/fv_pkg.sv
rtl/cluster/fv_cluster_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_secded_enc.sv
rtl/common/fv_secded_dec.sv
dv/formal/event_list/formal_event_list_macro.sv
rtl/common/fv_sram_sp.sv
rtl/cluster/fv_dropped_run.sv
rtl/cluster/fv_event_list.sv
rtl/cluster/fv_event_store.sv
dv/formal/event_list/formal_event_list.sv
