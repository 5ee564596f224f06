rtl/fl_pkg.sv
rtl/fl_int_alu.sv
dv/unit/int_alu/fl_int_alu_model_pkg.sv
dv/unit/int_alu/fl_int_alu_tb.sv
