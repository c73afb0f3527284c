[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS fv_pkg.sv fv_secded_enc.sv fv_secded_dec.sv formal_secded.sv --top formal_secded
prep -top formal_secded
select -assert-count 3 t:$check r:FLAVOR=assert %i

[files]
rtl/fv_pkg.sv
rtl/common/fv_secded_enc.sv
rtl/common/fv_secded_dec.sv
dv/formal/secded/formal_secded.sv
