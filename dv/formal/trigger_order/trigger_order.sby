[tasks]
entries
record

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
entries: read_slang -DSYNTHESIS fv_pkg.sv fv_tmr_reg.sv fv_ram_flop.sv formal_secded_clean.sv fv_matcher_pkg.sv fv_overflow_record.sv fv_trigger_fifo.sv fv_trigger_head.sv formal_trigger_entries.sv --top formal_trigger_entries
entries: prep -top formal_trigger_entries
entries: select -assert-count 13 t:$check r:FLAVOR=assert %i
record: read_slang -DSYNTHESIS fv_pkg.sv fv_tmr_reg.sv fv_ram_flop.sv formal_secded_clean.sv fv_matcher_pkg.sv fv_overflow_record.sv fv_trigger_fifo.sv formal_trigger_record.sv --top formal_trigger_record
record: prep -top formal_trigger_record
record: select -assert-count 14 t:$check r:FLAVOR=assert %i

[files]
rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_ram_flop.sv
dv/formal/trigger_order/formal_secded_clean.sv
rtl/matcher/fv_matcher_pkg.sv
rtl/matcher/fv_overflow_record.sv
rtl/matcher/fv_trigger_fifo.sv
rtl/matcher/fv_trigger_head.sv
dv/formal/trigger_order/formal_trigger_entries.sv
dv/formal/trigger_order/formal_trigger_record.sv
