rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_sync.sv
rtl/config/fv_config_pkg.sv
rtl/config/fv_i2c_filter.sv
rtl/config/fv_i2c_target.sv
rtl/config/fv_status_counters.sv
rtl/config/fv_config.sv
dv/unit/i2c/tb_i2c.sv
dv/unit/i2c/tb_i2c_header.cpp
