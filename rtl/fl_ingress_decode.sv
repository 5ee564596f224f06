// Request checks and operand placement for the header at the ingress FIFO
// head. A request that passes is turned into a tracker allocation with its
// operand moved to the line position of its target bytes.
module fl_ingress_decode
  import fl_pkg::*;
#(
    parameter bit HAS_FP = 1'b1
) (
    input req_flit_t req_i,
    input dat_flit_t first_beat_i,
    input dat_flit_t second_beat_i,
    output logic [1:0] beats_o,
    output logic unsupported_o,
    output logic poisoned_o,
    output alloc_t alloc_o
);

  localparam int unsigned MAX_ELEM_SIZE = 4;

  // Accumulate mode comes with the FP lanes, so variant I refuses acc = 1 and DRAIN
  localparam bit ACC_MODE_BUILT = HAS_FP;

  function automatic byte_mask_t size_bytes(size_e size);
    byte_mask_t mask;
    unique case (size)
      SZ_1: mask = 64'h1;
      SZ_2: mask = 64'h3;
      SZ_4: mask = 64'hF;
      SZ_8: mask = 64'hFF;
      SZ_16: mask = 64'hFFFF;
      SZ_32: mask = 64'hFFFF_FFFF;
      SZ_64: mask = '1;
      default: mask = '0;
    endcase
    return mask;
  endfunction

  function automatic size_e format_size(fp_fmt_e fmt);
    unique case (fmt)
      FMT_FP64: return SZ_8;
      FMT_FP32: return SZ_4;
      default:  return SZ_2;
    endcase
  endfunction

  function automatic line_data_t expand_bytes(byte_mask_t mask);
    line_data_t bits;
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      bits[8*b+:8] = {8{mask[b]}};
    end
    return bits;
  endfunction

  // Rotate toward higher byte addresses, in log2 steps
  function automatic line_data_t rotate_data(line_data_t data, line_offset_t offset);
    line_data_t result;
    result = data;
    for (int unsigned s = 0; s < OFFSET_W; s++) begin
      if (offset[s]) begin
        result = (result << (8 * (2 ** s))) | (result >> (LINE_W - 8 * (2 ** s)));
      end
    end
    return result;
  endfunction

  function automatic byte_mask_t rotate_mask(byte_mask_t mask, line_offset_t offset);
    byte_mask_t result;
    result = mask;
    for (int unsigned s = 0; s < OFFSET_W; s++) begin
      if (offset[s]) begin
        result = (result << (2 ** s)) | (result >> (LINE_BYTES - 2 ** s));
      end
    end
    return result;
  endfunction

  line_offset_t offset;
  byte_mask_t scalar_bytes;
  line_offset_t align_bits;
  byte_mask_t operand_bytes;
  line_data_t scalar_image;
  logic aligned;
  logic int_op;
  logic fp_op;
  logic read_op;
  logic no_operand;
  logic scalar_size_ok;
  logic mask_uniform;
  logic shape_ok;
  logic int_ok;
  logic fp_ok;
  logic acc_ok;
  logic read_ok;
  logic drain_ok;
  logic barrier_ok;
  logic monitor_ok;
  // Only the participant count of a BAR_INIT argument is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  bar_init_arg_t init_arg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign offset = req_i.addr[OFFSET_W-1:0];
  assign scalar_bytes = size_bytes(req_i.size);
  assign align_bits = OFFSET_W'((7'd1 << req_i.size) - 7'd1);
  assign aligned = ((offset & align_bits) == '0) && (scalar_bytes != '0);
  assign int_op = is_int_op(req_i.opcode);
  assign fp_op = is_fp_op(req_i.opcode);
  assign read_op = (req_i.opcode == OP_READ);
  assign no_operand = (req_i.opcode == OP_DRAIN) || is_sync_op(req_i.opcode);
  assign scalar_size_ok = (req_i.size <= SZ_16);

  // Element mask uniformity
  always_comb begin
    mask_uniform = (req_i.mask != '0);
    for (int unsigned s = 1; s <= MAX_ELEM_SIZE; s++) begin
      if (req_i.size == size_e'(s)) begin
        for (int unsigned b = 0; b < LINE_BYTES; b++) begin
          if (req_i.mask[b] != req_i.mask[(b>>s)<<s]) begin
            mask_uniform = 1'b0;
          end
        end
      end
    end
  end

  // Format checks
  always_comb begin
    shape_ok = 1'b0;
    if (scalar_size_ok) begin
      if (req_i.vec) begin
        shape_ok = (offset == '0) && mask_uniform && (req_i.opcode != OP_CAS);
      end else begin
        shape_ok = aligned;
      end
    end
  end

  assign int_ok = int_op && !req_i.acc && shape_ok;
  assign fp_ok = HAS_FP && fp_op && shape_ok && (req_i.size == format_size(
      req_i.fmt
  )) && (req_i.rm <= RM_RMM) && (!req_i.acc || acc_ok);
  assign acc_ok = ACC_MODE_BUILT && (req_i.opcode == OP_FADD) && !req_i.fetch &&
      (req_i.fmt != FMT_FP64);
  assign read_ok = read_op && !req_i.acc && !req_i.vec && aligned;
  assign drain_ok = ACC_MODE_BUILT && HAS_FP && (req_i.opcode == OP_DRAIN) && !req_i.acc;

  assign init_arg = req_i.arg;
  assign barrier_ok = !req_i.acc && ((req_i.opcode == OP_BAR_ARRIVE) ||
      ((req_i.opcode == OP_BAR_INIT) && (init_arg.participants != '0) &&
       (ARG_W'(init_arg.participants) <= ARG_W'(MAX_PARTICIPANTS))));
  assign monitor_ok = !req_i.acc && is_monitor_op(req_i.opcode);

  assign unsupported_o = !(int_ok || fp_ok || read_ok || drain_ok || barrier_ok || monitor_ok);

  // Operand beats and poison
  assign beats_o = req_beats(req_i);
  assign poisoned_o = ((beats_o != 2'd0) && (first_beat_i.poison != '0)) ||
                      ((beats_o == 2'd2) && (second_beat_i.poison != '0));

  // Scalar operand and the swap value of compare-and-swap
  assign operand_bytes = (req_i.opcode == OP_CAS) ? (scalar_bytes | (scalar_bytes << 16)) :
                                                    scalar_bytes;
  assign scalar_image = {{BEAT_W{1'b0}}, first_beat_i.data} & expand_bytes(operand_bytes);

  // Allocation
  always_comb begin
    alloc_o = '0;
    alloc_o.desc.opcode = req_i.opcode;
    alloc_o.desc.fetch = req_i.fetch;
    alloc_o.desc.vec = req_i.vec;
    alloc_o.desc.size = req_i.size;
    alloc_o.desc.fmt = req_i.fmt;
    alloc_o.desc.rm = req_i.rm;
    alloc_o.desc.acc = req_i.acc;
    alloc_o.desc.ordered = req_i.ordered;
    alloc_o.desc.rid = req_i.rid;
    alloc_o.desc.txn = req_i.txn;
    alloc_o.desc.line = req_i.addr[PADDR_W-1:OFFSET_W];
    alloc_o.desc.offset = offset;
    alloc_o.arg = is_barrier_op(req_i.opcode) ? req_i.arg : '0;

    // Barrier requests have no line, and their errors are logged with line 0
    if (is_barrier_op(req_i.opcode)) begin
      alloc_o.desc.line = '0;
    end

    // DRAIN, barrier and monitor requests ignore these fields. We clear them
    // and give the request byte 0 as a nominal target, because a size of 7 or
    // an empty lane mask would otherwise leave it with no bytes at all.
    if (no_operand) begin
      alloc_o.desc.fetch = 1'b0;
      alloc_o.desc.vec = 1'b0;
      alloc_o.desc.size = SZ_1;
      alloc_o.desc.fmt = FMT_FP64;
      alloc_o.desc.rm = RM_RNE;
      alloc_o.desc.offset = '0;
      alloc_o.operand.mask = byte_mask_t'(1);
    end else if (read_op) begin
      alloc_o.operand.mask = rotate_mask(scalar_bytes, offset);
    end else if (req_i.vec) begin
      alloc_o.operand.data = {second_beat_i.data, first_beat_i.data};
      alloc_o.operand.mask = req_i.mask;
    end else begin
      alloc_o.operand.data = rotate_data(scalar_image, offset);
      alloc_o.operand.mask = rotate_mask(scalar_bytes, offset);
    end
  end

endmodule
