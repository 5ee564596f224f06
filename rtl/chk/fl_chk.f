+incdir+rtl/chk
rtl/chk/fl_fifo_chk.sv
rtl/chk/fl_fifo_bind.sv
rtl/chk/fl_csr_bind.sv
rtl/chk/fl_csr_chk.sv
rtl/chk/fl_egress_bind.sv
rtl/chk/fl_egress_chk.sv
rtl/chk/fl_fabric_ingress_bind.sv
rtl/chk/fl_fabric_ingress_chk.sv
rtl/chk/fl_home_if_bind.sv
rtl/chk/fl_home_rack_order_chk.sv
rtl/chk/fl_home_rack_order_bind.sv
rtl/chk/fl_home_if_chk.sv
rtl/chk/fl_line_buffer_bind.sv
rtl/chk/fl_line_buffer_chk.sv
rtl/chk/fl_tracker_bind.sv
rtl/chk/fl_tracker_chk.sv
rtl/chk/fl_fp_datapath_bind.sv
rtl/chk/fl_fp_datapath_chk.sv
rtl/chk/fl_barrier_chk.sv
rtl/chk/fl_barrier_bind.sv
rtl/chk/fl_lb_long_pipe_chk.sv
rtl/chk/fl_lb_long_pipe_bind.sv
rtl/chk/fl_monitor_chk.sv
rtl/chk/fl_monitor_bind.sv
rtl/chk/fl_monitor_table_chk.sv
rtl/chk/fl_monitor_table_bind.sv
rtl/chk/fl_acc_manager_chk.sv
rtl/chk/fl_acc_manager_bind.sv
rtl/chk/fl_ingress_retry_proof_chk.sv
rtl/chk/fl_ingress_retry_proof_bind.sv
rtl/chk/fl_fabric_ingress_proof_chk.sv
rtl/chk/fl_fabric_ingress_proof_bind.sv
rtl/chk/fl_tracker_proof_chk.sv
rtl/chk/fl_tracker_proof_bind.sv
rtl/chk/fl_home_if_proof_chk.sv
rtl/chk/fl_home_if_proof_bind.sv
rtl/chk/fl_ingress_beat_buffer_proof_chk.sv
rtl/chk/fl_ingress_beat_buffer_proof_bind.sv
