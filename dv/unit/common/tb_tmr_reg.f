rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
dv/formal/tmr_reg/fv_tmr_reg_sva.sv
dv/unit/common/tb_tmr_reg.sv
