-f rtl/fv_roc.f
rtl/common/fv_sram_model.sv
