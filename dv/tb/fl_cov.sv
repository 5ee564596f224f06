// Test plan cover points seen at the ports of fl_amo
module fl_cov
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      fab_req_valid_i,
    input req_flit_t fab_req_flit_i,
    input logic      fab_dat_valid_i,
    input dat_flit_t fab_dat_flit_i,
    input logic      fab_rsp_valid_o,
    input rsp_flit_t fab_rsp_flit_o,
    input logic      fab_snp_valid_o,
    input snp_flit_t fab_snp_flit_o,

    input logic    home_b_valid_i,
    input home_b_t home_b_i,
    input logic    home_b_ready_o,
    input logic    home_c_valid_o,
    input home_c_t home_c_o,
    input logic    home_c_ready_i,
    input logic    home_d_valid_i,
    input home_d_t home_d_i,
    input logic    home_d_ready_o,

    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic        apb_pwrite_i,
    input logic [11:0] apb_paddr_i,
    input logic [31:0] apb_pwdata_i,
    input logic [ 3:0] apb_pstrb_i,

    input logic [TRK_W:0] trk_ing_free_count
);

  typedef enum int unsigned {
    END_READ,
    END_DRAIN,
    END_RECALL,
    END_EVICT,
    END_FORMAT,
    END_ROUNDING,
    END_INT_OP,
    END_FP_OP,
    END_NINTH_LINE,
    END_COUNT
  } acc_end_e;

  typedef struct packed {
    req_flit_t flit;
    logic [3:0] ftz;
    logic operand_poison;
  } open_req_t;

  typedef struct packed {
    fp_fmt_e fmt;
    round_mode_e rm;
  } acc_key_t;

  localparam int unsigned NUM_ACC_LINES = 8;

  // Testbench records, keyed by requester and transaction
  open_req_t open_q[int unsigned];
  acc_key_t acc_line_q[line_addr_t];
  longint acc_use_q[line_addr_t];
  longint acc_use_count;
  int unsigned line_open_q[line_addr_t];
  req_id_t line_first_rid_q[line_addr_t];
  int unsigned beats_waiting_q[$];
  logic beat_poison_q[$];
  logic [3:0] ftz_q;

  // One-cycle events read by the cover properties
  logic comp_ok;
  open_req_t comp_req;
  logic comp_poison_operand;
  logic comp_poison_line;
  logic [END_COUNT-1:0] acc_end;
  logic retry_pinned;
  logic grant_on_credit;
  logic grant_on_comp;
  logic broadcast_wake;
  logic grant_poison;

  function automatic int unsigned req_key(req_id_t rid, txn_id_t txn);
    return 32'({rid, txn});
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q.delete();
      acc_line_q.delete();
      acc_use_q.delete();
      acc_use_count = 0;
      line_open_q.delete();
      line_first_rid_q.delete();
      beats_waiting_q.delete();
      beat_poison_q.delete();
      ftz_q <= '0;
      comp_ok <= 1'b0;
      comp_req <= '0;
      comp_poison_operand <= 1'b0;
      comp_poison_line <= 1'b0;
      acc_end <= '0;
      retry_pinned <= 1'b0;
      grant_on_credit <= 1'b0;
      grant_on_comp <= 1'b0;
      broadcast_wake <= 1'b0;
      grant_poison <= 1'b0;
    end else begin
      automatic logic [END_COUNT-1:0] ended = '0;
      automatic logic ok = 1'b0;
      automatic logic poison_operand = 1'b0;
      automatic logic poison_line = 1'b0;
      automatic logic pinned = 1'b0;
      automatic open_req_t done = '0;

      // FTZ as written over APB
      if (apb_psel_i && apb_penable_i && apb_pwrite_i && (apb_paddr_i == REG_FTZ) &&
          (apb_pstrb_i == 4'hF)) begin
        ftz_q <= apb_pwdata_i[3:0];
      end

      // Headers and operand beats, matched in header order
      if (fab_req_valid_i) begin
        automatic line_addr_t line = fab_req_flit_i.addr[PADDR_W-1:OFFSET_W];
        open_q[req_key(fab_req_flit_i.rid, fab_req_flit_i.txn)] = '{
            flit: fab_req_flit_i,
            ftz: ftz_q,
            operand_poison: 1'b0
        };
        if (!line_open_q.exists(line) || line_open_q[line] == 0) begin
          line_open_q[line] = 0;
          line_first_rid_q[line] = fab_req_flit_i.rid;
        end
        line_open_q[line]++;
        for (int beat = 0; beat < int'(req_beats(fab_req_flit_i)); beat++) begin
          beats_waiting_q.push_back(req_key(fab_req_flit_i.rid, fab_req_flit_i.txn));
        end
      end
      if (fab_dat_valid_i) beat_poison_q.push_back(fab_dat_flit_i.poison != '0);
      while (beats_waiting_q.size() != 0 && beat_poison_q.size() != 0) begin
        automatic int unsigned key = beats_waiting_q.pop_front();
        automatic logic poisoned = beat_poison_q.pop_front();
        if (poisoned && open_q.exists(key)) open_q[key].operand_poison = 1'b1;
      end

      // Responses
      if (fab_rsp_valid_o && fab_rsp_flit_o.kind != RSP_CREDIT &&
          open_q.exists(req_key(fab_rsp_flit_o.rid, fab_rsp_flit_o.txn))) begin
        automatic int unsigned key = req_key(fab_rsp_flit_o.rid, fab_rsp_flit_o.txn);
        automatic open_req_t entry = open_q[key];
        automatic line_addr_t line = entry.flit.addr[PADDR_W-1:OFFSET_W];
        open_q.delete(key);
        if (line_open_q.exists(line)) begin
          if (line_open_q[line] > 1) line_open_q[line]--;
          else line_open_q.delete(line);
        end

        if (fab_rsp_flit_o.kind == RSP_RETRY) begin
          foreach (line_open_q[hot]) begin
            if (line_open_q[hot] >= NUM_TRK && line_first_rid_q[hot] != fab_rsp_flit_o.rid &&
                trk_ing_free_count == '0) begin
              pinned = 1'b1;
            end
          end
        end else begin
          done = entry;
          ok = fab_rsp_flit_o.status inside {ST_OK, ST_CAS_FAIL};
          poison_operand = (fab_rsp_flit_o.status == ST_ERR_POISON) && entry.operand_poison;
          poison_line = (fab_rsp_flit_o.status == ST_ERR_POISON) && !entry.operand_poison;

          // Accumulate lines as the completions show them
          if (acc_line_q.exists(line)) begin
            if (entry.flit.opcode == OP_FADD && entry.flit.acc && !entry.flit.fetch) begin
              if (ok && acc_line_q[line].fmt != entry.flit.fmt) ended[END_FORMAT] = 1'b1;
              else if (ok && acc_line_q[line].rm != entry.flit.rm) ended[END_ROUNDING] = 1'b1;
            end else if (entry.flit.opcode == OP_READ) begin
              ended[END_READ] = 1'b1;
            end else if (entry.flit.opcode == OP_DRAIN) begin
              ended[END_DRAIN] = 1'b1;
              acc_line_q.delete(line);
            end else if (is_int_op(entry.flit.opcode)) begin
              ended[END_INT_OP] = 1'b1;
              acc_line_q.delete(line);
            end else if (is_fp_op(entry.flit.opcode)) begin
              ended[END_FP_OP] = 1'b1;
              acc_line_q.delete(line);
            end
          end
          if (ok && entry.flit.opcode == OP_FADD && entry.flit.acc && !entry.flit.fetch) begin
            // The least recently used accumulate line leaves the mode
            if (!acc_line_q.exists(line) && acc_line_q.size() >= NUM_ACC_LINES) begin
              automatic line_addr_t victim = line;
              automatic longint oldest = acc_use_count;
              foreach (acc_use_q[other]) begin
                if (acc_line_q.exists(other) && acc_use_q[other] < oldest) begin
                  oldest = acc_use_q[other];
                  victim = other;
                end
              end
              ended[END_NINTH_LINE] = 1'b1;
              acc_line_q.delete(victim);
            end
            acc_line_q[line] = '{fmt: entry.flit.fmt, rm: entry.flit.rm};
            acc_use_q[line] = acc_use_count++;
          end
        end
      end

      // Recalls and evictions of accumulate lines
      if (home_b_valid_i && home_b_ready_o && home_b_i.kind == HB_RECALL &&
          acc_line_q.exists(home_b_i.line)) begin
        ended[END_RECALL] = 1'b1;
        acc_line_q.delete(home_b_i.line);
      end
      if (home_c_valid_o && home_c_ready_i &&
          home_c_o.kind inside {HC_WB_DIRTY, HC_EVICT_CLEAN} && acc_line_q.exists(home_c_o.line)) begin
        ended[END_EVICT] = 1'b1;
        acc_line_q.delete(home_c_o.line);
      end

      comp_ok <= ok;
      comp_req <= done;
      comp_poison_operand <= poison_operand;
      comp_poison_line <= poison_line;
      acc_end <= ended;
      retry_pinned <= pinned;
      grant_on_credit <= fab_rsp_valid_o && fab_rsp_flit_o.credit_grant &&
                         fab_rsp_flit_o.kind == RSP_CREDIT;
      grant_on_comp <= fab_rsp_valid_o && fab_rsp_flit_o.credit_grant &&
                       fab_rsp_flit_o.kind != RSP_CREDIT;
      broadcast_wake <= fab_snp_valid_o && fab_snp_flit_o.kind == WAKE_BROADCAST;
      grant_poison <= home_d_valid_i && home_d_ready_o && !home_d_i.err &&
                      home_d_i.poison != '0;
    end
  end

  // The event flops start random until the first edge in reset, so every point waits for
  // rst_ni.

  // Opcodes in each form, size and shape
  covergroup cg_op_shape @(posedge clk_i);
    scalar_int: coverpoint comp_req.flit.opcode iff (rst_ni && comp_ok && !comp_req.flit.vec) {
      bins add = {OP_ADD}; bins clr = {OP_CLR}; bins xor_op = {OP_XOR}; bins set = {OP_SET};
      bins smin = {OP_SMIN}; bins smax = {OP_SMAX}; bins umin = {OP_UMIN}; bins umax = {OP_UMAX};
      bins swap = {OP_SWAP}; bins cas = {OP_CAS};
    }
    lane_int: coverpoint comp_req.flit.opcode iff (rst_ni && comp_ok && comp_req.flit.vec) {
      bins add = {OP_ADD}; bins clr = {OP_CLR}; bins xor_op = {OP_XOR}; bins set = {OP_SET};
      bins smin = {OP_SMIN}; bins smax = {OP_SMAX}; bins umin = {OP_UMIN}; bins umax = {OP_UMAX};
      bins swap = {OP_SWAP};
    }
    fp_op: coverpoint comp_req.flit.opcode iff (rst_ni && comp_ok && !comp_req.flit.acc) {
      bins fadd = {OP_FADD}; bins fmin = {OP_FMIN}; bins fmax = {OP_FMAX};
      bins fminnum = {OP_FMINNUM}; bins fmaxnum = {OP_FMAXNUM};
    }
    form: coverpoint comp_req.flit.fetch iff (rst_ni && comp_ok) {
      bins store = {1'b0}; bins fetch = {1'b1};
    }
    shape: coverpoint comp_req.flit.vec iff (rst_ni && comp_ok) {
      bins scalar = {1'b0}; bins lanes = {1'b1};
    }
    int_size: coverpoint comp_req.flit.size iff (rst_ni && comp_ok) {
      bins sz_1 = {SZ_1}; bins sz_2 = {SZ_2}; bins sz_4 = {SZ_4}; bins sz_8 = {SZ_8};
      bins sz_16 = {SZ_16};
    }
    fmt: coverpoint comp_req.flit.fmt iff (rst_ni && comp_ok) {
      bins fp64 = {FMT_FP64}; bins fp32 = {FMT_FP32}; bins fp16 = {FMT_FP16}; bins bf16 = {FMT_BF16};
    }
    acc_fmt: coverpoint comp_req.flit.fmt iff (rst_ni && comp_ok && comp_req.flit.opcode == OP_FADD &&
                                               comp_req.flit.acc) {
      bins fp32 = {FMT_FP32}; bins fp16 = {FMT_FP16}; bins bf16 = {FMT_BF16};
    }
    read_size: coverpoint comp_req.flit.size iff (rst_ni && comp_ok && comp_req.flit.opcode == OP_READ) {
      bins sz_1 = {SZ_1}; bins sz_2 = {SZ_2}; bins sz_4 = {SZ_4}; bins sz_8 = {SZ_8};
      bins sz_16 = {SZ_16}; bins sz_32 = {SZ_32}; bins sz_64 = {SZ_64};
    }
    int_scalar: cross scalar_int, form, int_size;
    int_lanes: cross lane_int, form, int_size;
    fp: cross fp_op, form, fmt, shape;
    acc: cross acc_fmt, shape;
  endgroup

  // Rounding modes and flush-to-zero per format
  covergroup cg_fp_mode @(posedge clk_i);
    fadd_fmt: coverpoint comp_req.flit.fmt iff (rst_ni && comp_ok && comp_req.flit.opcode == OP_FADD) {
      bins fp64 = {FMT_FP64}; bins fp32 = {FMT_FP32}; bins fp16 = {FMT_FP16}; bins bf16 = {FMT_BF16};
    }
    rm: coverpoint comp_req.flit.rm iff (rst_ni && comp_ok) {
      bins rne = {RM_RNE}; bins rtz = {RM_RTZ}; bins rdn = {RM_RDN}; bins rup = {RM_RUP};
      bins rmm = {RM_RMM};
    }
    fp_fmt: coverpoint comp_req.flit.fmt iff (rst_ni && comp_ok && is_fp_op(comp_req.flit.opcode)) {
      bins fp64 = {FMT_FP64}; bins fp32 = {FMT_FP32}; bins fp16 = {FMT_FP16}; bins bf16 = {FMT_BF16};
    }
    ftz: coverpoint comp_req.ftz[comp_req.flit.fmt] iff (rst_ni && comp_ok) {
      bins off = {1'b0}; bins on = {1'b1};
    }
    fadd_rounding: cross fadd_fmt, rm;
    flush: cross fp_fmt, ftz;
  endgroup

  cg_op_shape op_shape = new;
  cg_fp_mode fp_mode = new;

  c_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) comp_ok && comp_req.flit.opcode == OP_DRAIN);

  // Events that end or snapshot accumulate mode
  c_acc_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acc_end[END_READ]);

  c_acc_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acc_end[END_DRAIN]);

  c_acc_recall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acc_end[END_RECALL]);

  c_acc_eviction :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acc_end[END_EVICT]);

  c_acc_other_format :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acc_end[END_FORMAT]);

  c_acc_other_rounding :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acc_end[END_ROUNDING]);

  c_acc_int_op :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acc_end[END_INT_OP]);

  c_acc_fp_op :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acc_end[END_FP_OP]);

  c_acc_ninth_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) acc_end[END_NINTH_LINE]);

  // Retry, credit grants, wakes and poison
  c_retry_all_trackers_pinned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retry_pinned);

  c_grant_on_credit_flit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant_on_credit);

  c_grant_on_completion :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant_on_comp);

  c_broadcast_wake :
  cover property (@(posedge clk_i) disable iff (!rst_ni) broadcast_wake);

  c_poison_operand :
  cover property (@(posedge clk_i) disable iff (!rst_ni) comp_poison_operand);

  c_poison_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) comp_poison_line);

  c_poison_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant_poison);

endmodule
