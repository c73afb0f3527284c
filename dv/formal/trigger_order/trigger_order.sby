[tasks]
entries entries_model proof
record record_model proof
entries_cover entries_model
record_cover record_model

[options]
proof: mode prove
proof: depth 1
entries_cover: mode cover
entries_cover: depth 12
record_cover: mode cover
record_cover: depth 45

[engines]
smtbmc yices

[script]
entries_model: read_slang -DSYNTHESIS fv_pkg.sv fv_tmr_reg.sv fv_ram_flop.sv formal_secded_clean.sv fv_matcher_pkg.sv fv_overflow_record.sv fv_trigger_fifo.sv fv_trigger_head.sv formal_engine_pointers.sv formal_trigger_entries.sv --top formal_trigger_entries
entries_model: prep -top formal_trigger_entries
entries_model: select -assert-count 20 t:$check r:FLAVOR=assert %i
record_model: read_slang -DSYNTHESIS fv_pkg.sv fv_tmr_reg.sv fv_ram_flop.sv formal_secded_clean.sv fv_matcher_pkg.sv fv_overflow_record.sv fv_trigger_fifo.sv formal_engine_pointers.sv formal_trigger_record.sv --top formal_trigger_record
record_model: prep -top formal_trigger_record
record_model: select -assert-count 18 t:$check r:FLAVOR=assert %i

[files]
rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_ram_flop.sv
dv/formal/trigger_order/formal_secded_clean.sv
rtl/matcher/fv_matcher_pkg.sv
rtl/matcher/fv_overflow_record.sv
rtl/matcher/fv_trigger_fifo.sv
rtl/matcher/fv_trigger_head.sv
dv/formal/trigger_order/formal_engine_pointers.sv
dv/formal/trigger_order/formal_trigger_entries.sv
dv/formal/trigger_order/formal_trigger_record.sv
