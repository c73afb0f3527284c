rtl/fv_pkg.sv
rtl/cluster/fv_cluster_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_secded_enc.sv
rtl/common/fv_secded_dec.sv
rtl/common/fv_sram_model.sv
rtl/common/fv_sram_sp.sv
rtl/cluster/fv_dropped_run.sv
rtl/cluster/fv_event_list.sv
rtl/cluster/fv_event_store.sv
dv/formal/event_list/fv_event_store_sva.sv
dv/unit/cluster/tb_event_store.sv
