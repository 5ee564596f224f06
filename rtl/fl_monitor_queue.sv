// Monitor queue: up to three ordered pushes and one pop per cycle, in flops
module fl_monitor_queue
  import fl_pkg::*;
  import fl_monitor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pushes, lowest index first. The caller only pushes what fits.
    input logic [MON_QUEUE_PUSHES-1:0] push_i,
    input mon_op_t [MON_QUEUE_PUSHES-1:0] push_op_i,

    // Head
    input logic pop_i,
    output logic head_valid_o,
    output mon_op_t head_o,
    output mon_queue_cnt_t count_o
);

  typedef logic [MON_QUEUE_PTR_W-1:0] ptr_t;

  mon_op_t entries_q[MON_QUEUE_DEPTH];
  ptr_t wr_ptr_q;
  ptr_t rd_ptr_q;
  mon_queue_cnt_t count_q;
  mon_queue_cnt_t push_count;
  logic pop_en;

  assign head_valid_o = (count_q != '0);
  assign head_o = entries_q[rd_ptr_q];
  assign count_o = count_q;
  assign pop_en = pop_i && head_valid_o;

  // Pushes of this cycle
  always_comb begin
    push_count = '0;
    for (int unsigned k = 0; k < MON_QUEUE_PUSHES; k++) begin
      push_count = push_count + mon_queue_cnt_t'(push_i[k]);
    end
  end

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i != '0) begin
        wr_ptr_q <= wr_ptr_q + ptr_t'(push_count);
      end
      if (pop_en) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if ((push_i != '0) || pop_en) begin
        count_q <= count_q + push_count - mon_queue_cnt_t'(pop_en);
      end
    end
  end

  // Storage
  // The push bits come late, so each entry takes its distance from the write
  // pointer from flops and compares it with the number of pushes ahead of
  // each push, which depends on the push bits alone.
  for (genvar e = 0; e < MON_QUEUE_DEPTH; e++) begin : g_entry
    ptr_t offset;
    logic write;
    mon_op_t write_op;

    assign offset = ptr_t'(e) - wr_ptr_q;

    always_comb begin
      mon_queue_cnt_t ahead;
      ahead = '0;
      write = 1'b0;
      write_op = push_op_i[0];
      for (int unsigned k = 0; k < MON_QUEUE_PUSHES; k++) begin
        if (push_i[k] && (ahead == mon_queue_cnt_t'(offset))) begin
          write = 1'b1;
          write_op = push_op_i[k];
        end
        ahead = ahead + mon_queue_cnt_t'(push_i[k]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (write) begin
        entries_q[e] <= write_op;
      end
    end
  end

endmodule
