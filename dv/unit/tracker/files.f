rtl/fl_pkg.sv
rtl/fl_acc_pkg.sv
rtl/prim/fl_ram_1r1w.sv
rtl/fl_trk_pkg.sv
rtl/fl_trk_search.sv
rtl/fl_trk_pick.sv
rtl/fl_trk_acquire.sv
rtl/fl_tracker.sv
rtl/chk/fl_tracker_chk.sv
rtl/chk/fl_tracker_bind.sv
rtl/chk/fl_tracker_proof_chk.sv
rtl/chk/fl_tracker_proof_bind.sv
dv/unit/tracker/fl_tracker_tb.sv
