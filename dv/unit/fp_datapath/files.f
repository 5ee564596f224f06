rtl/fl_pkg.sv
rtl/fl_fp_pkg.sv
rtl/prim/fl_keep_reg.sv
rtl/fl_fp_unpack.sv
rtl/fl_fp_prep.sv
rtl/fl_fp_align_add.sv
rtl/fl_fp_normalize.sv
rtl/fl_fp_round.sv
rtl/fl_fp_unit.sv
rtl/fl_fp_lane.sv
rtl/fl_fp_datapath.sv
rtl/fl_fp_widen.sv
+incdir+rtl/chk
rtl/chk/fl_fp_datapath_chk.sv
rtl/chk/fl_fp_datapath_bind.sv
dv/model/fl_fp_ref.c
dv/unit/fp_datapath/fl_fp_datapath_tb.sv
