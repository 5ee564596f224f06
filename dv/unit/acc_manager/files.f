rtl/fl_pkg.sv
rtl/fl_fp_pkg.sv
rtl/prim/fl_keep_reg.sv
rtl/fl_acc_pkg.sv
rtl/prim/fl_ram_1r1w.sv
rtl/prim/fl_arb_rr.sv
rtl/fl_fp_widen.sv
rtl/fl_fp_unpack.sv
rtl/fl_fp_prep.sv
rtl/fl_fp_align_add.sv
rtl/fl_fp_normalize.sv
rtl/fl_fp_round.sv
rtl/fl_fp_unit.sv
rtl/fl_fp_lane.sv
rtl/fl_fp_datapath.sv
rtl/fl_acc_lru.sv
rtl/fl_acc_frames.sv
rtl/fl_acc_pick.sv
rtl/fl_acc_issue.sv
rtl/fl_acc_holds.sv
rtl/fl_acc_slots.sv
rtl/fl_acc_datapath.sv
rtl/fl_acc_manager.sv
rtl/chk/fl_acc_manager_chk.sv
rtl/chk/fl_acc_manager_bind.sv
dv/model/fl_fp_ref.c
dv/unit/acc_manager/fl_acc_manager_tb.sv
