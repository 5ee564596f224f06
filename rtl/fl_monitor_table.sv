// The monitor table applies queued ARMs, DISARMs and lookups to the monitor
// RAM in queue order. Each op reads its set at issue, compares the four ways
// in the next cycle and writes the set state, an ARM's row and the wake in the
// cycle after. Nothing stalls after issue, so issue waits for a row write in
// progress and for room in the wake queue, counting the lookups in flight.
module fl_monitor_table
  import fl_pkg::*;
  import fl_monitor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Queue head
    input logic head_valid_i,
    input mon_op_t head_i,
    output logic head_pop_o,

    // Wake queue
    input mon_wake_cnt_t wake_used_i,
    output logic wake_push_o,
    output mon_wake_entry_t wake_o,

    // Set state
    output logic arm_done_o,
    output mon_set_t arm_done_set_o,
    output logic [MON_SETS-1:0] set_stored_o
);

  localparam int unsigned ROW_W = $bits(mon_row_t);

  function automatic logic may_wake(mon_kind_e kind);
    return (kind == MON_LOOKUP) || (kind == MON_BROADCAST);
  endfunction

  // Set state in flops
  mon_way_mask_t valid_q[MON_SETS];
  logic [MON_SETS-1:0] overflow_q;

  // Compare stage
  logic valid_cmp_q;
  mon_op_t op_cmp_q;
  mon_set_t set_cmp_q;

  // Update stage
  logic state_upd_q;
  logic write_upd_q;
  logic wake_upd_q;
  logic arm_upd_q;
  mon_set_t set_upd_q;
  mon_way_mask_t valid_upd_q;
  logic overflow_upd_q;
  mon_row_t row_upd_q;
  mon_wake_entry_t wake_entry_upd_q;

  // RAM
  logic ram_en;
  logic [MON_SET_W-1:0] ram_addr;
  logic [MON_RAM_W-1:0] ram_rd_data;

  // Issue
  logic head_needs_read;
  logic head_may_wake;
  logic cmp_may_wake;
  logic [MON_WAKE_CNT_W:0] wake_reserved;
  logic wake_room;
  mon_set_t head_set;

  assign head_set = monitor_set(head_i.line);
  assign head_needs_read = (head_i.kind != MON_BROADCAST);
  assign head_may_wake = may_wake(head_i.kind);
  assign cmp_may_wake = valid_cmp_q && may_wake(op_cmp_q.kind);
  assign wake_reserved = (MON_WAKE_CNT_W + 1)'(wake_used_i) + (MON_WAKE_CNT_W + 1)'(cmp_may_wake)
      + (MON_WAKE_CNT_W + 1)'(wake_upd_q);
  assign wake_room = (wake_reserved < (MON_WAKE_CNT_W + 1)'(MON_WAKE_DEPTH));

  // The RAM has one port, so a read cannot issue while an ARM writes its row
  assign head_pop_o = head_valid_i && !(head_needs_read && write_upd_q)
      && (!head_may_wake || wake_room);

  assign ram_en = write_upd_q || (head_pop_o && head_needs_read);
  assign ram_addr = write_upd_q ? set_upd_q : head_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_cmp_q <= 1'b0;
    end else begin
      valid_cmp_q <= head_pop_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop_o) begin
      op_cmp_q  <= head_i;
      set_cmp_q <= head_set;
    end
  end

  fl_ram_1p #(
      .WIDTH(MON_RAM_W),
      .DEPTH(MON_SETS)
  ) u_ram (
      .clk_i    (clk_i),
      .en_i     (ram_en),
      .wr_i     (write_upd_q),
      .addr_i   (ram_addr),
      .wr_data_i(MON_RAM_W'(row_upd_q)),
      .rd_data_o(ram_rd_data)
  );

  // Compare
  // The op in the update stage has not landed yet. Its row and set state are
  // taken in place of the RAM data and the flops when it holds the same set.
  mon_row_t row_cmp;
  mon_way_mask_t stored_valid_cmp;
  logic stored_overflow_cmp;
  logic forward_state;
  mon_way_mask_t tag_hit;
  mon_way_mask_t own_hit;
  mon_way_mask_t free_way;
  mon_way_mask_t valid_next;
  logic overflow_next;
  logic write_next;
  logic wake_next;
  mon_way_t new_way;
  mon_row_t row_next;
  mon_wake_entry_t wake_entry_next;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [MON_RAM_W-ROW_W-1:0] ram_spare_bits;
  assign ram_spare_bits = ram_rd_data[MON_RAM_W-1:ROW_W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign forward_state = state_upd_q && (set_upd_q == set_cmp_q);
  assign row_cmp = (write_upd_q && (set_upd_q == set_cmp_q)) ? row_upd_q : ram_rd_data[ROW_W-1:0];
  assign stored_valid_cmp = forward_state ? valid_upd_q : valid_q[set_cmp_q];
  assign stored_overflow_cmp = forward_state ? overflow_upd_q : overflow_q[set_cmp_q];

  always_comb begin
    for (int unsigned w = 0; w < MON_WAYS; w++) begin
      tag_hit[w] = stored_valid_cmp[w] && (row_cmp[w].line == op_cmp_q.line);
      own_hit[w] = tag_hit[w] && (row_cmp[w].rid == op_cmp_q.rid);
    end

    // Lowest free way
    free_way = '0;
    for (int w = MON_WAYS - 1; w >= 0; w--) begin
      if (!stored_valid_cmp[w]) begin
        free_way = mon_way_mask_t'(1) << w;
      end
    end

    new_way.line = op_cmp_q.line;
    new_way.rid  = op_cmp_q.rid;
    for (int unsigned w = 0; w < MON_WAYS; w++) begin
      row_next[w] = free_way[w] ? new_way : row_cmp[w];
      wake_entry_next.rid[w] = row_cmp[w].rid;
    end
    wake_entry_next.broadcast = 1'b0;
    wake_entry_next.line = op_cmp_q.line;
    wake_entry_next.hit = '0;

    valid_next = stored_valid_cmp;
    overflow_next = stored_overflow_cmp;
    write_next = 1'b0;
    wake_next = 1'b0;

    unique case (op_cmp_q.kind)
      MON_LOOKUP: begin
        // An overflowed set may hold waiters of any of its lines
        if (stored_overflow_cmp) begin
          wake_next = 1'b1;
          wake_entry_next.broadcast = 1'b1;
          valid_next = '0;
          overflow_next = 1'b0;
        end else if (tag_hit != '0) begin
          wake_next = 1'b1;
          wake_entry_next.hit = tag_hit;
          valid_next = stored_valid_cmp & ~tag_hit;
        end
      end
      MON_ARM: begin
        if (own_hit == '0) begin
          if (free_way != '0) begin
            write_next = 1'b1;
            valid_next = stored_valid_cmp | free_way;
          end else begin
            overflow_next = 1'b1;
          end
        end
      end
      MON_DISARM: begin
        valid_next = stored_valid_cmp & ~own_hit;
      end
      MON_BROADCAST: begin
        wake_next = 1'b1;
        wake_entry_next.broadcast = 1'b1;
        wake_entry_next.line = '0;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_upd_q <= 1'b0;
      write_upd_q <= 1'b0;
      wake_upd_q  <= 1'b0;
      arm_upd_q   <= 1'b0;
    end else begin
      state_upd_q <= valid_cmp_q && (op_cmp_q.kind != MON_BROADCAST);
      write_upd_q <= valid_cmp_q && write_next;
      wake_upd_q  <= valid_cmp_q && wake_next;
      arm_upd_q   <= valid_cmp_q && (op_cmp_q.kind == MON_ARM);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_cmp_q) begin
      set_upd_q        <= set_cmp_q;
      valid_upd_q      <= valid_next;
      overflow_upd_q   <= overflow_next;
      row_upd_q        <= row_next;
      wake_entry_upd_q <= wake_entry_next;
    end
  end

  // Update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '{default: '0};
      overflow_q <= '0;
    end else if (state_upd_q) begin
      valid_q[set_upd_q]    <= valid_upd_q;
      overflow_q[set_upd_q] <= overflow_upd_q;
    end
  end

  assign wake_push_o = wake_upd_q;
  assign wake_o = wake_entry_upd_q;
  assign arm_done_o = arm_upd_q;
  assign arm_done_set_o = set_upd_q;

  for (genvar s = 0; s < MON_SETS; s++) begin : g_stored
    assign set_stored_o[s] = (valid_q[s] != '0) || overflow_q[s];
  end

endmodule
