[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FL_FORMAL_SIZES -D FL_STOP_DRAIN fl_pkg.sv fl_fifo.sv fl_arb_rr.sv fl_home_acq.sv fl_home_lru.sv fl_home_rack_order.sv fl_home_release.sv fl_home_if.sv fl_home_if_fv.sv --top fl_home_if_fv
prep -top fl_home_if_fv
async2sync

[files]
rtl/fl_pkg.sv
rtl/prim/fl_fifo.sv
rtl/prim/fl_arb_rr.sv
rtl/fl_home_acq.sv
rtl/fl_home_lru.sv
rtl/fl_home_rack_order.sv
rtl/fl_home_release.sv
rtl/fl_home_if.sv
formal/fl_home_if_fv.sv
