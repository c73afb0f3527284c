rtl/fv_pkg.sv

rtl/common/fv_tmr_reg.sv
rtl/common/fv_secded_enc.sv
rtl/common/fv_secded_dec.sv
rtl/common/fv_sram_sp.sv
rtl/common/fv_ram_flop.sv
rtl/common/fv_sync.sv
rtl/common/fv_reset_sync.sv
rtl/common/fv_run_flag.sv
rtl/common/fv_range_table.sv

rtl/column/fv_column_pkg.sv
rtl/column/fv_column.sv
rtl/column/fv_column_readout.sv
rtl/column/fv_count_spreader.sv
rtl/column/fv_pixel_latch.sv

rtl/collector/fv_column_fifo.sv
rtl/collector/fv_crossing_index.sv
rtl/collector/fv_late_reporter.sv
rtl/collector/fv_quadrant_collector.sv

rtl/ring/fv_ring_pkg.sv
rtl/ring/fv_ring_manager.sv

rtl/matcher/fv_matcher_pkg.sv
rtl/matcher/fv_hit_filter.sv
rtl/matcher/fv_overflow_record.sv
rtl/matcher/fv_quadrant_engine.sv
rtl/matcher/fv_trigger_fifo.sv
rtl/matcher/fv_trigger_head.sv
rtl/matcher/fv_trigger_matcher.sv

rtl/builder/fv_crc16.sv
rtl/builder/fv_event_builder.sv
rtl/builder/fv_event_fifo.sv
rtl/builder/fv_event_reader.sv
rtl/builder/fv_framer.sv

rtl/timing/fv_timing_pkg.sv
rtl/timing/fv_command_decode.sv
rtl/timing/fv_timing.sv
rtl/timing/fv_trigger_bcid.sv

rtl/config/fv_config_pkg.sv
rtl/config/fv_config.sv
rtl/config/fv_i2c_filter.sv
rtl/config/fv_i2c_target.sv
rtl/config/fv_status_counters.sv

rtl/fv_roc_top.sv
