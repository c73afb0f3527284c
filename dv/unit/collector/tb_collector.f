rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_ram_flop.sv
rtl/common/fv_secded_enc.sv
rtl/common/fv_secded_dec.sv
rtl/common/fv_sram_model.sv
rtl/common/fv_sram_sp.sv
rtl/column/fv_column_pkg.sv
rtl/column/fv_pixel_latch.sv
rtl/column/fv_count_spreader.sv
rtl/column/fv_column.sv
rtl/column/fv_column_readout.sv
rtl/common/fv_run_flag.sv
rtl/collector/fv_column_fifo.sv
rtl/collector/fv_late_reporter.sv
rtl/collector/fv_crossing_index.sv
rtl/collector/fv_quadrant_collector.sv
dv/formal/column/fv_column_sva.sv
dv/unit/collector/tb_collector.sv
