[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS fv_pkg.sv fv_tmr_reg.sv fv_ram_flop.sv fv_secded_enc.sv fv_secded_dec.sv fv_matcher_pkg.sv fv_hit_filter.sv fv_quadrant_engine.sv fv_event_fifo.sv formal_credits.sv --top formal_credits
prep -top formal_credits
select -assert-count 10 t:$check r:FLAVOR=assert %i

[files]
rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_ram_flop.sv
rtl/common/fv_secded_enc.sv
rtl/common/fv_secded_dec.sv
rtl/matcher/fv_matcher_pkg.sv
rtl/matcher/fv_hit_filter.sv
rtl/matcher/fv_quadrant_engine.sv
rtl/builder/fv_event_fifo.sv
dv/formal/credits/formal_credits.sv
