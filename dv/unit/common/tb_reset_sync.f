rtl/fv_pkg.sv
rtl/common/fv_sync.sv
rtl/common/fv_reset_sync.sv
rtl/common/fv_run_flag.sv
dv/unit/common/tb_reset_sync.sv
