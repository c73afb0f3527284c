[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 16
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS fv_pkg.sv fv_cluster_pkg.sv formal_tmr_clean.sv fv_ram_flop.sv fv_bank_allocator.sv formal_allocator.sv --top formal_allocator
prep -top formal_allocator
select -assert-count 2 t:$check r:FLAVOR=assert %i

[files]
rtl/fv_pkg.sv
rtl/cluster/fv_cluster_pkg.sv
dv/formal/allocator/formal_tmr_clean.sv
rtl/common/fv_ram_flop.sv
rtl/cluster/fv_bank_allocator.sv
dv/formal/allocator/formal_allocator.sv
