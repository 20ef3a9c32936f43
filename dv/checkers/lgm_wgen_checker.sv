// Weight generator checker
module lgm_wgen_checker
  import lgm_pkg::*;
(
    input logic   clk,
    input logic   rst_ni,
    input logic   soft_reset_i,
    input logic   inv_wgen_valid_i,
    input logic   join_ok,
    input logic   orphan,
    input logic   wgen_wbuf_wr_valid_o,
    input wword_t wgen_wbuf_wr_data_o
);

  logic any_weight;
  logic rule_met;

  // Look for a part with bit 12 different from its sign
  always_comb begin
    any_weight = 1'b0;
    rule_met   = 1'b0;
    for (int n = 0; n < MaxStreams * MaxChains; n++) begin
      any_weight |= (wgen_wbuf_wr_data_o.w[n].i != '0) || (wgen_wbuf_wr_data_o.w[n].q != '0);
      rule_met |= (wgen_wbuf_wr_data_o.w[n].i[WeightW-1] != wgen_wbuf_wr_data_o.w[n].i[WeightW-2])
          || (wgen_wbuf_wr_data_o.w[n].q[WeightW-1] != wgen_wbuf_wr_data_o.w[n].q[WeightW-2]);
    end
  end

  // Every R meets its own Q
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i) inv_wgen_valid_i |-> join_ok)
  else $error("lgm_wgen_checker: R met a Q slot of another tone or no Q slot");

  // No Q slot is left without R
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i) !orphan)
  else $error("lgm_wgen_checker: Q slot reached the join without R");

  // Every weight set that is not zero meets the bit rule of the weight format
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
      wgen_wbuf_wr_valid_o && any_weight |-> rule_met)
  else $error("lgm_wgen_checker: largest weight part has bit 12 equal to its sign");

  // A zero weight set has exponent 0
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
      wgen_wbuf_wr_valid_o && !any_weight |-> wgen_wbuf_wr_data_o.exponent == '0)
  else $error("lgm_wgen_checker: zero weight set with a nonzero exponent");

endmodule
