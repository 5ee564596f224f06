rtl/fl_pkg.sv
rtl/fl_acc_pkg.sv
rtl/prim/fl_reset_sync.sv
rtl/prim/fl_fifo.sv
rtl/prim/fl_arb_rr.sv
rtl/prim/fl_ram_1p.sv
rtl/prim/fl_ram_1r1w.sv
rtl/prim/fl_keep_reg.sv
rtl/fl_int_alu.sv
rtl/fl_ingress_decode.sv
rtl/fl_ingress_retry.sv
rtl/fl_ingress_beat_buffer.sv
rtl/fl_ingress_credit_return.sv
rtl/fl_fabric_ingress.sv
rtl/fl_trk_pkg.sv
rtl/fl_trk_search.sv
rtl/fl_trk_pick.sv
rtl/fl_trk_acquire.sv
rtl/fl_tracker.sv
rtl/fl_home_acq.sv
rtl/fl_home_lru.sv
rtl/fl_home_rack_order.sv
rtl/fl_home_release.sv
rtl/fl_home_if.sv
rtl/fl_fp_pkg.sv
rtl/fl_fp_unpack.sv
rtl/fl_fp_prep.sv
rtl/fl_fp_align_add.sv
rtl/fl_fp_normalize.sv
rtl/fl_fp_round.sv
rtl/fl_fp_unit.sv
rtl/fl_fp_lane.sv
rtl/fl_fp_datapath.sv
rtl/fl_fp_widen.sv
rtl/fl_acc_lru.sv
rtl/fl_acc_frames.sv
rtl/fl_acc_pick.sv
rtl/fl_acc_issue.sv
rtl/fl_acc_holds.sv
rtl/fl_acc_slots.sv
rtl/fl_acc_datapath.sv
rtl/fl_acc_manager.sv
rtl/fl_barrier.sv
rtl/fl_lb_slot_state.sv
rtl/fl_lb_long_pipe.sv
rtl/fl_monitor_pkg.sv
rtl/fl_monitor_queue.sv
rtl/fl_monitor_table.sv
rtl/fl_monitor.sv
rtl/fl_lb_data_ram.sv
rtl/fl_lb_response.sv
rtl/fl_lb_wb.sv
rtl/fl_line_buffer.sv
rtl/fl_egress.sv
rtl/fl_csr.sv
rtl/fl_amo.sv
