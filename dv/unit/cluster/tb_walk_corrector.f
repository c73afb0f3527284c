rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_secded_enc.sv
rtl/common/fv_secded_dec.sv
rtl/common/fv_sram_model.sv
rtl/common/fv_sram_sp.sv
rtl/cluster/fv_cluster_pkg.sv
rtl/cluster/fv_bin_divider.sv
rtl/cluster/fv_walk_corrector.sv
rtl/cluster/fv_coefficient_table.sv
dv/formal/scrub/fv_coefficient_table_sva.sv
dv/cluster/model/fv_cluster_model.cpp
dv/unit/cluster/tb_walk_corrector_dpi.cpp
dv/unit/cluster/tb_walk_corrector.sv
