// Shared parameters, encodings and message formats of Flufftail-AMO
package fl_pkg;

  // Sizes
  // FL_REDUCED_SIZES shrinks the tables for formal proofs and layout runs,
  // and FL_FORMAL_SIZES shrinks them further for the proofs that need it.
  // The product is always built at full size.
`ifdef FL_FORMAL_SIZES
  localparam int unsigned NUM_TRK = 4;
  localparam int unsigned NUM_SLOT = 2;
  localparam int unsigned NUM_ACC = 2;
  localparam int unsigned NUM_BAR = 2;
  localparam int unsigned NUM_MON = 8;
  localparam int unsigned NUM_REQ = 4;
`elsif FL_REDUCED_SIZES
  localparam int unsigned NUM_TRK = 8;
  localparam int unsigned NUM_SLOT = 4;
  localparam int unsigned NUM_ACC = 2;
  localparam int unsigned NUM_BAR = 16;
  localparam int unsigned NUM_MON = 64;
  localparam int unsigned NUM_REQ = 16;
`else
  localparam int unsigned NUM_TRK = 64;
  localparam int unsigned NUM_SLOT = 32;
  localparam int unsigned NUM_ACC = 8;
  localparam int unsigned NUM_BAR = 256;
  localparam int unsigned NUM_MON = 1024;
  localparam int unsigned NUM_REQ = 256;
`endif
  localparam int unsigned TRK_W = $clog2(NUM_TRK);
  localparam int unsigned SLOT_W = $clog2(NUM_SLOT);
  localparam int unsigned NUM_BANK = 2;
  localparam int unsigned BAR_W = $clog2(NUM_BAR);
  localparam int unsigned MON_WAYS = 4;
  localparam int unsigned MON_SETS = NUM_MON / MON_WAYS;
  localparam int unsigned MON_SET_BITS = $clog2(MON_SETS);
  localparam int unsigned REQ_W = $clog2(NUM_REQ);
  localparam int unsigned MAX_PARTICIPANTS = 1024;

  // Barrier fields of request args, responses and wakes
  localparam int unsigned BAR_GEN_W = 16;
  localparam int unsigned BAR_PART_W = $clog2(MAX_PARTICIPANTS + 1);
  localparam int unsigned BAR_TIMEOUT_W = 13;
  localparam int unsigned BAR_INFO_PAD_W = 4;
  localparam int unsigned BAR_ARRIVE_PAD_W = 8;

  // Addresses and data
  // The formal sizes keep four line addresses, which is enough for every
  // collision and keeps the tags of the proofs short.
`ifdef FL_FORMAL_SIZES
  localparam int unsigned PADDR_W = 8;
`else
  localparam int unsigned PADDR_W = 48;
`endif
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned OFFSET_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = PADDR_W - OFFSET_W;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned BEAT_POISON_W = BEAT_W / CHUNK_W;
  localparam int unsigned LINE_POISON_W = LINE_W / CHUNK_W;
  localparam int unsigned TXN_W = 10;
  localparam int unsigned ARG_W = 32;

  // Commit sequence number
  localparam int unsigned EPOCH_W = 24;
  localparam int unsigned CIDX_W = 16;

  // Link credits handed to the fabric after reset
  localparam int unsigned REQ_CREDITS = 8;
  localparam int unsigned DAT_CREDITS = 16;
  localparam int unsigned OUT_CREDIT_W = 6;

  // Egress response entries reserved at issue
`ifdef FL_FORMAL_SIZES
  localparam int unsigned EGR_ENTRIES = 4;
`else
  localparam int unsigned EGR_ENTRIES = 16;
`endif

  // Retry bookkeeping
  localparam int unsigned RETRY_CNT_W = 8;
  localparam int unsigned HOLD_W = 16;
  localparam int unsigned HOLD_RESET = 64;

  // Pipeline depths from IS to WB
  localparam int unsigned INT_WB_DEPTH = 3;
  localparam int unsigned FP_WB_DEPTH = 6;

  // Ownership
  localparam int unsigned RECALL_BOUND = 80;
  localparam int unsigned HOME_C_DEPTH = 4;
  localparam int unsigned HOME_C_STAGES = 3;

  typedef logic [TRK_W-1:0] trk_idx_t;
  typedef logic [SLOT_W-1:0] slot_idx_t;
  typedef logic [REQ_W-1:0] req_id_t;
  typedef logic [TXN_W-1:0] txn_id_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [OFFSET_W-1:0] line_offset_t;
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] byte_mask_t;
  typedef logic [LINE_POISON_W-1:0] line_poison_t;
  typedef logic [BEAT_W-1:0] beat_data_t;
  typedef logic [BEAT_POISON_W-1:0] beat_poison_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [CIDX_W-1:0] cidx_t;

  // Opcodes
  typedef enum logic [4:0] {
    OP_ADD        = 5'd0,
    OP_CLR        = 5'd1,
    OP_XOR        = 5'd2,
    OP_SET        = 5'd3,
    OP_SMIN       = 5'd4,
    OP_SMAX       = 5'd5,
    OP_UMIN       = 5'd6,
    OP_UMAX       = 5'd7,
    OP_SWAP       = 5'd8,
    OP_CAS        = 5'd9,
    OP_FADD       = 5'd16,
    OP_FMIN       = 5'd17,
    OP_FMAX       = 5'd18,
    OP_FMINNUM    = 5'd19,
    OP_FMAXNUM    = 5'd20,
    OP_READ       = 5'd24,
    OP_DRAIN      = 5'd25,
    OP_BAR_INIT   = 5'd28,
    OP_BAR_ARRIVE = 5'd29,
    OP_MON_ARM    = 5'd30,
    OP_MON_DISARM = 5'd31
  } opcode_e;

  // Size field: log2 of the scalar or element size in bytes
  typedef enum logic [2:0] {
    SZ_1  = 3'd0,
    SZ_2  = 3'd1,
    SZ_4  = 3'd2,
    SZ_8  = 3'd3,
    SZ_16 = 3'd4,
    SZ_32 = 3'd5,
    SZ_64 = 3'd6
  } size_e;

  typedef enum logic [1:0] {
    FMT_FP64 = 2'd0,
    FMT_FP32 = 2'd1,
    FMT_FP16 = 2'd2,
    FMT_BF16 = 2'd3
  } fp_fmt_e;

  // FTZ has one bit per format, indexed by fp_fmt_e
  localparam int unsigned FTZ_W = 2 ** $bits(fp_fmt_e);

  typedef enum logic [2:0] {
    RM_RNE = 3'd0,
    RM_RTZ = 3'd1,
    RM_RDN = 3'd2,
    RM_RUP = 3'd3,
    RM_RMM = 3'd4
  } round_mode_e;

  // FP flags in IEEE order: invalid, divide by zero, overflow, underflow, inexact
  typedef struct packed {
    logic invalid;
    logic div_zero;
    logic overflow;
    logic underflow;
    logic inexact;
  } fp_flags_t;

  typedef enum logic [2:0] {
    ST_OK              = 3'd0,
    ST_CAS_FAIL        = 3'd1,
    ST_ERR_UNSUPPORTED = 3'd2,
    ST_ERR_POISON      = 3'd3,
    ST_ERR_HOME        = 3'd4,
    ST_BAR_STALE       = 3'd5
  } status_e;

  typedef enum logic [1:0] {
    RSP_COMP   = 2'd0,
    RSP_RETRY  = 2'd1,
    RSP_CREDIT = 2'd2
  } rsp_kind_e;

  typedef enum logic [1:0] {
    WAKE_MONITOR   = 2'd0,
    WAKE_BARRIER   = 2'd1,
    WAKE_BROADCAST = 2'd2
  } wake_kind_e;

  // Fabric REQ flit
  typedef struct packed {
    opcode_e       opcode;
    logic          fetch;
    logic          vec;
    size_e         size;
    fp_fmt_e       fmt;
    round_mode_e   rm;
    logic          acc;
    logic          ordered;
    logic          credit;
    req_id_t       rid;
    txn_id_t       txn;
    logic [PADDR_W-1:0] addr;
    byte_mask_t    mask;
    logic [ARG_W-1:0] arg;
  } req_flit_t;

  // Fabric DAT in flit
  typedef struct packed {
    beat_data_t   data;
    beat_poison_t poison;
  } dat_flit_t;

  // Barrier outcome carried in sync_info of a response
  typedef struct packed {
    logic [BAR_GEN_W-1:0]      generation;
    logic [BAR_PART_W-1:0]     arrival;
    logic                      timed_out;
    logic [BAR_INFO_PAD_W-1:0] reserved;
  } bar_info_t;

  // Request arg of barrier INIT and ARRIVE
  typedef struct packed {
    logic [BAR_TIMEOUT_W-1:0] timeout;
    logic [BAR_PART_W-1:0]    participants;
    logic [BAR_W-1:0]         barrier;
  } bar_init_arg_t;

  typedef struct packed {
    logic [BAR_ARRIVE_PAD_W-1:0] reserved;
    logic [BAR_GEN_W-1:0]        generation;
    logic [BAR_W-1:0]            barrier;
  } bar_arrive_arg_t;

  // Fabric RSP flit
  typedef struct packed {
    rsp_kind_e  kind;
    req_id_t    rid;
    txn_id_t    txn;
    status_e    status;
    fp_flags_t  flags;
    epoch_t     epoch;
    cidx_t      cidx;
    logic [1:0] beats;
    logic       credit_grant;
    logic [ARG_W-1:0] sync_info;
  } rsp_flit_t;

  // Fabric DAT out flit
  typedef struct packed {
    req_id_t      rid;
    beat_data_t   data;
    beat_poison_t poison;
    logic         last;
  } dato_flit_t;

  // Fabric SNP flit
  typedef struct packed {
    wake_kind_e           kind;
    line_addr_t           line;
    logic [BAR_W-1:0]     barrier;
    logic [BAR_GEN_W-1:0] generation;
    logic                 timed_out;
    logic [NUM_REQ-1:0]   targets;
  } snp_flit_t;

  // Home A: acquire unique
  typedef struct packed {
    line_addr_t line;
    trk_idx_t   id;
  } home_a_t;

  // Home B: recall or home-write notice
  typedef enum logic {
    HB_RECALL = 1'b0,
    HB_NOTICE = 1'b1
  } home_b_kind_e;

  typedef struct packed {
    home_b_kind_e kind;
    line_addr_t   line;
  } home_b_t;

  // Home C: releases
  typedef enum logic [2:0] {
    HC_WB_DIRTY     = 3'd0,
    HC_EVICT_CLEAN  = 3'd1,
    HC_RACK_DATA    = 3'd2,
    HC_RACK_CLEAN   = 3'd3,
    HC_RACK_NOTHELD = 3'd4
  } home_c_kind_e;

  typedef struct packed {
    home_c_kind_e kind;
    line_addr_t   line;
    line_data_t   data;
    line_poison_t poison;
  } home_c_t;

  // Home D: grant
  typedef struct packed {
    logic         err;
    trk_idx_t     id;
    line_data_t   data;
    line_poison_t poison;
  } home_d_t;

  // Home E: grant ack
  typedef struct packed {
    trk_idx_t id;
  } home_e_t;

  // Request as held by a tracker
  typedef struct packed {
    opcode_e      opcode;
    logic         fetch;
    logic         vec;
    size_e        size;
    fp_fmt_e      fmt;
    round_mode_e  rm;
    logic         acc;
    logic         ordered;
    req_id_t      rid;
    txn_id_t      txn;
    line_addr_t   line;
    line_offset_t offset;
  } req_desc_t;

  // Operand RAM row. Data is placed at its line byte position, the
  // compare value of compare-and-swap at the scalar's position and
  // the swap value 16 bytes above it (modulo the line).
  typedef struct packed {
    line_data_t data;
    byte_mask_t mask;
  } operand_t;

  // Ingress to tracker. arg is kept only for barrier requests.
  typedef struct packed {
    req_desc_t        desc;
    operand_t         operand;
    logic [ARG_W-1:0] arg;
  } alloc_t;

  // Tracker to line buffer at IS
  typedef struct packed {
    trk_idx_t  trk;
    slot_idx_t slot;
    logic      err_home;
    req_desc_t desc;
  } issue_t;

  // Grant notice from the home interface to the trackers
  typedef struct packed {
    trk_idx_t  id;
    slot_idx_t slot;
    logic      err;
  } grant_note_t;

  // Line fill from the home interface
  typedef struct packed {
    slot_idx_t    slot;
    line_data_t   data;
    line_poison_t poison;
    epoch_t       epoch;
  } fill_t;

  // Release read data returned to the home interface
  typedef struct packed {
    slot_idx_t    slot;
    line_data_t   data;
    line_poison_t poison;
  } drain_data_t;

  // Op entering WB, from EX or from F4. An accumulate add leaves its lane
  // result to the accumulate manager, and an injected accumulate pass has no
  // request behind it at all. A barrier request with rearm set goes back to
  // its tracker unanswered.
  typedef struct packed {
    logic             on_line;
    logic             write;
    slot_idx_t        slot;
    trk_idx_t         trk;
    req_id_t          rid;
    txn_id_t          txn;
    line_addr_t       line;
    status_e          status;
    logic [1:0]       beats;
    line_poison_t     poison;
    fp_flags_t        flags;
    logic             sticky;
    logic [ARG_W-1:0] sync_info;
    logic             acc_add;
    logic             acc_pass;
    logic             rearm;
  } lb_wb_t;

  // Completed op from WB to egress
  typedef struct packed {
    rsp_flit_t    rsp;
    line_data_t   data;
    line_poison_t poison;
  } pipe_rsp_t;

  // Control of one pass through the FP lanes. Inputs are in fmt. With
  // narrow set the sum is rounded once to narrow_fmt (FP64 to FP32, FP32 to
  // FP16 or BF16), which the outer add of an accumulate combine needs.
  typedef struct packed {
    opcode_e     opcode;
    fp_fmt_e     fmt;
    logic        narrow;
    fp_fmt_e     narrow_fmt;
    round_mode_e rm;
    logic        ftz_in;
    logic        ftz_out;
  } fp_ctrl_t;

  // FP lanes of a line, one FP64 element each
  localparam int unsigned FP_LANE_W = 64;
  localparam int unsigned FP_LANE_BYTES = FP_LANE_W / 8;
  localparam int unsigned NUM_FP_LANE = LINE_W / FP_LANE_W;

  // Wake from the barrier or monitor unit to egress
  typedef struct packed {
    wake_kind_e         kind;
    line_addr_t         line;
    logic [BAR_W-1:0]   barrier;
    logic [BAR_GEN_W-1:0] generation;
    logic               timed_out;
    logic [NUM_REQ-1:0] targets;
  } wake_t;

  // Error log
  typedef enum logic [3:0] {
    ERRC_NONE           = 4'd0,
    ERRC_UNSUPPORTED    = 4'd1,
    ERRC_POISON_OPERAND = 4'd2,
    ERRC_POISON_LINE    = 4'd3,
    ERRC_HOME_GRANT     = 4'd4,
    ERRC_CREDIT         = 4'd5
  } err_code_e;

  typedef struct packed {
    logic       valid;
    err_code_e  code;
    req_id_t    rid;
    txn_id_t    txn;
    line_addr_t line;
  } err_report_t;

  // Status counter events, one pulse each
  typedef struct packed {
    logic commit;
    logic retry;
    logic acquire;
    logic recall;
    logic eviction;
    logic notice;
    logic drain;
    logic bar_wake;
    logic mon_wake;
    logic broadcast;
  } csr_events_t;

  // Configuration from the register block
  typedef struct packed {
    logic [HOLD_W-1:0] hold_window;
    logic [FTZ_W-1:0]  ftz;
  } csr_cfg_t;

  // APB4 port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W = 3;

  typedef logic [APB_ADDR_W-1:0] reg_addr_t;
  typedef logic [APB_DATA_W-1:0] reg_data_t;

  // Register offsets (byte addresses on APB)
  localparam reg_addr_t REG_ID            = 'h000;
  localparam reg_addr_t REG_VERSION       = 'h004;
  localparam reg_addr_t REG_FEATURES      = 'h008;
  localparam reg_addr_t REG_CTRL          = 'h010;
  localparam reg_addr_t REG_FTZ           = 'h014;
  localparam reg_addr_t REG_DRAIN_FLAGS   = 'h018;
  localparam reg_addr_t REG_STICKY_SEL    = 'h020;
  localparam reg_addr_t REG_STICKY        = 'h024;
  localparam reg_addr_t REG_ERR_STATUS    = 'h030;
  localparam reg_addr_t REG_ERR_INFO      = 'h034;
  localparam reg_addr_t REG_ERR_LINE_LO   = 'h038;
  localparam reg_addr_t REG_ERR_LINE_HI   = 'h03C;
  localparam reg_addr_t REG_ERR_COUNT     = 'h040;
  localparam reg_addr_t REG_IRQ_ENABLE    = 'h044;
  localparam reg_addr_t REG_CNT_COMMIT    = 'h080;
  localparam reg_addr_t REG_CNT_RETRY     = 'h084;
  localparam reg_addr_t REG_CNT_ACQUIRE   = 'h088;
  localparam reg_addr_t REG_CNT_RECALL    = 'h08C;
  localparam reg_addr_t REG_CNT_EVICT     = 'h090;
  localparam reg_addr_t REG_CNT_NOTICE    = 'h094;
  localparam reg_addr_t REG_CNT_DRAIN     = 'h098;
  localparam reg_addr_t REG_CNT_BAR_WAKE  = 'h09C;
  localparam reg_addr_t REG_CNT_MON_WAKE  = 'h0A0;
  localparam reg_addr_t REG_CNT_BROADCAST = 'h0A4;

  localparam reg_data_t ID_VALUE = 'h464C_414D;
  localparam reg_data_t VERSION_VALUE = 'h0001_0000;

  // FEATURES has one bit per optional unit
  localparam int unsigned FEATURES_W = 4;

  // Operand beats that follow a request header
  function automatic logic [1:0] req_beats(req_flit_t flit);
    logic [1:0] beats;
    unique case (flit.opcode)
      OP_READ, OP_DRAIN, OP_BAR_INIT, OP_BAR_ARRIVE, OP_MON_ARM, OP_MON_DISARM: beats = 2'd0;
      default: beats = flit.vec ? 2'd2 : 2'd1;
    endcase
    return beats;
  endfunction

  // Monitor set of a line: the 8-bit groups of the line address folded by XOR
  function automatic logic [MON_SET_BITS-1:0] monitor_set(line_addr_t line);
    logic [47:0] wide;
    logic [7:0] fold;
    wide = 48'(line);
    fold = wide[7:0] ^ wide[15:8] ^ wide[23:16] ^ wide[31:24] ^ wide[39:32] ^ wide[47:40];
    return fold[MON_SET_BITS-1:0];
  endfunction

  function automatic logic is_fp_op(opcode_e opcode);
    return opcode inside {OP_FADD, OP_FMIN, OP_FMAX, OP_FMINNUM, OP_FMAXNUM};
  endfunction

  function automatic logic is_int_op(opcode_e opcode);
    return opcode inside {OP_ADD, OP_CLR, OP_XOR, OP_SET, OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX,
                          OP_SWAP, OP_CAS};
  endfunction

  function automatic logic is_sync_op(opcode_e opcode);
    return opcode inside {OP_BAR_INIT, OP_BAR_ARRIVE, OP_MON_ARM, OP_MON_DISARM};
  endfunction

  function automatic logic is_barrier_op(opcode_e opcode);
    return opcode inside {OP_BAR_INIT, OP_BAR_ARRIVE};
  endfunction

  function automatic logic is_monitor_op(opcode_e opcode);
    return opcode inside {OP_MON_ARM, OP_MON_DISARM};
  endfunction

  // Ops that reserve the WB cycle FP_WB_DEPTH after issue
  function automatic logic is_long_op(opcode_e opcode);
    return is_fp_op(opcode) || is_sync_op(opcode);
  endfunction

endpackage
