dv/coverage/fv_steps_cover.sv
dv/coverage/fv_config_cover.sv
dv/coverage/fv_status_counters_cover.sv
dv/coverage/fv_timing_cover.sv
dv/coverage/fv_reset_sync_cover.sv
dv/coverage/fv_run_flag_cover.sv
dv/coverage/fv_quadrant_collector_cover.sv
dv/coverage/fv_ring_manager_cover.sv
dv/coverage/fv_range_table_cover.sv
dv/coverage/fv_trigger_matcher_cover.sv
dv/coverage/fv_trigger_fifo_cover.sv
dv/coverage/fv_overflow_record_cover.sv
dv/coverage/fv_quadrant_engine_cover.sv
dv/coverage/fv_event_reader_cover.sv
dv/coverage/fv_framer_cover.sv
dv/coverage/fv_roc_top_cover.sv
dv/coverage/fv_cluster_receiver_cover.sv
dv/coverage/fv_coefficient_table_cover.sv
dv/coverage/fv_event_store_cover.sv
dv/coverage/fv_bank_allocator_cover.sv
dv/coverage/fv_cluster_reader_cover.sv
dv/coverage/fv_cluster_top_cover.sv
dv/coverage/fv_cover_binds.sv
dv/coverage/fv_cluster_cover_binds.sv
