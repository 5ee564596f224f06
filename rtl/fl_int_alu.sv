module fl_int_alu
  import fl_pkg::*;
(
  input  opcode_e alu_opcode_i,
  input  size_e alu_size_i,
  input  line_offset_t alu_offset_i,
  input  line_data_t alu_line_i,
  input  operand_t alu_operand_i,
  output line_data_t alu_result_o,
  output logic alu_cas_fail_o
);
endmodule
