dv/tb/fl_cov.sv
dv/tb/fl_cov_bind.sv
rtl/chk/fl_fp_datapath_cov.sv
rtl/chk/fl_fp_datapath_cov_bind.sv
rtl/chk/fl_acc_manager_cov.sv
rtl/chk/fl_acc_manager_cov_bind.sv
rtl/chk/fl_barrier_cov.sv
rtl/chk/fl_barrier_cov_bind.sv
