rtl/fv_pkg.sv
rtl/cluster/fv_cluster_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/builder/fv_crc16.sv
rtl/cluster/fv_cluster_receiver.sv
dv/unit/cluster/tb_receiver.sv
