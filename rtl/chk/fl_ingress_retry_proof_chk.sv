// Concurrent twins of the retry credit proofs
module fl_ingress_retry_proof_chk
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input req_id_t lookup_rid_i,
    input logic retry_i,
    input logic consume_i,
    input logic owed_any_o,
    input logic [TRK_W:0] reserved_o,
    input logic [TRK_W:0] free_count_i,
    input logic grant_room_i,
    input logic grant_valid_o,
    input req_id_t grant_rid_o
);

  // Owed counts and reservations rebuilt from the events
  int owed_q[NUM_REQ];
  int others_q[NUM_REQ];
  int reserved_q;
  int owed_count_q;
  logic owed_any_model;
  logic unfair;

  assign owed_any_model = (owed_count_q != 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        owed_q[r]   <= 0;
        others_q[r] <= 0;
      end
      reserved_q   <= 0;
      owed_count_q <= 0;
    end else begin
      for (int r = 0; r < NUM_REQ; r++) begin
        if ((owed_q[r] == 0) || (grant_valid_o && (grant_rid_o == req_id_t'(r)))) begin
          others_q[r] <= 0;
        end else if (grant_valid_o) begin
          others_q[r] <= others_q[r] + 1;
        end
      end
      if (grant_valid_o) begin
        owed_q[grant_rid_o] <= owed_q[grant_rid_o] - 1;
      end
      if (retry_i) begin
        owed_q[lookup_rid_i] <= owed_q[lookup_rid_i] + 1 -
            int'(grant_valid_o && (grant_rid_o == lookup_rid_i));
      end
      owed_count_q <= owed_count_q + int'(retry_i) - int'(grant_valid_o);
      reserved_q <= reserved_q + int'(grant_valid_o) - int'(consume_i);
    end
  end

  always_comb begin
    unfair = 1'b0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (others_q[r] > NUM_REQ - 1) begin
        unfair = 1'b1;
      end
    end
  end

  // Nothing lost or granted twice
  a_retry_grant_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_valid_o |-> owed_q[grant_rid_o] > 0);

  a_retry_owed_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_any_o == owed_any_model);

  a_retry_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(reserved_o) == reserved_q);

  // Grant bound
  a_retry_grant_now :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   owed_any_model && grant_room_i && (free_count_i > reserved_o) |->
                   grant_valid_o);

  a_retry_grant_fair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !unfair);

  // Every granted credit keeps a tracker
  a_retry_reserved_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_o <= free_count_i);

endmodule
