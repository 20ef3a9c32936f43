// Demapper metric checker
module lgm_demap_metric_checker
  import lgm_pkg::*;
  import lgm_back_pkg::*;
(
    input logic                        clk,
    input logic [DemapMetricStage-1:1] stage_valid_i,
    input logic [                31:0] rho_scaled_q3,
    input logic [        SinrExpW-1:0] sinr_exp_q3,
    input logic                        ill_cond_q3,
    input logic                        ceiling_q4
);

  // Compare the scaled SINR with the ceiling as one wide value
  localparam int unsigned WideW = 80;

  logic expected;

  assign expected = ill_cond_q3
      && ((WideW'(rho_scaled_q3) << sinr_exp_q3) >= (WideW'(1) << (34 + LlrCeilingExp)));

  assert property (@(posedge clk) stage_valid_i[3] |=> ceiling_q4 == $past(expected))
  else $error("lgm_demap_metric_checker: LLR ceiling flag differs from the scaled SINR compare");

  cover property (@(posedge clk) stage_valid_i[3] && expected);

endmodule

bind lgm_demap_metric lgm_demap_metric_checker u_lgm_demap_metric_checker (
    .clk          (clk),
    .stage_valid_i(stage_valid_i),
    .rho_scaled_q3(rho_scaled_q3),
    .sinr_exp_q3  (sinr_exp_q[3]),
    .ill_cond_q3  (ill_cond_q[3]),
    .ceiling_q4   (ceiling_q4)
);
