[tasks]
narrow
wide

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
narrow: read_slang -DSYNTHESIS fv_pkg.sv fv_tmr_reg.sv formal_tmr_reg.sv --top formal_tmr_reg -G WIDTH=1 -G RESET_VALUE=1
wide: read_slang -DSYNTHESIS fv_pkg.sv fv_tmr_reg.sv formal_tmr_reg.sv --top formal_tmr_reg -G WIDTH=69 -G RESET_VALUE=69'h15A5A5A5A5A5A5A5A
prep -top formal_tmr_reg
select -assert-count 7 t:$check r:FLAVOR=assert %i

[files]
rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
dv/formal/tmr_reg/formal_tmr_reg.sv
