// Line data RAM of the line buffer, two banks split by slot parity. Each bank
// has one read port, shared by the tracker issue, the opening passes of the
// accumulate manager and release reads, and one write port, shared by WB and
// fills. WB has the write port first and the fill waits for a free bank.
module fl_lb_data_ram
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic port_ready_i,

    // Reads at IS, data in RD
    input  logic                      issue_valid_i,
    input  slot_idx_t                 issue_slot_i,
    input  logic                      open_valid_i,
    input  slot_idx_t                 open_slot_i,
    output line_data_t [NUM_BANK-1:0] rd_data_o,

    // Release reads
    input  logic                        hif_lb_rd_valid_i,
    input  slot_idx_t                   hif_lb_rd_slot_i,
    output logic                        lb_hif_rd_ready_o,
    output drain_data_t                 lb_hif_rd_data_o,
    output logic         [NUM_BANK-1:0] lb_trk_bank_block_o,
    input  line_poison_t [NUM_SLOT-1:0] slot_poison_i,

    // Writes
    input  logic                      write_valid_i,
    input  slot_idx_t                 write_slot_i,
    input  line_data_t                write_data_i,
    input  byte_mask_t                write_mask_i,
    input  logic                      hif_lb_fill_valid_i,
    input  slot_idx_t                 hif_lb_fill_slot_i,
    input  line_data_t                hif_lb_fill_data_i,
    output logic       [NUM_BANK-1:0] lb_hif_bank_wr_free_o
);

  localparam int unsigned ROWS = NUM_SLOT / NUM_BANK;
  localparam int unsigned ROW_W = $clog2(ROWS);

  typedef logic [ROW_W-1:0] row_idx_t;

  logic [NUM_BANK-1:0] ram_rd_en;
  row_idx_t [NUM_BANK-1:0] ram_rd_row;
  logic [NUM_BANK-1:0] ram_wr_en;
  row_idx_t [NUM_BANK-1:0] ram_wr_row;
  line_data_t [NUM_BANK-1:0] ram_wr_data;
  line_data_t [NUM_BANK-1:0] ram_wr_mask;
  line_data_t write_bits;

  logic release_clash;
  logic release_accept;
  logic release_valid_q;
  slot_idx_t release_slot_q;
  drain_data_t release_data_q;

  // Release read accept
  // An opening pass was scheduled two cycles ago and cannot wait, so the
  // release read gives way when both want the same bank.
  assign release_clash = open_valid_i && (hif_lb_rd_slot_i[0] == open_slot_i[0]);
  assign lb_hif_rd_ready_o = port_ready_i && !release_clash;
  assign release_accept = hif_lb_rd_valid_i && lb_hif_rd_ready_o;

  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      lb_trk_bank_block_o[b] = release_accept && (hif_lb_rd_slot_i[0] == 1'(b));
    end
  end

  // Write byte mask to bits
  always_comb begin
    for (int i = 0; i < LINE_BYTES; i++) begin
      write_bits[8*i+:8] = {8{write_mask_i[i]}};
    end
  end

  // Bank ports
  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      logic release_here;
      logic issue_here;
      logic open_here;
      logic write_here;
      logic fill_here;
      release_here = release_accept && (hif_lb_rd_slot_i[0] == 1'(b));
      issue_here = issue_valid_i && (issue_slot_i[0] == 1'(b));
      open_here = open_valid_i && (open_slot_i[0] == 1'(b));
      ram_rd_en[b] = release_here || issue_here || open_here;
      ram_rd_row[b] = issue_slot_i[SLOT_W-1:1];
      if (release_here) begin
        ram_rd_row[b] = hif_lb_rd_slot_i[SLOT_W-1:1];
      end else if (open_here) begin
        ram_rd_row[b] = open_slot_i[SLOT_W-1:1];
      end

      write_here = write_valid_i && (write_slot_i[0] == 1'(b));
      fill_here = hif_lb_fill_valid_i && (hif_lb_fill_slot_i[0] == 1'(b));
      ram_wr_en[b] = write_here || fill_here;
      ram_wr_row[b] = write_here ? write_slot_i[SLOT_W-1:1] : hif_lb_fill_slot_i[SLOT_W-1:1];
      ram_wr_data[b] = write_here ? write_data_i : hif_lb_fill_data_i;
      ram_wr_mask[b] = write_here ? write_bits : '1;
    end
  end

  // Kept apart from the write mux, because the fill depends on it
  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      lb_hif_bank_wr_free_o[b] = port_ready_i && !(write_valid_i && (write_slot_i[0] == 1'(b)));
    end
  end

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank
    fl_ram_1r1w #(
        .WIDTH(LINE_W),
        .DEPTH(ROWS)
    ) u_data_ram (
        .clk_i    (clk_i),
        .rd_en_i  (ram_rd_en[b]),
        .rd_addr_i(ram_rd_row[b]),
        .rd_data_o(rd_data_o[b]),
        .wr_en_i  (ram_wr_en[b]),
        .wr_addr_i(ram_wr_row[b]),
        .wr_data_i(ram_wr_data[b]),
        .wr_mask_i(ram_wr_mask[b])
    );
  end

  // Release read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= release_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_accept) begin
      release_slot_q <= hif_lb_rd_slot_i;
    end
    if (release_valid_q) begin
      release_data_q.slot   <= release_slot_q;
      release_data_q.data   <= rd_data_o[release_slot_q[0]];
      release_data_q.poison <= slot_poison_i[release_slot_q];
    end
  end

  assign lb_hif_rd_data_o = release_data_q;

endmodule
