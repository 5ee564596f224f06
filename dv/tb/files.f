dv/tb/fl_tb_if.sv
dv/model/fl_sync_model.sv
dv/model/fl_ref_model.sv
dv/tb/fl_tb_pkg.sv
dv/tests/fl_top_tests.sv
dv/tests/fl_fp_tests.sv
dv/tests/fl_sync_tests.sv
dv/tests/fl_reg_tests.sv
dv/tests/fl_mix_tests.sv
dv/tests/fl_acc_review_tests.sv
dv/tests/fl_acc_recall_tests.sv
dv/tests/fl_recall_edge_tests.sv
dv/tests/fl_recall_worst_tests.sv
dv/tests/fl_acc_rows_tests.sv
dv/tests/fl_acc_edge_tests.sv
dv/tests/fl_port_tests.sv
dv/tests/fl_meet_tests.sv
dv/tb/fl_fabric_model.sv
dv/tb/fl_home_model.sv
dv/tb/fl_tb.sv
dv/tb/fl_regs_dpi.c
dv/model/fl_fp_ref.c
