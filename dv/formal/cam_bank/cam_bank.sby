[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 29

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS fv_pkg.sv fv_cluster_pkg.sv fv_tmr_reg.sv fv_cam_bank.sv formal_cam_bank.sv --top formal_cam_bank
prep -top formal_cam_bank
select -assert-count 9 t:$check r:FLAVOR=assert %i

[files]
rtl/fv_pkg.sv
rtl/cluster/fv_cluster_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/cluster/fv_cam_bank.sv
dv/formal/cam_bank/formal_cam_bank.sv
