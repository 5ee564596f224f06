# Hold repair with a larger buffer budget

# The FP datapath passes whole line images (512 bits) from its input ports
# through three flop stages with no logic between them, so hundreds of short
# paths need hold buffers. Repair stops at 20% of the instance count by
# default, and the second run of this unit stopped there at clock tree
# synthesis with hold still failing, so we raise the cap.
if { [info commands fl_repair_timing_helper] == "" } {
  rename repair_timing_helper fl_repair_timing_helper
  proc repair_timing_helper { args } {
    fl_repair_timing_helper {*}$args -max_buffer_percent 60
  }
}
