rtl/fl_pkg.sv
rtl/fl_monitor_pkg.sv
rtl/prim/fl_fifo.sv
rtl/prim/fl_ram_1p.sv
rtl/fl_monitor_queue.sv
rtl/fl_monitor_table.sv
rtl/fl_monitor.sv
+incdir+rtl/chk
rtl/chk/fl_fifo_chk.sv
rtl/chk/fl_fifo_bind.sv
rtl/chk/fl_monitor_chk.sv
rtl/chk/fl_monitor_bind.sv
rtl/chk/fl_monitor_table_chk.sv
rtl/chk/fl_monitor_table_bind.sv
dv/unit/monitor/fl_monitor_tb.sv
