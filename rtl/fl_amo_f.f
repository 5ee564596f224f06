rtl/fl_pkg.sv
rtl/prim/fl_reset_sync.sv
rtl/prim/fl_fifo.sv
rtl/prim/fl_arb_rr.sv
rtl/prim/fl_ram_1p.sv
rtl/prim/fl_ram_1r1w.sv
rtl/fl_int_alu.sv
rtl/fl_ingress_decode.sv
rtl/fl_ingress_retry.sv
rtl/fl_ingress_beat_buffer.sv
rtl/fl_ingress_credit_return.sv
rtl/fl_fabric_ingress.sv
rtl/fl_tracker.sv
rtl/fl_home_acq.sv
rtl/fl_home_lru.sv
rtl/fl_home_rack_order.sv
rtl/fl_home_if.sv
rtl/fl_barrier.sv
rtl/fl_line_buffer.sv
rtl/fl_egress.sv
rtl/fl_csr.sv
rtl/fl_amo.sv
