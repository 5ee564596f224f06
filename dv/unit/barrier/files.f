rtl/fl_pkg.sv
rtl/prim/fl_fifo.sv
rtl/prim/fl_ram_1p.sv
rtl/fl_barrier.sv
+incdir+rtl/chk
rtl/chk/fl_fifo_chk.sv
rtl/chk/fl_fifo_bind.sv
rtl/chk/fl_barrier_chk.sv
rtl/chk/fl_barrier_bind.sv
dv/unit/barrier/fl_barrier_tb.sv
