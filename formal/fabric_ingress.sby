[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FL_FORMAL_SIZES fl_pkg.sv fl_fifo.sv fl_ram_1r1w.sv fl_ingress_decode.sv fl_ingress_retry.sv fl_ingress_beat_buffer.sv fl_ingress_credit_return.sv fl_fabric_ingress.sv fl_fabric_ingress_fv.sv --top fl_fabric_ingress_fv
prep -top fl_fabric_ingress_fv
async2sync

[files]
rtl/fl_pkg.sv
rtl/prim/fl_fifo.sv
rtl/prim/fl_ram_1r1w.sv
rtl/fl_ingress_decode.sv
rtl/fl_ingress_retry.sv
rtl/fl_ingress_beat_buffer.sv
rtl/fl_ingress_credit_return.sv
rtl/fl_fabric_ingress.sv
formal/fl_fabric_ingress_fv.sv
