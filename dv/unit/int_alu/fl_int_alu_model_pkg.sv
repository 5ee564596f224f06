// Reference model of the integer ALU, one element at a time
package fl_int_alu_model_pkg;
  import fl_pkg::*;

  localparam int unsigned CAS_SWAP_DISTANCE = 16;

  function automatic int unsigned element_bytes(size_e size);
    return (size > SZ_16) ? 16 : (1 << size);
  endfunction

  // Integer results over one element held in the low bytes of a 128-bit word
  function automatic logic [127:0] element_result(opcode_e opcode, int unsigned bytes,
                                                  logic [127:0] old_value, logic [127:0] operand);
    logic [127:0] result;
    logic signed [127:0] old_signed;
    logic signed [127:0] operand_signed;
    int unsigned spare_bits;

    // Signed compares use the values shifted up to bit 127
    spare_bits = 128 - 8 * bytes;
    old_signed = $signed(old_value << spare_bits);
    operand_signed = $signed(operand << spare_bits);

    unique case (opcode)
      OP_ADD:  result = old_value + operand;
      OP_CLR:  result = old_value & ~operand;
      OP_XOR:  result = old_value ^ operand;
      OP_SET:  result = old_value | operand;
      OP_SMIN: result = (operand_signed < old_signed) ? operand : old_value;
      OP_SMAX: result = (operand_signed > old_signed) ? operand : old_value;
      OP_UMIN: result = (operand < old_value) ? operand : old_value;
      OP_UMAX: result = (operand > old_value) ? operand : old_value;
      OP_SWAP: result = operand;
      default: result = old_value;
    endcase
    return result;
  endfunction

  function automatic void alu(input opcode_e opcode, input size_e size, input line_offset_t offset,
                              input line_data_t line, input operand_t operand,
                              output line_data_t result, output logic cas_fail);
    int unsigned bytes;
    bytes = element_bytes(size);
    result = line;
    cas_fail = 1'b0;

    if (opcode == OP_CAS) begin
      int unsigned first;
      bit equal;
      first = (int'(offset) / bytes) * bytes;
      equal = 1'b1;
      for (int unsigned i = 0; i < bytes; i++) begin
        if (line[8*(first+i)+:8] != operand.data[8*(first+i)+:8]) begin
          equal = 1'b0;
        end
      end
      if (equal) begin
        for (int unsigned i = 0; i < bytes; i++) begin
          result[8*(first+i)+:8] = operand.data[8*((first+i+CAS_SWAP_DISTANCE)%LINE_BYTES)+:8];
        end
      end
      cas_fail = !equal;
      return;
    end

    if (!is_int_op(opcode)) begin
      return;
    end

    for (int unsigned element = 0; element < LINE_BYTES / bytes; element++) begin
      logic [127:0] old_value;
      logic [127:0] operand_value;
      logic [127:0] new_value;
      old_value = '0;
      operand_value = '0;
      for (int unsigned i = 0; i < bytes; i++) begin
        old_value[8*i+:8] = line[8*(element*bytes+i)+:8];
        operand_value[8*i+:8] = operand.data[8*(element*bytes+i)+:8];
      end
      new_value = element_result(opcode, bytes, old_value, operand_value);
      for (int unsigned i = 0; i < bytes; i++) begin
        if (operand.mask[element*bytes+i]) begin
          result[8*(element*bytes+i)+:8] = new_value[8*i+:8];
        end
      end
    end
  endfunction

endpackage
