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

  localparam int unsigned ShiftedExpMax = 2 ** GainExpW - 1 - lgm_wgen_pkg::RowShiftMax;

  logic                  any_weight;
  logic                  rule_met;
  logic [MaxStreams-1:0] stream_weight;
  logic [MaxStreams-1:0] stream_rule_met;
  logic [MaxStreams-1:0] stream_at_limit;
  logic [MaxStreams-1:0] gain_exp_zero;

  // Look for a part with bit 12 different from its sign in each stream
  always_comb begin
    for (int k = 0; k < MaxStreams; k++) begin
      logic [GainExpW-1:0] gain_exp;
      stream_weight[k]   = 1'b0;
      stream_rule_met[k] = 1'b0;
      for (int r = 0; r < MaxChains; r++) begin
        cplxw_t weight;
        weight = wgen_wbuf_wr_data_o.w[MaxChains*k+r];
        stream_weight[k] |= (weight.i != '0) || (weight.q != '0);
        stream_rule_met[k] |= (weight.i[WeightW-1] != weight.i[WeightW-2])
            || (weight.q[WeightW-1] != weight.q[WeightW-2]);
      end
      gain_exp = wgen_wbuf_wr_data_o.gain[k][GainW-1-:GainExpW];
      stream_at_limit[k] = gain_exp <= GainExpW'(ShiftedExpMax);
      gain_exp_zero[k] = (wgen_wbuf_wr_data_o.gain[k] != '0) && (gain_exp == '0);
    end
    any_weight = |stream_weight;
    rule_met   = |stream_rule_met;
  end

  // Every R meets its own Q
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i) inv_wgen_valid_i |-> join_ok)
  else $error("lgm_wgen_checker: R met a Q slot of another tone or no Q slot");

  // No Q slot is left without R
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i) !orphan)
  else $error("lgm_wgen_checker: Q slot reached the join without R");

  // The stream of the tone's largest part keeps the bit rule of the weight format
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
      wgen_wbuf_wr_valid_o && any_weight |-> rule_met)
  else $error("lgm_wgen_checker: no stream has a weight part with bit 12 different from its sign");

  // A stream that misses the bit rule sits at the row shift limit
  // The word does not carry the row shift, so only its effect on the gain exponent is checked.
  for (genvar k = 0; k < MaxStreams; k++) begin : g_stream
    assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
        wgen_wbuf_wr_valid_o && stream_weight[k] && !stream_rule_met[k] |-> stream_at_limit[k])
    else $error("lgm_wgen_checker: stream %0d misses the bit rule below the row shift limit", k);

    assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
        wgen_wbuf_wr_valid_o |-> !gain_exp_zero[k])
    else $error("lgm_wgen_checker: stream %0d has a gain code with exponent 0", k);
  end

  // A zero weight set has exponent 0
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
      wgen_wbuf_wr_valid_o && !any_weight |-> wgen_wbuf_wr_data_o.exponent == '0)
  else $error("lgm_wgen_checker: zero weight set with a nonzero exponent");

endmodule
