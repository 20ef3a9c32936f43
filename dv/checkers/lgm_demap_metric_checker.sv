// Demapper metric checker
module lgm_demap_metric_checker
  import lgm_pkg::*;
  import lgm_back_pkg::*;
(
    input logic                                       clk,
    input logic [DemapMetricStage-1:1]                stage_valid_i,
    input logic                                       ill_cond_i,
    input logic [                31:0]                rho_scaled_q3,
    input logic [        SinrExpW-1:0]                sinr_exp_q3,
    input logic [         NumAxes-1:0][AxisBitsW-1:0] bits_q3,
    input logic                                       ceiling_q4,
    input logic [        SinrExpW-1:0]                sinr_exp_q5
);

  // Compare the scaled SINR with the ceiling as one wide value
  localparam int unsigned WideW = 80;

  // Carry the flag beside the tone
  logic [3:2] ill_cond_q;

  always_ff @(posedge clk) begin
    if (stage_valid_i[1]) ill_cond_q[2] <= ill_cond_i;
    if (stage_valid_i[2]) ill_cond_q[3] <= ill_cond_q[2];
  end

  // Look up the ceiling exponent of the tone's n
  int unsigned bits;
  int unsigned index;
  int unsigned ceiling_exp;
  logic expected;

  always_comb begin
    bits = int'(bits_q3[0]) + int'(bits_q3[1]);
    index = (bits >= 1 && bits <= MaxBits) ? bits - 1 : MaxBits - 1;
    ceiling_exp = int'(LlrCeilingTable[index]);
    if (ill_cond_q[3] && ceiling_exp > LlrCeilingExp) ceiling_exp = LlrCeilingExp;
    expected = (WideW'(rho_scaled_q3) << sinr_exp_q3) >= (WideW'(1) << (34 + ceiling_exp));
  end

  // Carry the exponent that a stream at the ceiling takes
  logic [SinrExpW-1:0] expected_exp_q4;
  logic [SinrExpW-1:0] expected_exp_q5;

  always_ff @(posedge clk) begin
    if (stage_valid_i[3]) expected_exp_q4 <= SinrExpW'(ceiling_exp + 3);
    if (stage_valid_i[4]) expected_exp_q5 <= expected_exp_q4;
  end

  // Arm the checks once the pipeline has been seen empty
  // The module has no reset, so its stages hold random values until the unit's reset clears the
  // valids.
  logic armed_q = 1'b0;

  always_ff @(posedge clk) begin
    if (stage_valid_i == '0) armed_q <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!armed_q) stage_valid_i[3] |=> ceiling_q4 == $past(expected))
  else $error("lgm_demap_metric_checker: LLR ceiling flag differs from the scaled SINR compare");

  assert property (@(posedge clk) disable iff (!armed_q) stage_valid_i[4] && ceiling_q4 |=>
                   sinr_exp_q5 == expected_exp_q5)
  else $error("lgm_demap_metric_checker: a stream at the LLR ceiling took the wrong exponent");

  cover property (@(posedge clk) stage_valid_i[3] && expected && ill_cond_q[3]);
  cover property (@(posedge clk) stage_valid_i[3] && expected && !ill_cond_q[3]);

endmodule

bind lgm_demap_metric lgm_demap_metric_checker u_lgm_demap_metric_checker (
    .clk          (clk),
    .stage_valid_i(stage_valid_i),
    .ill_cond_i   (ill_cond_i),
    .rho_scaled_q3(rho_scaled_q3),
    .sinr_exp_q3  (sinr_exp_q[3]),
    .bits_q3      (bits_q[3]),
    .ceiling_q4   (ceiling_q4),
    .sinr_exp_q5  (sinr_exp_q[5])
);
