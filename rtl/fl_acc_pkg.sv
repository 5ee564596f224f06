// Types shared by the accumulate manager and the units it talks to
package fl_acc_pkg;
  import fl_pkg::*;

  // Slots, partials and the 16-bit unit_bits the valid and touched bits cover
  localparam int unsigned ACC_W = $clog2(NUM_ACC);
  localparam int unsigned NUM_PARTIAL = 4;
  localparam int unsigned PARTIAL_W = $clog2(NUM_PARTIAL);
  localparam int unsigned HALF_UNITS = 16;
  localparam int unsigned LINE_UNITS = 2 * HALF_UNITS;
  localparam int unsigned PART_ROWS = 2 * NUM_ACC;
  localparam int unsigned PART_ROW_W = $clog2(PART_ROWS);

  // Frame offsets: a frame is decided two cycles before its first pass
  localparam int unsigned FRAME_LEAD = 2;
  localparam int unsigned FRAME_SPACING = 6;
  localparam int unsigned FRAME_CLEAR = 9;
  localparam int unsigned FRAME_LAST = 8;
  localparam int unsigned FRAME_CNT_W = 4;

  // The line slot of an open frame is held until four cycles after its last
  // pass, so that the first add finds P0 through the partial forwarding and
  // not only once the open passes have reached WB.
  localparam int unsigned FRAME_OPEN_READY = FRAME_LEAD + 5;

  typedef logic [ACC_W-1:0] acc_idx_t;
  typedef logic [PARTIAL_W-1:0] partial_idx_t;
  typedef logic [HALF_UNITS-1:0] half_units_t;
  typedef logic [LINE_UNITS-1:0] line_units_t;
  typedef logic [PART_ROW_W-1:0] part_row_t;

  typedef struct packed {
    fp_fmt_e     fmt;
    round_mode_e rm;
  } acc_key_t;

  // Work the trackers ask for before the head of a line slot can issue
  typedef enum logic [1:0] {
    PREP_OPEN  = 2'd0,
    PREP_DRAIN = 2'd1,
    PREP_SNAP  = 2'd2,
    PREP_CARRY = 2'd3
  } acc_prep_e;

  // An opening carries the chunks of its add, so that an add refused for
  // poison opens nothing
  typedef struct packed {
    slot_idx_t    slot;
    acc_prep_e    kind;
    acc_key_t     key;
    line_poison_t chunks;
  } acc_prep_t;

  // Injected pass as the line buffer sees it at IS
  typedef struct packed {
    slot_idx_t slot;
    logic      read_line;
    logic      second_half;
  } acc_inject_t;

  // WB results for the line buffer
  typedef struct packed {
    logic       line_write;
    slot_idx_t  slot;
    line_data_t line_data;
    byte_mask_t line_mask;
    logic       drain_commit;
    logic       flags_valid;
    fp_flags_t  flags;
  } acc_wb_t;

  typedef enum logic [2:0] {
    PASS_ADD    = 3'd0,
    PASS_OPEN   = 3'd1,
    PASS_INNER  = 3'd2,
    PASS_OUTER  = 3'd3,
    PASS_COMMIT = 3'd4
  } acc_pass_e;

  // Accumulate slot states
  typedef enum logic [2:0] {
    ACC_FREE    = 3'd0,
    ACC_OPEN    = 3'd1,
    ACC_RUN     = 3'd2,
    ACC_COMBINE = 3'd3,
    ACC_CARRY   = 3'd4
  } acc_state_e;

  // Action decided for one line slot in a cycle
  typedef enum logic [2:0] {
    ACT_NONE    = 3'd0,
    ACT_COMBINE = 3'd1,
    ACT_COMMIT  = 3'd2,
    ACT_DISCARD = 3'd3,
    ACT_OPEN    = 3'd4,
    ACT_VICTIM  = 3'd5,
    ACT_CLEAR   = 3'd6
  } acc_action_e;

  // What the last pass of a combine does at WB
  typedef enum logic [1:0] {
    END_OWN   = 2'd0,
    END_SNAP  = 2'd1,
    END_CARRY = 2'd2
  } acc_end_e;

  typedef enum logic [1:0] {
    FRAME_COMBINE = 2'd0,
    FRAME_OPEN    = 2'd1,
    FRAME_COMMIT  = 2'd2
  } acc_frame_e;

  typedef struct packed {
    logic                   valid;
    acc_frame_e             kind;
    acc_idx_t               acc;
    slot_idx_t              slot;
    logic [1:0]             halves;
    acc_end_e               ending;
    logic [FRAME_CNT_W-1:0] count;
  } acc_frame_t;

  // One pass. For an inner pass partial[1] picks P0 + P1 or P2 + P3.
  typedef struct packed {
    acc_pass_e    kind;
    acc_idx_t     acc;
    slot_idx_t    slot;
    logic         half;
    partial_idx_t partial;
    logic         last;
    acc_end_e     ending;
    logic         first_of_two;
    logic         second_of_two;
  } acc_pass_t;

  // Wide format of a storage format
  function automatic fp_fmt_e acc_wide_fmt(fp_fmt_e fmt);
    return (fmt == FMT_FP32) ? FMT_FP64 : FMT_FP32;
  endfunction

  // Poison chunks a byte mask touches
  function automatic line_poison_t acc_chunks(byte_mask_t bytes);
    line_poison_t chunks;
    for (int c = 0; c < LINE_POISON_W; c++) begin
      chunks[c] = |bytes[CHUNK_W/8*c+:CHUNK_W/8];
    end
    return chunks;
  endfunction

  // Storage bytes of a line covered by a unit mask
  function automatic byte_mask_t acc_units_to_bytes(line_units_t unit_bits);
    byte_mask_t bytes;
    for (int unsigned u = 0; u < LINE_UNITS; u++) begin
      bytes[2*u]   = unit_bits[u];
      bytes[2*u+1] = unit_bits[u];
    end
    return bytes;
  endfunction

  // Units of a line touched by a storage byte mask (masks are uniform per element)
  function automatic line_units_t acc_bytes_to_units(byte_mask_t bytes);
    line_units_t unit_bits;
    for (int unsigned u = 0; u < LINE_UNITS; u++) begin
      unit_bits[u] = bytes[2*u];
    end
    return unit_bits;
  endfunction

  // Units of one half of the operand mask
  function automatic half_units_t acc_half_units(byte_mask_t bytes, logic half);
    line_units_t unit_bits;
    unit_bits = acc_bytes_to_units(bytes);
    return unit_bits[HALF_UNITS*half+:HALF_UNITS];
  endfunction

  // Operand units of an add pass in RD, with the high half kept from the
  // first pass for the second pass of a two-pass add
  function automatic half_units_t acc_operand_units(byte_mask_t bytes, logic half,
                                                    logic second_of_two, half_units_t held_units);
    return second_of_two ? held_units : acc_half_units(bytes, half);
  endfunction

  // Byte mask of one widened half row (four wide bytes per unit)
  function automatic byte_mask_t acc_units_to_wide(half_units_t unit_bits);
    byte_mask_t bytes;
    for (int unsigned u = 0; u < HALF_UNITS; u++) begin
      bytes[4*u+:4] = {4{unit_bits[u]}};
    end
    return bytes;
  endfunction

endpackage
