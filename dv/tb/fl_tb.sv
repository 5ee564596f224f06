// Top-level testbench of the atomic unit
module fl_tb;
  import fl_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;
  import fl_fp_tests_pkg::*;
  import fl_sync_tests_pkg::*;
  import fl_reg_tests_pkg::*;
  import fl_mix_tests_pkg::*;
  import fl_acc_review_tests_pkg::*;
  import fl_acc_recall_tests_pkg::*;
  import fl_recall_edge_tests_pkg::*;
  import fl_recall_worst_tests_pkg::*;
  import fl_acc_rows_tests_pkg::*;
  import fl_acc_edge_tests_pkg::*;
  import fl_port_tests_pkg::*;
  import fl_meet_tests_pkg::*;

`ifdef FL_VARIANT_I
  parameter bit HAS_FP = 1'b0;
`else
  parameter bit HAS_FP = 1'b1;
`endif

  logic clk;
  logic rst_n;

  initial clk = 1'b0;

  always #5 clk = ~clk;

  // Cycle count, stepped away from the rising edge so every model sees one value
  always @(negedge clk) if (env != null) env.now++;

  logic fab_req_valid;
  req_flit_t fab_req_flit;
  logic fab_req_credit;
  logic fab_dat_valid;
  dat_flit_t fab_dat_flit;
  logic fab_dat_credit;
  logic fab_rsp_valid;
  rsp_flit_t fab_rsp_flit;
  logic fab_rsp_credit;
  logic fab_dato_valid;
  dato_flit_t fab_dato_flit;
  logic fab_dato_credit;
  logic fab_snp_valid;
  snp_flit_t fab_snp_flit;
  logic fab_snp_credit;
  logic home_a_valid;
  home_a_t home_a;
  logic home_a_ready;
  logic home_b_valid;
  home_b_t home_b;
  logic home_b_ready;
  logic home_c_valid;
  home_c_t home_c;
  logic home_c_ready;
  logic home_d_valid;
  home_d_t home_d;
  logic home_d_ready;
  logic home_e_valid;
  home_e_t home_e;
  logic home_e_ready;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  fl_tb_if tbif (.clk(clk));

  // Reset is low from time 0. Flops whose reset input starts low see no edge and start
  // random, so the outputs are checked only from the first rising edge on.
  initial tbif.rst_n = 1'b0;
  assign rst_n = tbif.rst_n;
  assign tbif.irq = irq;
  assign apb_psel = tbif.psel;
  assign apb_penable = tbif.penable;
  assign apb_pwrite = tbif.pwrite;
  assign apb_paddr = tbif.paddr;
  assign apb_pwdata = tbif.pwdata;
  assign apb_pstrb = tbif.pstrb;
  assign apb_pprot = tbif.pprot;
  assign tbif.prdata = apb_prdata;
  assign tbif.pready = apb_pready;
  assign tbif.pslverr = apb_pslverr;

  fl_amo #(
    .HAS_FP(HAS_FP)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .fab_req_valid_i  (fab_req_valid),
    .fab_req_flit_i   (fab_req_flit),
    .fab_req_credit_o (fab_req_credit),
    .fab_dat_valid_i  (fab_dat_valid),
    .fab_dat_flit_i   (fab_dat_flit),
    .fab_dat_credit_o (fab_dat_credit),
    .fab_rsp_valid_o  (fab_rsp_valid),
    .fab_rsp_flit_o   (fab_rsp_flit),
    .fab_rsp_credit_i (fab_rsp_credit),
    .fab_dato_valid_o (fab_dato_valid),
    .fab_dato_flit_o  (fab_dato_flit),
    .fab_dato_credit_i(fab_dato_credit),
    .fab_snp_valid_o  (fab_snp_valid),
    .fab_snp_flit_o   (fab_snp_flit),
    .fab_snp_credit_i (fab_snp_credit),
    .home_a_valid_o   (home_a_valid),
    .home_a_o         (home_a),
    .home_a_ready_i   (home_a_ready),
    .home_b_valid_i   (home_b_valid),
    .home_b_i         (home_b),
    .home_b_ready_o   (home_b_ready),
    .home_c_valid_o   (home_c_valid),
    .home_c_o         (home_c),
    .home_c_ready_i   (home_c_ready),
    .home_d_valid_i   (home_d_valid),
    .home_d_i         (home_d),
    .home_d_ready_o   (home_d_ready),
    .home_e_valid_o   (home_e_valid),
    .home_e_o         (home_e),
    .home_e_ready_i   (home_e_ready),
    .apb_psel_i       (apb_psel),
    .apb_penable_i    (apb_penable),
    .apb_pwrite_i     (apb_pwrite),
    .apb_paddr_i      (apb_paddr),
    .apb_pwdata_i     (apb_pwdata),
    .apb_pstrb_i      (apb_pstrb),
    .apb_pprot_i      (apb_pprot),
    .apb_prdata_o     (apb_prdata),
    .apb_pready_o     (apb_pready),
    .apb_pslverr_o    (apb_pslverr),
    .irq_o            (irq)
  );

  fl_fabric_model fabric (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .req_valid_o  (fab_req_valid),
    .req_flit_o   (fab_req_flit),
    .req_credit_i (fab_req_credit),
    .dat_valid_o  (fab_dat_valid),
    .dat_flit_o   (fab_dat_flit),
    .dat_credit_i (fab_dat_credit),
    .rsp_valid_i  (fab_rsp_valid),
    .rsp_flit_i   (fab_rsp_flit),
    .rsp_credit_o (fab_rsp_credit),
    .dato_valid_i (fab_dato_valid),
    .dato_flit_i  (fab_dato_flit),
    .dato_credit_o(fab_dato_credit),
    .snp_valid_i  (fab_snp_valid),
    .snp_flit_i   (fab_snp_flit),
    .snp_credit_o (fab_snp_credit)
  );

  fl_home_model home (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .a_valid_i(home_a_valid),
    .a_i      (home_a),
    .a_ready_o(home_a_ready),
    .b_valid_o(home_b_valid),
    .b_o      (home_b),
    .b_ready_i(home_b_ready),
    .c_valid_i(home_c_valid),
    .c_i      (home_c),
    .c_ready_o(home_c_ready),
    .d_valid_o(home_d_valid),
    .d_o      (home_d),
    .d_ready_i(home_d_ready),
    .e_valid_i(home_e_valid),
    .e_i      (home_e),
    .e_ready_o(home_e_ready)
  );

  // Nothing leaves the unit while it is in reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && env != null) begin
      #1;
      if (!rst_n && (fab_req_credit !== 1'b0 || fab_dat_credit !== 1'b0 || fab_rsp_valid !== 1'b0 ||
                     fab_dato_valid !== 1'b0 || fab_snp_valid !== 1'b0 || home_a_valid !== 1'b0 ||
                     home_c_valid !== 1'b0 || home_e_valid !== 1'b0 || home_b_ready !== 1'b0 ||
                     home_d_ready !== 1'b0 || apb_pready !== 1'b0 || apb_prdata !== '0 ||
                     apb_pslverr !== 1'b0 || irq !== 1'b0))
        env.error($sformatf("output active while rst_ni is low: credits %b%b valids %b%b%b%b%b%b readies %b%b apb %b/%0h/%b irq %b",
                            fab_req_credit, fab_dat_credit, fab_rsp_valid, fab_dato_valid,
                            fab_snp_valid, home_a_valid, home_c_valid, home_e_valid,
                            home_b_ready, home_d_ready, apb_pready, apb_prdata, apb_pslverr,
                            irq));
    end
  end

  // Control outputs are known out of reset
  always @(posedge clk) begin
    if (rst_n && env != null &&
        $isunknown({fab_req_credit, fab_dat_credit, fab_rsp_valid, fab_dato_valid, fab_snp_valid,
                    home_a_valid, home_b_ready, home_c_valid, home_d_ready, home_e_valid, irq}))
      env.error("control output is X or Z out of reset");
  end

  // CTRL hold window as the unit holds it, for the RETRY timing check
  always @(posedge clk) begin
    if (env != null) begin
      if (!rst_n) env.model.note_hold_window(env.now, HOLD_RESET);
      else if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_CTRL &&
               apb_pstrb == 4'hF && !apb_pslverr)
        env.model.note_hold_window(env.now, int'(apb_pwdata[HOLD_W-1:0]));
    end
  end

  // First cycles after reset
  // Counted from the second rising edge after rst_n rises, where the unit leaves reset.
  task automatic check_reset_release();
    int unsigned edge_count = 0;
    while (edge_count < DAT_CREDITS + 1) begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) return;
      edge_count++;
      #1;
      if (!rst_n) return;
      if (edge_count == 1 && (fab_req_credit !== 1'b0 || fab_dat_credit !== 1'b0 ||
                              home_b_ready !== 1'b0 || home_d_ready !== 1'b0 ||
                              apb_pready !== 1'b0))
        env.error($sformatf("cycle after the first edge out of reset: credits %b%b, B and D ready %b%b, pready %b",
                            fab_req_credit, fab_dat_credit, home_b_ready, home_d_ready,
                            apb_pready));
      if (edge_count == 2 && (home_b_ready !== 1'b0 || home_d_ready !== 1'b0 ||
                              apb_pready !== 1'b1))
        env.error($sformatf("first cycle after reset: B and D ready %b%b, pready %b",
                            home_b_ready, home_d_ready, apb_pready));
      if (edge_count >= 2 && edge_count < REQ_CREDITS + 2 && fab_req_credit !== 1'b1)
        env.error($sformatf("no REQ credit pulse in cycle %0d after reset", edge_count - 1));
      if (edge_count >= 2 && edge_count < DAT_CREDITS + 2 && fab_dat_credit !== 1'b1)
        env.error($sformatf("no DAT credit pulse in cycle %0d after reset", edge_count - 1));
      if (edge_count == 3 && home_b_valid) begin
        env.reset_b_waiting++;
        if (home_b_ready !== 1'b1)
          env.error($sformatf("%s for line 0x%0h not taken in the second cycle after reset",
                              home_b.kind == HB_RECALL ? "recall" : "notice", home_b.line));
      end
    end
    env.reset_releases_checked++;
  endtask

  initial begin
    #1;
    wait (env != null);
    forever begin
      @(posedge rst_n);
      if (env.check_reset_ports) check_reset_release();
    end
  end

  string test_name;
  int unsigned seed;
  longint max_cycles;

  fl_top_tests tests;

  initial begin
    env = new();
    env.model.has_fp = HAS_FP;
    if (!$value$plusargs("test=%s", test_name)) test_name = "int_scalar";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    env.trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("fl_tb: test %s seed %0d variant %s", test_name, seed, HAS_FP ? "F" : "I");
    // Test classes by name prefix
    if (test_name.substr(0, 12) == "recall_worst_") begin
      fl_recall_worst_tests worst_tests;
      worst_tests = new(tbif, HAS_FP, test_name, max_cycles);
      tests = worst_tests;
    end else if (test_name.substr(0, 11) == "recall_edge_") begin
      fl_recall_edge_tests edge_tests;
      edge_tests = new(tbif, HAS_FP, test_name, max_cycles);
      tests = edge_tests;
    end else if (test_name.substr(0, 8) == "acc_edge_") begin
      fl_acc_edge_tests acc_edge_tests;
      acc_edge_tests = new(tbif, HAS_FP, test_name, max_cycles);
      tests = acc_edge_tests;
    end else if (test_name.substr(0, 8) == "acc_rows_") begin
      fl_acc_rows_tests rows_tests;
      rows_tests = new(tbif, HAS_FP, test_name, max_cycles);
      tests = rows_tests;
    end else if (test_name.substr(0, 4) == "meet_") begin
      fl_meet_tests meet_tests;
      meet_tests = new(tbif, HAS_FP, test_name, max_cycles);
      tests = meet_tests;
    end else if (test_name.substr(0, 4) == "port_") begin
      fl_port_tests port_tests;
      port_tests = new(tbif, HAS_FP, test_name, max_cycles);
      tests = port_tests;
    end else if (test_name.substr(0, 10) == "acc_recall_") begin
      fl_acc_recall_tests recall_tests;
      recall_tests = new(tbif, HAS_FP, test_name, max_cycles);
      tests = recall_tests;
    end else if (test_name.substr(0, 2) == "fp_" || test_name.substr(0, 3) == "acc_") begin
      fl_fp_tests fp_tests;
      fp_tests = new(tbif, HAS_FP, test_name, max_cycles);
      tests = fp_tests;
    end else if (test_name.substr(0, 3) == "bar_" || test_name.substr(0, 3) == "mon_" ||
                 test_name.substr(0, 4) == "sync_") begin
      fl_sync_tests sync_tests;
      sync_tests = new(tbif, HAS_FP, test_name, max_cycles);
      tests = sync_tests;
    end else if (test_name.substr(0, 3) == "reg_") begin
      fl_reg_tests reg_tests;
      reg_tests = new(tbif, HAS_FP, test_name, max_cycles);
      tests = reg_tests;
    end else if (test_name.substr(0, 3) == "mix_") begin
      fl_mix_tests mix_tests;
      mix_tests = new(tbif, HAS_FP, test_name, max_cycles);
      tests = mix_tests;
    end else if (test_name.substr(0, 2) == "dr2") begin
      fl_acc_review_tests review_tests;
      review_tests = new(tbif, HAS_FP, test_name, max_cycles);
      tests = review_tests;
    end else begin
      tests = new(tbif, HAS_FP, test_name, max_cycles);
    end
    tests.run_test(test_name);
  end

  // Watchdog
  initial begin
    #1;
    wait (env != null);
    while (env.now < max_cycles) @(posedge clk);
    $display("TEST %s FAIL watchdog at %0d cycles (%0d requests open)", test_name, env.now,
             env.busy());
    $fatal(1, "watchdog");
  end

endmodule
