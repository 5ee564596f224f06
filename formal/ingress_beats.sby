[tasks]
proof
cover

[options]
proof: mode prove
cover: mode cover
cover: depth 20

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
read_slang -D FL_FORMAL_SIZES fl_pkg.sv fl_ingress_beat_buffer.sv fl_ingress_beat_buffer_fv.sv --top fl_ingress_beat_buffer_fv
prep -flatten -top fl_ingress_beat_buffer_fv
async2sync
memory_map
opt -keepdc
techmap
opt -fast -keepdc
opt_merge -share_all
opt_clean

[files]
rtl/fl_pkg.sv
rtl/fl_ingress_beat_buffer.sv
formal/fl_ingress_beat_buffer_fv.sv
