-f rtl/fv_cluster.f
rtl/common/fv_sram_model.sv
