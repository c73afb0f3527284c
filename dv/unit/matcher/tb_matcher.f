rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_run_flag.sv
rtl/common/fv_ram_flop.sv
rtl/common/fv_secded_enc.sv
rtl/common/fv_secded_dec.sv
rtl/matcher/fv_matcher_pkg.sv
rtl/matcher/fv_overflow_record.sv
rtl/matcher/fv_trigger_fifo.sv
rtl/matcher/fv_trigger_head.sv
rtl/common/fv_range_table.sv
rtl/matcher/fv_hit_filter.sv
rtl/matcher/fv_quadrant_engine.sv
rtl/matcher/fv_trigger_matcher.sv
dv/formal/credits/fv_quadrant_engine_sva.sv
dv/formal/trigger_order/fv_trigger_matcher_sva.sv
dv/unit/matcher/tb_matcher_pkg.sv
dv/unit/matcher/tb_matcher.sv
