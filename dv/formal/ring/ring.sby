[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS fv_pkg.sv fv_tmr_reg.sv fv_run_flag.sv fv_sram_sp.sv formal_ring_macro.sv fv_ring_pkg.sv fv_range_table.sv fv_ring_manager.sv formal_ring.sv --top formal_ring
prep -top formal_ring
select -assert-count 7 t:$check r:FLAVOR=assert %i

[files]
rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_run_flag.sv
rtl/common/fv_sram_sp.sv
dv/formal/ring/formal_ring_macro.sv
rtl/ring/fv_ring_pkg.sv
rtl/common/fv_range_table.sv
rtl/ring/fv_ring_manager.sv
dv/formal/ring/formal_ring.sv
