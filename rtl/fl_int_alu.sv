// Lane-wise integer ALU on one 64-byte line, purely combinational. Every
// element size shares one 512-bit adder whose carries are cut at element
// boundaries, and min and max reuse it as a subtractor for the compare.
// Bytes outside the mask keep the line value. Compare-and-swap works on the
// scalar at the offset and takes its swap value 16 bytes higher in the line.
module fl_int_alu
  import fl_pkg::*;
(
    input opcode_e alu_opcode_i,
    input size_e alu_size_i,
    input line_offset_t alu_offset_i,
    input line_data_t alu_line_i,
    input operand_t alu_operand_i,
    output line_data_t alu_result_o,
    output logic alu_cas_fail_o
);

  localparam int unsigned PREFIX_LEVELS = 4;
  localparam int unsigned CAS_SWAP_SHIFT = 16;

  size_e elem_size;
  logic [LINE_BYTES-1:0] elem_first;
  logic [LINE_BYTES-1:0] cas_region;

  logic op_add;
  logic op_clr;
  logic op_xor;
  logic op_set;
  logic op_minmax;
  logic op_signed;
  logic op_max;
  logic op_swap;
  logic op_cas;

  line_data_t addend;
  logic [LINE_BYTES-1:0][7:0] byte_sum0;
  logic [LINE_BYTES-1:0][7:0] byte_sum1;
  logic [LINE_BYTES-1:0] byte_gen;
  logic [LINE_BYTES-1:0] byte_prop;
  logic [LINE_BYTES-1:0] carry_out;
  logic [LINE_BYTES-1:0] carry_in;
  logic [LINE_BYTES-1:0] less_at_byte;
  logic [LINE_BYTES-1:0] less_elem;

  logic [LINE_BYTES-1:0] cas_byte_equal;
  logic cas_equal;
  line_data_t cas_swap_value;

  // Element geometry
  // Sizes above 16 bytes are not integer element sizes. We treat them as
  // 16 so that the carry chain never needs more than four prefix levels.
  assign elem_size = (alu_size_i > SZ_16) ? SZ_16 : alu_size_i;

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      unique case (elem_size)
        SZ_1:    elem_first[b] = 1'b1;
        SZ_2:    elem_first[b] = (b % 2) == 0;
        SZ_4:    elem_first[b] = (b % 4) == 0;
        SZ_8:    elem_first[b] = (b % 8) == 0;
        default: elem_first[b] = (b % 16) == 0;
      endcase
    end
  end

  // Opcode decode
  always_comb begin
    op_add = 1'b0;
    op_clr = 1'b0;
    op_xor = 1'b0;
    op_set = 1'b0;
    op_minmax = 1'b0;
    op_signed = 1'b0;
    op_max = 1'b0;
    op_swap = 1'b0;
    op_cas = 1'b0;
    unique case (alu_opcode_i)
      OP_ADD:  op_add = 1'b1;
      OP_CLR:  op_clr = 1'b1;
      OP_XOR:  op_xor = 1'b1;
      OP_SET:  op_set = 1'b1;
      OP_SMIN: begin
        op_minmax = 1'b1;
        op_signed = 1'b1;
      end
      OP_SMAX: begin
        op_minmax = 1'b1;
        op_signed = 1'b1;
        op_max = 1'b1;
      end
      OP_UMIN: op_minmax = 1'b1;
      OP_UMAX: begin
        op_minmax = 1'b1;
        op_max = 1'b1;
      end
      OP_SWAP: op_swap = 1'b1;
      OP_CAS:  op_cas = 1'b1;
      default: ;
    endcase
  end

  // Byte adders
  // Each byte is added for both carry-in values, so the segmented prefix
  // below only has to pick one sum per byte.
  assign addend = op_minmax ? ~alu_operand_i.data : alu_operand_i.data;

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      logic [8:0] sum0;
      logic [8:0] sum1;
      sum0 = {1'b0, alu_line_i[8*b+:8]} + {1'b0, addend[8*b+:8]};
      sum1 = {1'b0, alu_line_i[8*b+:8]} + {1'b0, addend[8*b+:8]} + 9'd1;
      byte_sum0[b] = sum0[7:0];
      byte_sum1[b] = sum1[7:0];
      byte_gen[b] = sum0[8];
      byte_prop[b] = sum1[8];
    end
  end

  // Segmented carry prefix
  // The first byte of an element absorbs the element carry-in (1 for the
  // compare subtraction) and blocks carries from below.
  always_comb begin
    logic [LINE_BYTES-1:0] gen;
    logic [LINE_BYTES-1:0] prop;
    logic [LINE_BYTES-1:0] gen_next;
    logic [LINE_BYTES-1:0] prop_next;
    gen  = byte_gen | (elem_first & {LINE_BYTES{op_minmax}} & byte_prop);
    prop = byte_prop & ~elem_first;
    for (int level = 0; level < PREFIX_LEVELS; level++) begin
      gen_next  = gen;
      prop_next = prop;
      for (int b = (1 << level); b < LINE_BYTES; b++) begin
        gen_next[b]  = gen[b] | (prop[b] & gen[b-(1<<level)]);
        prop_next[b] = prop[b] & prop[b-(1<<level)];
      end
      gen  = gen_next;
      prop = prop_next;
    end
    carry_out = gen;
  end

  always_comb begin
    carry_in[0] = op_minmax;
    for (int b = 1; b < LINE_BYTES; b++) begin
      carry_in[b] = elem_first[b] ? op_minmax : carry_out[b-1];
    end
  end

  // Compare result per element
  // The carry out of the top byte of line minus operand is set when the
  // line is not below the operand. Signed compares only differ when the
  // two sign bits differ.
  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      logic line_sign;
      logic operand_sign;
      line_sign = alu_line_i[8*b+7];
      operand_sign = alu_operand_i.data[8*b+7];
      if (op_signed && (line_sign != operand_sign)) begin
        less_at_byte[b] = line_sign;
      end else begin
        less_at_byte[b] = ~carry_out[b];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      unique case (elem_size)
        SZ_1:    less_elem[b] = less_at_byte[b];
        SZ_2:    less_elem[b] = less_at_byte[b|1];
        SZ_4:    less_elem[b] = less_at_byte[b|3];
        SZ_8:    less_elem[b] = less_at_byte[b|7];
        default: less_elem[b] = less_at_byte[b|15];
      endcase
    end
  end

  // Compare-and-swap
  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      unique case (elem_size)
        SZ_1:    cas_region[b] = OFFSET_W'(b) == alu_offset_i;
        SZ_2:    cas_region[b] = OFFSET_W'(b >> 1) == (alu_offset_i >> 1);
        SZ_4:    cas_region[b] = OFFSET_W'(b >> 2) == (alu_offset_i >> 2);
        SZ_8:    cas_region[b] = OFFSET_W'(b >> 3) == (alu_offset_i >> 3);
        default: cas_region[b] = OFFSET_W'(b >> 4) == (alu_offset_i >> 4);
      endcase
      cas_byte_equal[b] = alu_line_i[8*b+:8] == alu_operand_i.data[8*b+:8];
    end
  end

  assign cas_equal = &(cas_byte_equal | ~cas_region);
  assign cas_swap_value = {
    alu_operand_i.data[8*CAS_SWAP_SHIFT-1:0], alu_operand_i.data[LINE_W-1:8*CAS_SWAP_SHIFT]
  };
  assign alu_cas_fail_o = op_cas && !cas_equal;

  // Result select
  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      logic [7:0] line_byte;
      logic [7:0] operand_byte;
      logic [7:0] new_byte;
      logic take_operand;
      line_byte = alu_line_i[8*b+:8];
      operand_byte = alu_operand_i.data[8*b+:8];
      take_operand = op_max ? less_elem[b] : ~less_elem[b];

      new_byte = line_byte;
      if (op_add) begin
        new_byte = carry_in[b] ? byte_sum1[b] : byte_sum0[b];
      end
      if (op_clr) begin
        new_byte = line_byte & ~operand_byte;
      end
      if (op_xor) begin
        new_byte = line_byte ^ operand_byte;
      end
      if (op_set) begin
        new_byte = line_byte | operand_byte;
      end
      if (op_minmax && take_operand) begin
        new_byte = operand_byte;
      end
      if (op_swap) begin
        new_byte = operand_byte;
      end

      if (op_cas) begin
        alu_result_o[8*b+:8] = (cas_region[b] && cas_equal) ? cas_swap_value[8*b+:8] : line_byte;
      end else begin
        alu_result_o[8*b+:8] = alu_operand_i.mask[b] ? new_byte : line_byte;
      end
    end
  end

endmodule
