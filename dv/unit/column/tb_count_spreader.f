rtl/fv_pkg.sv
rtl/column/fv_column_pkg.sv
rtl/column/fv_count_spreader.sv
dv/unit/column/tb_count_spreader.sv
