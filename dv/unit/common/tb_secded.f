rtl/fv_pkg.sv
rtl/common/fv_secded_enc.sv
rtl/common/fv_secded_dec.sv
dv/unit/common/tb_secded.sv
