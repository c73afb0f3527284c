rtl/fv_pkg.sv
rtl/common/fv_sram_model.sv
rtl/common/fv_sram_sp.sv
rtl/common/fv_ram_flop.sv
dv/unit/common/tb_ram.sv
