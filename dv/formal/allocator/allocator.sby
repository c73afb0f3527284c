[tasks]
prove
cover
prove_three
cover_three

[options]
prove: mode bmc
prove: depth 16
cover: mode cover
cover: depth 15
prove_three: mode bmc
prove_three: depth 13
cover_three: mode cover
cover_three: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS fv_pkg.sv fv_cluster_pkg.sv formal_tmr_clean.sv fv_ram_flop.sv fv_bank_allocator.sv formal_allocator.sv --top formal_allocator
cover: read_slang -DSYNTHESIS fv_pkg.sv fv_cluster_pkg.sv formal_tmr_clean.sv fv_ram_flop.sv fv_bank_allocator.sv formal_allocator.sv --top formal_allocator
prove_three: read_slang -DSYNTHESIS -G BANKS=3 -G COVER_BOUND=0 fv_pkg.sv fv_cluster_pkg.sv formal_tmr_clean.sv fv_ram_flop.sv fv_bank_allocator.sv formal_allocator.sv --top formal_allocator
cover_three: read_slang -DSYNTHESIS -G BANKS=3 -G COVER_BOUND=0 fv_pkg.sv fv_cluster_pkg.sv formal_tmr_clean.sv fv_ram_flop.sv fv_bank_allocator.sv formal_allocator.sv --top formal_allocator
prep -top formal_allocator
prove: select -assert-count 2 t:$check r:FLAVOR=assert %i
cover: select -assert-count 2 t:$check r:FLAVOR=assert %i
prove_three: select -assert-count 4 t:$check r:FLAVOR=assert %i
cover_three: select -assert-count 4 t:$check r:FLAVOR=assert %i

[files]
rtl/fv_pkg.sv
rtl/cluster/fv_cluster_pkg.sv
dv/formal/allocator/formal_tmr_clean.sv
rtl/common/fv_ram_flop.sv
rtl/cluster/fv_bank_allocator.sv
dv/formal/allocator/formal_allocator.sv
