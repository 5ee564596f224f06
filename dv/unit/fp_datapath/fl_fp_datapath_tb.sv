// Unit testbench of the FP datapath, driven by vectors from gen_vectors.py, and of widening
module fl_fp_datapath_tb;
  import fl_pkg::*;

  import "DPI-C" function longint unsigned fl_fp_ref_widen(
    int fmt,
    int ftz,
    longint unsigned x
  );

  localparam int unsigned LATENCY = 3;
  localparam int unsigned WIDEN_FP32_BEATS = 20000;
  localparam fp_fmt_e WIDEN_HALF_FORMATS[2] = '{FMT_FP16, FMT_BF16};
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned MAX_GROUPS = 32;

  typedef struct {
    int          group;
    logic        valid;
    line_data_t  result;
    fp_flags_t   flags;
    int unsigned line_number;
  } expect_t;

  logic clk;
  logic rst_n;

  logic lb_fp_valid;
  fp_ctrl_t lb_fp_ctrl;
  line_data_t lb_fp_a;
  line_data_t lb_fp_b;
  byte_mask_t lb_fp_a_valid;
  byte_mask_t lb_fp_b_valid;
  logic fp_lb_valid;
  line_data_t fp_lb_result;
  fp_flags_t fp_lb_flags;

  fl_fp_datapath u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lb_fp_valid_i  ({NUM_FP_LANE{lb_fp_valid}}),
      .lb_fp_ctrl_i   ({NUM_FP_LANE{lb_fp_ctrl}}),
      .lb_fp_a_i      (lb_fp_a),
      .lb_fp_b_i      (lb_fp_b),
      .lb_fp_a_valid_i(lb_fp_a_valid),
      .lb_fp_b_valid_i(lb_fp_b_valid),
      .fp_lb_valid_o  (fp_lb_valid),
      .fp_lb_result_o (fp_lb_result),
      .fp_lb_flags_o  (fp_lb_flags)
  );

  fp_fmt_e widen_fmt;
  logic widen_ftz;
  beat_data_t widen_narrow;
  line_data_t widen_wide;

  fl_fp_widen u_widen (
      .widen_fmt_i   (widen_fmt),
      .widen_ftz_i   (widen_ftz),
      .widen_narrow_i(widen_narrow),
      .widen_wide_o  (widen_wide)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  string group_names[MAX_GROUPS];
  int unsigned group_count;
  int unsigned group_checks[MAX_GROUPS];
  int unsigned group_errors[MAX_GROUPS];
  int unsigned errors;
  int unsigned checks;
  expect_t pending[$];

  function automatic int group_index(string name);
    for (int unsigned i = 0; i < group_count; i++) begin
      if (group_names[i] == name) begin
        return int'(i);
      end
    end
    if (group_count == MAX_GROUPS) begin
      $fatal(1, "fp_datapath: too many vector groups");
    end
    group_names[group_count]  = name;
    group_checks[group_count] = 0;
    group_errors[group_count] = 0;
    group_count++;
    return int'(group_count - 1);
  endfunction

  // Compare the F4 outputs with the pass driven LATENCY cycles earlier
  task automatic check_outputs(expect_t expected);
    logic bad;
    bad = 1'b0;
    if (fp_lb_valid !== expected.valid) begin
      bad = 1'b1;
    end else if (expected.valid && (fp_lb_result !== expected.result ||
                                    fp_lb_flags !== expected.flags)) begin
      bad = 1'b1;
    end
    group_checks[expected.group]++;
    checks++;
    if (bad) begin
      group_errors[expected.group]++;
      errors++;
      if (errors <= REPORT_LIMIT) begin
        $display("MISMATCH %s vector line %0d", group_names[expected.group], expected.line_number);
        $display("  valid    %b expected %b", fp_lb_valid, expected.valid);
        $display("  result   %h", fp_lb_result);
        $display("  expected %h", expected.result);
        $display("  flags    %b expected %b", fp_lb_flags, expected.flags);
      end
    end
  endtask

  // Widening. NaN bits are not specified beyond their kind, so a NaN only has
  // to stay a NaN of the same kind.
  function automatic logic widen_matches(fp_fmt_e fmt, logic [63:0] got, logic [63:0] expected);
    logic [63:0] quiet_bit;
    logic [63:0] exp_ones;
    logic [63:0] frac_mask;
    if (fmt == FMT_FP32) begin
      exp_ones  = 64'h7FF0_0000_0000_0000;
      frac_mask = 64'h000F_FFFF_FFFF_FFFF;
      quiet_bit = 64'h0008_0000_0000_0000;
    end else begin
      exp_ones  = 64'h7F80_0000;
      frac_mask = 64'h007F_FFFF;
      quiet_bit = 64'h0040_0000;
    end
    if ((expected & exp_ones) == exp_ones && (expected & frac_mask) != 0) begin
      return (got & exp_ones) == exp_ones && (got & frac_mask) != 0 &&
          (got & quiet_bit) == (expected & quiet_bit);
    end
    return got === expected;
  endfunction

  function automatic logic [31:0] widen_fp32_value();
    logic [31:0] value;
    value = $urandom;
    unique case ($urandom_range(
        0, 5
    ))
      0: value[30:23] = 8'h00;
      1: value[30:23] = 8'hFF;
      2: value[30:23] = 8'($urandom_range(1, 3));
      3: value[30:23] = 8'($urandom_range(252, 254));
      default: ;
    endcase
    if ($urandom_range(0, 3) == 0) begin
      value[22:0] = 23'($urandom_range(0, 3));
    end
    return value;
  endfunction

  task automatic check_widen_beat(int group);
    int unsigned lanes;
    int unsigned narrow_width;
    int unsigned wide_width;
    logic bad;
    #1;
    lanes = (widen_fmt == FMT_FP32) ? 8 : 16;
    narrow_width = BEAT_W / lanes;
    wide_width = LINE_W / lanes;
    bad = 1'b0;
    for (int unsigned lane = 0; lane < lanes; lane++) begin
      logic [63:0] narrow_value;
      logic [63:0] got;
      logic [63:0] expected;
      narrow_value = 64'(widen_narrow >> (narrow_width * lane)) & ((64'd1 << narrow_width) - 1);
      got = 64'(widen_wide >> (wide_width * lane));
      if (wide_width == 32) begin
        got = got & 64'hFFFF_FFFF;
      end
      expected = fl_fp_ref_widen(int'(widen_fmt), int'(widen_ftz), narrow_value);
      if (!widen_matches(widen_fmt, got, expected)) begin
        bad = 1'b1;
        if (errors < REPORT_LIMIT) begin
          $display("MISMATCH widen fmt %0d ftz %0d lane %0d: %h gives %h, expected %h", widen_fmt,
                   widen_ftz, lane, narrow_value, got, expected);
        end
      end
    end
    group_checks[group]++;
    checks++;
    if (bad) begin
      group_errors[group]++;
      errors++;
    end
  endtask

  task automatic test_widen();
    int group;
    group = group_index("widen");
    for (int ftz = 0; ftz < 2; ftz++) begin
      widen_ftz = ftz[0];
      foreach (WIDEN_HALF_FORMATS[f]) begin
        widen_fmt = WIDEN_HALF_FORMATS[f];
        for (int unsigned first = 0; first < 65536; first += 16) begin
          for (int unsigned lane = 0; lane < 16; lane++) begin
            widen_narrow[16*lane+:16] = 16'(first + lane);
          end
          check_widen_beat(group);
        end
      end
      widen_fmt = FMT_FP32;
      for (int unsigned beat = 0; beat < WIDEN_FP32_BEATS; beat++) begin
        for (int unsigned lane = 0; lane < 8; lane++) begin
          widen_narrow[32*lane+:32] = widen_fp32_value();
        end
        check_widen_beat(group);
      end
    end
  endtask

  initial begin
    string path;
    int fd;
    int seed;
    int unsigned line_number;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("TEST vectors FAIL no +vectors= path given");
      $fatal(1, "fp_datapath: no vector file");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST vectors FAIL cannot open %s", path);
      $fatal(1, "fp_datapath: cannot open %s", path);
    end

    group_count = 0;
    errors = 0;
    checks = 0;
    line_number = 0;

    // Reset with the valid input low
    rst_n = 1'b0;
    lb_fp_valid = 1'b0;
    lb_fp_ctrl = '0;
    lb_fp_a = '0;
    lb_fp_b = '0;
    lb_fp_a_valid = '0;
    lb_fp_b_valid = '0;
    repeat (4) @(negedge clk);
    if (fp_lb_valid !== 1'b0) begin
      $display("MISMATCH reset: fp_lb_valid_o is %b during reset", fp_lb_valid);
      errors++;
    end
    rst_n = 1'b1;

    // One pass per cycle. Inputs change at the falling edge, and the outputs of
    // the pass driven LATENCY falling edges ago are checked just before.
    forever begin
      string group;
      logic valid;
      logic [4:0] opcode;
      logic [1:0] fmt;
      logic narrow;
      logic [1:0] narrow_fmt;
      logic [2:0] rm;
      logic ftz_in;
      logic ftz_out;
      line_data_t a;
      line_data_t b;
      line_data_t result;
      byte_mask_t a_mask;
      byte_mask_t b_mask;
      logic [4:0] flags;
      int fields;
      expect_t entry;

      fields = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d %h %h %h %h %h %h\n",
          group,
          valid,
          opcode,
          fmt,
          narrow,
          narrow_fmt,
          rm,
          ftz_in,
          ftz_out,
          a,
          b,
          a_mask,
          b_mask,
          result,
          flags
      );
      if (fields <= 0) begin
        break;
      end
      line_number++;
      if (fields != 15) begin
        $display("TEST vectors FAIL line %0d has %0d fields", line_number, fields);
        $fatal(1, "fp_datapath: bad vector line %0d", line_number);
      end

      @(negedge clk);
      if (pending.size() == LATENCY) begin
        check_outputs(pending.pop_front());
      end

      lb_fp_valid = valid;
      lb_fp_ctrl.opcode = opcode_e'(opcode);
      lb_fp_ctrl.fmt = fp_fmt_e'(fmt);
      lb_fp_ctrl.narrow = narrow;
      lb_fp_ctrl.narrow_fmt = fp_fmt_e'(narrow_fmt);
      lb_fp_ctrl.rm = round_mode_e'(rm);
      lb_fp_ctrl.ftz_in = ftz_in;
      lb_fp_ctrl.ftz_out = ftz_out;
      lb_fp_a = a;
      lb_fp_b = b;
      lb_fp_a_valid = a_mask;
      lb_fp_b_valid = b_mask;

      entry.group = group_index(group);
      entry.valid = valid;
      entry.result = result;
      entry.flags = fp_flags_t'(flags);
      entry.line_number = line_number;
      pending.push_back(entry);
    end
    $fclose(fd);

    // Drain the pipeline
    repeat (pending.size()) begin
      @(negedge clk);
      check_outputs(pending.pop_front());
      lb_fp_valid = 1'b0;
    end

    test_widen();

    for (int unsigned i = 0; i < group_count; i++) begin
      if (group_checks[i] == 0) begin
        $display("TEST %s FAIL no vectors", group_names[i]);
      end else if (group_errors[i] == 0) begin
        $display("TEST %s PASS", group_names[i]);
      end else begin
        $display("TEST %s FAIL %0d of %0d cycles wrong", group_names[i], group_errors[i],
                 group_checks[i]);
      end
    end
    if (checks == 0) begin
      $display("TEST vectors FAIL no vectors in %s", path);
      errors++;
    end
    $display("fp_datapath: %0d cycles checked, %0d mismatches (seed %0d)", checks, errors, seed);
    if (errors != 0) begin
      $fatal(1, "fp_datapath: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
