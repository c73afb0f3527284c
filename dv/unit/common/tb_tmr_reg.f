rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
dv/unit/common/tb_tmr_reg.sv
