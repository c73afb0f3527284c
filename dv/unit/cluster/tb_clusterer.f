rtl/fv_pkg.sv
rtl/cluster/fv_cluster_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_ram_flop.sv
rtl/cluster/fv_cam_bank.sv
dv/formal/cam_bank/fv_cam_bank_sva.sv
rtl/cluster/fv_output_fifo.sv
rtl/cluster/fv_cluster_reader.sv
rtl/cluster/fv_bank_allocator.sv
dv/formal/allocator/fv_bank_allocator_sva.sv
rtl/cluster/fv_clusterer.sv
dv/unit/cluster/tb_clusterer.sv
