[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FL_FORMAL_SIZES fl_pkg.sv fl_ram_1r1w.sv fl_ingress_retry.sv fl_ingress_retry_fv.sv --top fl_ingress_retry_fv
prep -top fl_ingress_retry_fv
async2sync

[files]
rtl/fl_pkg.sv
rtl/prim/fl_ram_1r1w.sv
rtl/fl_ingress_retry.sv
formal/fl_ingress_retry_fv.sv
