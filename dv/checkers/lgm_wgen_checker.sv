// Weight generator checker
module lgm_wgen_checker
  import lgm_pkg::*;
(
    input logic                      clk,
    input logic                      rst_ni,
    input logic                      soft_reset_i,
    input logic                      inv_wgen_valid_i,
    input logic                      join_ok,
    input logic                      orphan,
    input logic                      out_blank,
    input logic   [StreamCountW-1:0] out_active,
    input logic                      wgen_wbuf_wr_valid_o,
    input wword_t                    wgen_wbuf_wr_data_o
);

  localparam int unsigned RowShiftMax = lgm_wgen_pkg::RowShiftMax;

  logic [StreamCountW-1:0] streams_q;
  logic                    any_weight;
  logic                    top_stream_found;
  logic [  MaxStreams-1:0] stream_weight;
  logic [  MaxStreams-1:0] stream_rule_met;
  logic [  MaxStreams-1:0] stream_zero;

  // Take the stream count of the slot being written
  always_ff @(posedge clk) begin
    streams_q <= out_blank ? '0 : out_active;
  end

  // Look for a part with bit 12 different from its sign in each stream
  always_comb begin
    top_stream_found = 1'b0;
    for (int k = 0; k < MaxStreams; k++) begin
      stream_weight[k]   = 1'b0;
      stream_rule_met[k] = 1'b0;
      for (int r = 0; r < MaxChains; r++) begin
        cplxw_t weight;
        weight = wgen_wbuf_wr_data_o.w[MaxChains*k+r];
        stream_weight[k] |= (weight.i != '0) || (weight.q != '0);
        stream_rule_met[k] |= (weight.i[WeightW-1] != weight.i[WeightW-2])
            || (weight.q[WeightW-1] != weight.q[WeightW-2]);
      end
      stream_zero[k] = !stream_weight[k] && (wgen_wbuf_wr_data_o.gain[k] == '0)
          && (wgen_wbuf_wr_data_o.sinr[k] == '0);
      if (stream_rule_met[k] && wgen_wbuf_wr_data_o.gain[k].row_shift == '0) begin
        top_stream_found = 1'b1;
      end
    end
    any_weight = |stream_weight;
  end

  // Every R meets its own Q
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i) inv_wgen_valid_i |-> join_ok)
  else $error("lgm_wgen_checker: R met a Q slot of another tone or no Q slot");

  // No Q slot is left without R
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i) !orphan)
  else $error("lgm_wgen_checker: Q slot reached the join without R");

  // The stream of the tone's largest part keeps the bit rule with no row shift
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
      wgen_wbuf_wr_valid_o && any_weight |-> top_stream_found)
  else $error("lgm_wgen_checker: no stream without a row shift meets the bit rule of the weights");

  for (genvar k = 0; k < MaxStreams; k++) begin : g_stream
    // A stream that misses the bit rule sits at the row shift limit
    assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
        wgen_wbuf_wr_valid_o && stream_weight[k] && !stream_rule_met[k]
        |-> wgen_wbuf_wr_data_o.gain[k].row_shift == GainShiftW'(RowShiftMax))
    else $error("lgm_wgen_checker: stream %0d misses the bit rule below the row shift limit", k);

    // The row shift stays within its limit
    assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
        wgen_wbuf_wr_valid_o |-> wgen_wbuf_wr_data_o.gain[k].row_shift <= GainShiftW'(RowShiftMax))
    else $error("lgm_wgen_checker: stream %0d has a row shift above the limit", k);

    // An active stream is never switched off by its c code
    assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
        wgen_wbuf_wr_valid_o && (k < 32'(streams_q)) |-> wgen_wbuf_wr_data_o.gain[k].exponent != '0)
    else $error("lgm_wgen_checker: active stream %0d has a c code with exponent 0", k);

    // A stream that is not active has no weights, SINR or gain
    assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
        wgen_wbuf_wr_valid_o && (k >= 32'(streams_q)) |-> stream_zero[k])
    else $error("lgm_wgen_checker: stream %0d is not active but has a weight, SINR or gain", k);

    // A zero weight set has no row shift
    assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
        wgen_wbuf_wr_valid_o && !any_weight |-> wgen_wbuf_wr_data_o.gain[k].row_shift == '0)
    else $error("lgm_wgen_checker: zero weight set with a row shift in stream %0d", k);
  end

  // A zero weight set has exponent 0
  assert property (@(posedge clk) disable iff (!rst_ni || soft_reset_i)
      wgen_wbuf_wr_valid_o && !any_weight |-> wgen_wbuf_wr_data_o.exponent == '0)
  else $error("lgm_wgen_checker: zero weight set with a nonzero exponent");

endmodule
