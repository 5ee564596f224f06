// Unit testbench of the integer ALU against the element model
module fl_int_alu_tb;
  import fl_pkg::*;
  import fl_int_alu_model_pkg::*;

  localparam int unsigned RANDOM_VECTORS = 200000;
  localparam int unsigned LANE_VECTORS = 400;
  localparam int unsigned SCALAR_REPEATS = 20;
  localparam int unsigned REPORT_LIMIT = 10;

  localparam opcode_e LANE_OPS[9] = '{
      OP_ADD,
      OP_CLR,
      OP_XOR,
      OP_SET,
      OP_SMIN,
      OP_SMAX,
      OP_UMIN,
      OP_UMAX,
      OP_SWAP
  };
  localparam size_e ELEMENT_SIZES[5] = '{SZ_1, SZ_2, SZ_4, SZ_8, SZ_16};

  opcode_e opcode;
  size_e size;
  line_offset_t offset;
  line_data_t line;
  operand_t operand;
  line_data_t result;
  logic cas_fail;

  int unsigned checks;
  int unsigned errors;
  int unsigned test_errors;
  bit failed;

  fl_int_alu u_dut (
      .alu_opcode_i  (opcode),
      .alu_size_i    (size),
      .alu_offset_i  (offset),
      .alu_line_i    (line),
      .alu_operand_i (operand),
      .alu_result_o  (result),
      .alu_cas_fail_o(cas_fail)
  );

  // Stimulus helpers
  // Bytes lean towards the values where carries and signs change.
  function automatic logic [7:0] edge_byte();
    unique case ($urandom_range(
        0, 7
    ))
      0: return 8'h00;
      1: return 8'hFF;
      2: return 8'h7F;
      3: return 8'h80;
      4: return 8'h01;
      default: return 8'($urandom);
    endcase
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int b = 0; b < LINE_BYTES; b++) begin
      value[8*b+:8] = edge_byte();
    end
    return value;
  endfunction

  // Copies some elements of the line into the operand so that equal
  // values meet in min, max and add
  function automatic line_data_t echo_elements(line_data_t value, line_data_t source,
                                               int unsigned bytes);
    for (int unsigned element = 0; element < LINE_BYTES / bytes; element++) begin
      if ($urandom_range(0, 3) == 0) begin
        for (int unsigned i = 0; i < bytes; i++) begin
          value[8*(element*bytes+i)+:8] = source[8*(element*bytes+i)+:8];
        end
      end
    end
    return value;
  endfunction

  // Copies elements of the line into the operand above a random cut, so
  // compares are decided in the low bytes and carries run the whole element
  function automatic line_data_t near_elements(line_data_t value, line_data_t source,
                                               int unsigned bytes);
    for (int unsigned element = 0; element < LINE_BYTES / bytes; element++) begin
      int unsigned cut;
      cut = $urandom_range(0, bytes - 1);
      for (int unsigned i = cut; i < bytes; i++) begin
        value[8*(element*bytes+i)+:8] = source[8*(element*bytes+i)+:8];
      end
    end
    return value;
  endfunction

  // All-ones elements with a random low part, so an add carries far
  function automatic line_data_t carry_line(int unsigned bytes);
    line_data_t value;
    value = '1;
    for (int unsigned element = 0; element < LINE_BYTES / bytes; element++) begin
      int unsigned cut;
      cut = $urandom_range(0, bytes - 1);
      for (int unsigned i = 0; i < cut; i++) begin
        value[8*(element*bytes+i)+:8] = edge_byte();
      end
      if ($urandom_range(0, 3) == 0) begin
        value[8*(element*bytes+bytes-1)+:8] = 8'h7F;
      end
    end
    return value;
  endfunction

  function automatic byte_mask_t element_mask(int unsigned bytes);
    byte_mask_t mask;
    for (int unsigned element = 0; element < LINE_BYTES / bytes; element++) begin
      logic take;
      take = $urandom_range(0, 1) == 1;
      for (int unsigned i = 0; i < bytes; i++) begin
        mask[element*bytes+i] = take;
      end
    end
    return mask;
  endfunction

  function automatic byte_mask_t scalar_mask(int unsigned first, int unsigned bytes);
    byte_mask_t mask;
    mask = '0;
    for (int unsigned i = 0; i < bytes; i++) begin
      mask[first+i] = 1'b1;
    end
    return mask;
  endfunction

  // Apply one vector and compare with the model
  task automatic check_vector(string context_name);
    line_data_t expected;
    logic expected_fail;
    #1;
    alu(opcode, size, offset, line, operand, expected, expected_fail);
    checks++;
    if (result !== expected || cas_fail !== expected_fail) begin
      errors++;
      test_errors++;
      if (errors <= REPORT_LIMIT) begin
        $display("MISMATCH %s op=%s size=%0d offset=%0d", context_name, opcode.name(), size,
                 offset);
        $display("  line     %h", line);
        $display("  operand  %h", operand.data);
        $display("  mask     %h", operand.mask);
        $display("  result   %h fail %b", result, cas_fail);
        $display("  expected %h fail %b", expected, expected_fail);
      end
    end
  endtask

  task automatic finish_test(string name);
    failed = test_errors != 0;
    if (!failed) begin
      $display("TEST %s PASS %0d vectors", name, checks);
    end else begin
      $display("TEST %s FAIL %0d mismatches in %0d vectors", name, test_errors, checks);
    end
    checks = 0;
    test_errors = 0;
  endtask

  // Lane-wise ops with element masks
  task automatic test_lane_ops();
    foreach (LANE_OPS[o]) begin
      foreach (ELEMENT_SIZES[s]) begin
        int unsigned bytes;
        bytes = element_bytes(ELEMENT_SIZES[s]);
        for (int unsigned n = 0; n < LANE_VECTORS; n++) begin
          opcode = LANE_OPS[o];
          size = ELEMENT_SIZES[s];
          offset = '0;
          line = random_line();
          operand.data = echo_elements(random_line(), line, bytes);
          operand.mask = (n == 0) ? '1 : element_mask(bytes);
          check_vector("lane_ops");
        end
      end
    end
    finish_test("lane_ops");
  endtask

  // Byte masks that cut through elements
  task automatic test_byte_masks();
    foreach (LANE_OPS[o]) begin
      foreach (ELEMENT_SIZES[s]) begin
        for (int unsigned n = 0; n < LANE_VECTORS / 4; n++) begin
          opcode = LANE_OPS[o];
          size = ELEMENT_SIZES[s];
          offset = '0;
          line = random_line();
          operand.data = random_line();
          operand.mask = {$urandom, $urandom};
          check_vector("byte_masks");
        end
      end
    end
    finish_test("byte_masks");
  endtask

  // Scalars at every aligned offset
  task automatic test_scalars();
    foreach (LANE_OPS[o]) begin
      foreach (ELEMENT_SIZES[s]) begin
        int unsigned bytes;
        bytes = element_bytes(ELEMENT_SIZES[s]);
        for (int unsigned first = 0; first < LINE_BYTES; first += bytes) begin
          for (int unsigned n = 0; n < SCALAR_REPEATS; n++) begin
            opcode = LANE_OPS[o];
            size = ELEMENT_SIZES[s];
            offset = OFFSET_W'(first);
            line = random_line();
            operand.data = echo_elements(random_line(), line, bytes);
            operand.mask = scalar_mask(first, bytes);
            check_vector("scalars");
          end
        end
      end
    end
    finish_test("scalars");
  endtask

  // Long carries and compares decided in the lowest byte
  task automatic test_carry_chains();
    opcode_e chain_ops[5] = '{OP_ADD, OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX};
    foreach (chain_ops[o]) begin
      foreach (ELEMENT_SIZES[s]) begin
        int unsigned bytes;
        bytes = element_bytes(ELEMENT_SIZES[s]);
        for (int unsigned n = 0; n < LANE_VECTORS; n++) begin
          opcode = chain_ops[o];
          size   = ELEMENT_SIZES[s];
          offset = '0;
          line   = carry_line(bytes);
          if (opcode == OP_ADD) begin
            operand.data = carry_line(bytes) >> (8 * $urandom_range(0, bytes));
          end else begin
            operand.data = near_elements(random_line(), line, bytes);
          end
          operand.mask = element_mask(bytes);
          check_vector("carry_chains");
        end
      end
    end
    finish_test("carry_chains");
  endtask

  // Compare-and-swap success and failure
  task automatic test_cas();
    foreach (ELEMENT_SIZES[s]) begin
      int unsigned bytes;
      bytes = element_bytes(ELEMENT_SIZES[s]);
      for (int unsigned first = 0; first < LINE_BYTES; first += bytes) begin
        for (int unsigned n = 0; n < SCALAR_REPEATS; n++) begin
          opcode = OP_CAS;
          size = ELEMENT_SIZES[s];
          offset = OFFSET_W'(first);
          line = random_line();
          operand.data = random_line();
          operand.mask = scalar_mask(first, bytes);
          for (int unsigned i = 0; i < bytes; i++) begin
            operand.data[8*(first+i)+:8] = line[8*(first+i)+:8];
          end
          // Odd repeats fail on exactly one byte of the compare value
          if (n % 2 == 1) begin
            int unsigned victim;
            victim = first + $urandom_range(0, bytes - 1);
            operand.data[8*victim+:8] = operand.data[8*victim+:8] ^ 8'(1 << $urandom_range(0, 7));
          end
          check_vector("cas");
          if (cas_fail !== (n % 2 == 1)) begin
            errors++;
            test_errors++;
            $display("MISMATCH cas outcome size=%0d offset=%0d fail=%b", size, offset, cas_fail);
          end
        end
      end
    end
    finish_test("cas");
  endtask

  // Opcodes the ALU does not execute pass the line through
  task automatic test_pass_through();
    opcode_e others[6] = '{OP_READ, OP_FADD, OP_FMIN, OP_DRAIN, OP_BAR_INIT, OP_MON_ARM};
    foreach (others[o]) begin
      for (int unsigned n = 0; n < 20; n++) begin
        opcode = others[o];
        size = ELEMENT_SIZES[$urandom_range(0, 4)];
        offset = OFFSET_W'($urandom);
        line = random_line();
        operand.data = random_line();
        operand.mask = {$urandom, $urandom};
        check_vector("pass_through");
      end
    end
    finish_test("pass_through");
  endtask

  // Everything at random
  task automatic test_random();
    opcode_e all_ops[10] = '{
        OP_ADD,
        OP_CLR,
        OP_XOR,
        OP_SET,
        OP_SMIN,
        OP_SMAX,
        OP_UMIN,
        OP_UMAX,
        OP_SWAP,
        OP_CAS
    };
    for (int unsigned n = 0; n < RANDOM_VECTORS; n++) begin
      int unsigned bytes;
      opcode = all_ops[$urandom_range(0, 9)];
      size   = ELEMENT_SIZES[$urandom_range(0, 4)];
      bytes  = element_bytes(size);
      offset = OFFSET_W'($urandom_range(0, LINE_BYTES / bytes - 1) * bytes);
      line   = ($urandom_range(0, 1) == 1) ? random_line() : carry_line(bytes);
      unique case ($urandom_range(
          0, 2
      ))
        0: operand.data = echo_elements(random_line(), line, bytes);
        1: operand.data = near_elements(random_line(), line, bytes);
        default: operand.data = carry_line(bytes) >> (8 * $urandom_range(0, bytes));
      endcase
      if (opcode == OP_CAS && $urandom_range(0, 1) == 1) begin
        for (int unsigned i = 0; i < bytes; i++) begin
          operand.data[8*(int'(offset)+i)+:8] = line[8*(int'(offset)+i)+:8];
        end
      end
      unique case ($urandom_range(
          0, 2
      ))
        0: operand.mask = scalar_mask(int'(offset), bytes);
        1: operand.mask = element_mask(bytes);
        default: operand.mask = {$urandom, $urandom};
      endcase
      check_vector("random");
    end
    finish_test("random");
  endtask

  task automatic run_test(string name);
    checks = 0;
    test_errors = 0;
    case (name)
      "lane_ops": test_lane_ops();
      "byte_masks": test_byte_masks();
      "scalars": test_scalars();
      "carry_chains": test_carry_chains();
      "cas": test_cas();
      "pass_through": test_pass_through();
      "random": test_random();
      default: $fatal(1, "no test %s", name);
    endcase
  endtask

  // Test selection
  `include "dv/unit/common/fl_unit_run.svh"

  initial begin
    string tests[$];

    tests = '{"lane_ops", "byte_masks", "scalars", "carry_chains", "cas", "pass_through", "random"};
    errors = 0;
    run_selected(tests);
  end

endmodule
