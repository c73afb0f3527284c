[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS fv_pkg.sv fv_column_pkg.sv fv_tmr_reg.sv fv_pixel_latch.sv fv_column.sv formal_column.sv --top formal_column
prep -top formal_column
select -assert-count 32 t:$check r:FLAVOR=assert %i

[files]
rtl/fv_pkg.sv
rtl/column/fv_column_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/column/fv_pixel_latch.sv
rtl/column/fv_column.sv
dv/formal/column/formal_column.sv
