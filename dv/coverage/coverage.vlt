`verilator_config
// Line and branch counts are kept for the shipped RTL only. Cover properties and
// covergroups of the checkers and the testbench still count, because coverage_off
// leaves user coverage alone.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*verilated_std.sv"
