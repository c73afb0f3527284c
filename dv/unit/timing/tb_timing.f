rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_run_flag.sv
rtl/timing/fv_timing_pkg.sv
rtl/timing/fv_command_decode.sv
rtl/timing/fv_trigger_bcid.sv
rtl/timing/fv_timing.sv
dv/unit/timing/tb_timing.sv
