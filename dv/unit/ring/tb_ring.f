rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_sram_model.sv
rtl/common/fv_sram_sp.sv
rtl/ring/fv_ring_pkg.sv
rtl/common/fv_run_flag.sv
rtl/common/fv_range_table.sv
rtl/ring/fv_ring_manager.sv
dv/formal/ring/fv_ring_manager_sva.sv
dv/unit/ring/tb_ring.sv
