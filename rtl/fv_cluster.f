rtl/fv_pkg.sv

rtl/common/fv_tmr_reg.sv
rtl/common/fv_secded_enc.sv
rtl/common/fv_secded_dec.sv
rtl/common/fv_sram_sp.sv
rtl/common/fv_ram_flop.sv
rtl/common/fv_sync.sv
rtl/common/fv_reset_sync.sv
rtl/common/fv_run_flag.sv

rtl/builder/fv_crc16.sv

rtl/config/fv_config_pkg.sv
rtl/config/fv_i2c_filter.sv
rtl/config/fv_i2c_target.sv

rtl/cluster/fv_cluster_pkg.sv
rtl/cluster/fv_cluster_receiver.sv
rtl/cluster/fv_walk_corrector.sv
rtl/cluster/fv_bin_divider.sv
rtl/cluster/fv_coefficient_table.sv
rtl/cluster/fv_event_list.sv
rtl/cluster/fv_dropped_run.sv
rtl/cluster/fv_event_store.sv
rtl/cluster/fv_cam_bank.sv
rtl/cluster/fv_cluster_reader.sv
rtl/cluster/fv_bank_allocator.sv
rtl/cluster/fv_output_fifo.sv
rtl/cluster/fv_clusterer.sv
rtl/cluster/fv_cluster_framer.sv
rtl/cluster/fv_cluster_counters.sv
rtl/cluster/fv_cluster_config.sv

rtl/fv_cluster_top.sv
