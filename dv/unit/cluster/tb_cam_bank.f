rtl/fv_pkg.sv
rtl/cluster/fv_cluster_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/cluster/fv_cam_bank.sv
dv/formal/cam_bank/fv_cam_bank_sva.sv
dv/unit/cluster/tb_cam_bank.sv
