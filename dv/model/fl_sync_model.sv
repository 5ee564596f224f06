// Reference model of barriers and monitors
package fl_sync_pkg;
  import fl_pkg::*;

  class fl_sync_model;
    int unsigned errors = 0;
    int unsigned max_messages = 40;
    string first_error = "";

    function void error(string msg);
      errors++;
      if (first_error == "") first_error = msg;
      if (errors <= max_messages) $display("ERROR sync: %s", msg);
    endfunction

    // Request header sent on REQ, any opcode
    function void on_request(req_flit_t flit, longint t);
    endfunction

    // Final COMP of a request, any opcode
    function void on_response(req_flit_t flit, rsp_flit_t rsp, longint t);
    endfunction

    // SNP flit seen at the fabric
    function void on_wake(snp_flit_t flit, longint t);
    endfunction

    // Home-write notice transferred on B
    function void on_notice(line_addr_t line, longint t);
    endfunction

    // Unit reset
    function void on_reset(longint t);
    endfunction

    // End of test, after the unit is idle
    function void check_all();
    endfunction
  endclass

endpackage
