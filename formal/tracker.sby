[tasks]
proof
cover

[options]
proof: mode bmc
cover: mode cover
depth 9

[engines]
proof: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FL_FORMAL_SIZES fl_pkg.sv fl_acc_pkg.sv fl_trk_pkg.sv fl_ram_1r1w.sv fl_trk_search.sv fl_trk_pick.sv fl_trk_acquire.sv fl_tracker.sv fl_tracker_fv.sv --top fl_tracker_fv
prep -top fl_tracker_fv
async2sync

[files]
rtl/fl_pkg.sv
rtl/fl_acc_pkg.sv
rtl/fl_trk_pkg.sv
rtl/prim/fl_ram_1r1w.sv
rtl/fl_trk_search.sv
rtl/fl_trk_pick.sv
rtl/fl_trk_acquire.sv
rtl/fl_tracker.sv
formal/fl_tracker_fv.sv
