// Proof harness: two requests that differ only in fields their opcode ignores
module fl_ingress_fields_fv
  import fl_pkg::*;
(
    input req_flit_t req_a_i,
    input req_flit_t req_b_i,
    input dat_flit_t first_a_i,
    input dat_flit_t second_a_i,
    input dat_flit_t first_b_i,
    input dat_flit_t second_b_i
);

  logic line_same;
  logic used_same;

  // Fields every opcode uses, and those of each group
  always_comb begin
    line_same = (req_a_i.addr[PADDR_W-1:OFFSET_W] == req_b_i.addr[PADDR_W-1:OFFSET_W]);
    used_same = 1'b0;
    unique case (req_a_i.opcode)
      OP_READ: used_same = line_same && (req_a_i.addr == req_b_i.addr) &&
                           (req_a_i.vec == req_b_i.vec) && (req_a_i.size == req_b_i.size);
      OP_DRAIN, OP_MON_ARM, OP_MON_DISARM: used_same = line_same;
      OP_BAR_INIT, OP_BAR_ARRIVE: used_same = (req_a_i.arg == req_b_i.arg);
      default: used_same = 1'b0;
    endcase

    assume (req_a_i.opcode == req_b_i.opcode);
    assume (req_a_i.acc == req_b_i.acc);
    assume (req_a_i.ordered == req_b_i.ordered);
    assume (req_a_i.rid == req_b_i.rid);
    assume (req_a_i.txn == req_b_i.txn);
    assume (used_same);
  end

  for (genvar variant = 0; variant < 2; variant++) begin : g_variant
    logic [1:0] beats_a;
    logic [1:0] beats_b;
    logic unsupported_a;
    logic unsupported_b;
    logic poisoned_a;
    logic poisoned_b;
    alloc_t alloc_a;
    alloc_t alloc_b;
    alloc_t kept_a;
    alloc_t kept_b;

    fl_ingress_decode #(
        .HAS_FP(variant == 0)
    ) u_decode_a (
        .req_i        (req_a_i),
        .first_beat_i (first_a_i),
        .second_beat_i(second_a_i),
        .beats_o      (beats_a),
        .unsupported_o(unsupported_a),
        .poisoned_o   (poisoned_a),
        .alloc_o      (alloc_a)
    );

    fl_ingress_decode #(
        .HAS_FP(variant == 0)
    ) u_decode_b (
        .req_i        (req_b_i),
        .first_beat_i (first_b_i),
        .second_beat_i(second_b_i),
        .beats_o      (beats_b),
        .unsupported_o(unsupported_b),
        .poisoned_o   (poisoned_b),
        .alloc_o      (alloc_b)
    );

    // A READ keeps its fetch, format and rounding bits, which reach only the
    // FP lanes and the fetch data select, and neither acts on a READ
    always_comb begin
      kept_a = alloc_a;
      kept_b = alloc_b;
      if (req_a_i.opcode == OP_READ) begin
        kept_a.desc.fetch = 1'b0;
        kept_a.desc.fmt = FMT_FP64;
        kept_a.desc.rm = RM_RNE;
        kept_b.desc.fetch = 1'b0;
        kept_b.desc.fmt = FMT_FP64;
        kept_b.desc.rm = RM_RNE;
      end
    end

    always_comb begin
      fields_no_beats : assert ((beats_a == 2'd0) && !poisoned_a);
      fields_same_verdict : assert (unsupported_a == unsupported_b);
      fields_same_alloc : assert (unsupported_a || (kept_a == kept_b));
      fields_bytes : assert (unsupported_a || (alloc_a.operand.mask != '0));
    end
  end

endmodule
