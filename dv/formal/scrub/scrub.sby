[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS fv_pkg.sv fv_cluster_pkg.sv fv_tmr_reg.sv fv_secded_enc.sv fv_secded_dec.sv formal_scrub_sram.sv fv_coefficient_table.sv formal_scrub.sv --top formal_scrub
prep -top formal_scrub
select -assert-count 7 t:$check r:FLAVOR=assert %i

[files]
rtl/fv_pkg.sv
rtl/cluster/fv_cluster_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_secded_enc.sv
rtl/common/fv_secded_dec.sv
dv/formal/scrub/formal_scrub_sram.sv
rtl/cluster/fv_coefficient_table.sv
dv/formal/scrub/formal_scrub.sv
