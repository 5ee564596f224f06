// Top-level barrier and monitor tests
package fl_sync_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;

  class fl_sync_tests extends fl_top_tests;
    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      super.new(vif, has_fp, test_name, max_cycles);
    endfunction

    virtual task run_test(string name);
      case (name)
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
