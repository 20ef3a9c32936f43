// Block difference checker
module lgm_inv_sub_checker #(
    parameter int unsigned W = 24
) (
    input logic           clk,
    input logic           en_i,
    input logic [4*W-1:0] p_i,
    input logic [4*W-1:0] q_i
);

  // Wait out the longest path inside lgm_inv4, which is its own latency
  localparam int unsigned SettleCycles = lgm_wgen_pkg::InvLatency;

  int unsigned enabled_q;
  logic        inputs_normalized;

  // Count enabled cycles until every stage in front has been written once
  initial enabled_q = 0;

  always_ff @(posedge clk) begin
    if (en_i && enabled_q < SettleCycles) enabled_q <= enabled_q + 1;
  end

  // Check the top two bits of every component
  always_comb begin
    inputs_normalized = 1'b1;
    for (int n = 0; n < 4; n++) begin
      if (p_i[n*W+W-1] != p_i[n*W+W-2] || q_i[n*W+W-1] != q_i[n*W+W-2]) begin
        inputs_normalized = 1'b0;
      end
    end
  end

  // Require normalized operands, on which the 2W-bit difference relies
  assert property (@(posedge clk) en_i && enabled_q == SettleCycles |-> inputs_normalized)
  else $error("lgm_inv_sub_checker: operand outside [-2^(W-2), 2^(W-2))");

endmodule
