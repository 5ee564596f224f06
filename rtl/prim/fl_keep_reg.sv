// Register that synthesis keeps apart from its equal copies
// Yosys merges flops with the same inputs even when their signals carry keep,
// so each copy sits in a module instance of its own with keep_hierarchy.
(* keep_hierarchy *)
module fl_keep_reg #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             reg_en_i,
    input  logic [WIDTH-1:0] reg_d_i,
    output logic [WIDTH-1:0] reg_q_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_q_o <= '0;
    end else if (reg_en_i) begin
      reg_q_o <= reg_d_i;
    end
  end

endmodule
