[tasks]
proof
cover

[options]
proof: mode bmc
cover: mode cover
depth 12

[engines]
proof: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FL_FORMAL_SIZES fl_pkg.sv fl_arb_rr.sv fl_ram_1r1w.sv fl_egress.sv fl_egress_fv.sv --top fl_egress_fv
prep -top fl_egress_fv
async2sync

[files]
rtl/fl_pkg.sv
rtl/prim/fl_arb_rr.sv
rtl/prim/fl_ram_1r1w.sv
rtl/fl_egress.sv
formal/fl_egress_fv.sv
