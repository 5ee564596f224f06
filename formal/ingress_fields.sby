[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FL_FORMAL_SIZES fl_pkg.sv fl_ingress_decode.sv fl_ingress_fields_fv.sv --top fl_ingress_fields_fv
prep -top fl_ingress_fields_fv

[files]
rtl/fl_pkg.sv
rtl/fl_ingress_decode.sv
formal/fl_ingress_fields_fv.sv
