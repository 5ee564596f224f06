rtl/fl_pkg.sv
rtl/fl_acc_pkg.sv
rtl/prim/fl_keep_reg.sv
rtl/prim/fl_ram_1r1w.sv
rtl/fl_int_alu.sv
rtl/fl_fp_pkg.sv
rtl/fl_fp_unpack.sv
rtl/fl_fp_prep.sv
rtl/fl_fp_align_add.sv
rtl/fl_fp_normalize.sv
rtl/fl_fp_round.sv
rtl/fl_fp_unit.sv
rtl/fl_fp_lane.sv
rtl/fl_fp_datapath.sv
rtl/fl_lb_slot_state.sv
rtl/fl_lb_long_pipe.sv
rtl/fl_lb_data_ram.sv
rtl/fl_lb_response.sv
rtl/fl_lb_wb.sv
rtl/fl_line_buffer.sv
+incdir+rtl/chk
rtl/chk/fl_line_buffer_chk.sv
rtl/chk/fl_line_buffer_bind.sv
rtl/chk/fl_lb_long_pipe_chk.sv
rtl/chk/fl_lb_long_pipe_bind.sv
dv/unit/int_alu/fl_int_alu_model_pkg.sv
dv/unit/line_buffer/fl_line_buffer_tb.sv
