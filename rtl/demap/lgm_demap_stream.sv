// Max-log LLRs of one stream
module lgm_demap_stream
  import lgm_pkg::*;
  import lgm_back_pkg::*;
#(
    parameter int unsigned STAGES = DemapLatency
) (
    input  logic                               clk,
    input  logic  [        STAGES:1]           stage_valid_i,
    input  xhat_t                              x_hat_i,
    input  logic  [       SinrW-1:0]           sinr_i,
    input  logic                               ill_cond_i,
    input  logic  [   AxisBitsW-1:0]           bits_i_i,
    input  logic  [   AxisBitsW-1:0]           bits_q_i,
    input  logic  [ InvSpacingW-1:0]           inv_spacing_i,
    input  logic  [ EnergyMantW-1:0]           energy_mant_i,
    input  logic  [EnergyShiftW-1:0]           energy_shift_i,
    input  logic  [   LlrScaleW-1:0]           llr_scale_i,
    input  logic  [     DerateW-1:0]           ill_derate_i,
    output logic  [    AxisBits-1:0][LlrW-1:0] llr_i_o,
    output logic  [    AxisBits-1:0][LlrW-1:0] llr_q_o
);

  if (STAGES != DemapLatency) begin : g_bad_stages
    $error("lgm_demap_stream: STAGES differs from DemapLatency");
  end

  logic        [    NumAxes-1:0][ AxisBits-1:0][DemapMetricW-1:0] metric_llr_metric_q7;
  logic        [    NumAxes-1:0][ AxisBits-1:0]                   metric_llr_one_q7;
  logic        [    NumAxes-1:0][AxisBitsW-1:0]                   metric_llr_bits_q7;
  logic        [ DemapMantW-1:0]                                  metric_llr_scale_mant_q7;
  logic signed [ScaleShiftW-1:0]                                  metric_llr_scale_shift_q7;
  logic                                                           metric_llr_scale_zero_q7;
  logic        [    NumAxes-1:0][ AxisBits-1:0][        LlrW-1:0] llr_q9;

  // Fold the positions and form the metrics
  lgm_demap_metric u_metric (
      .clk             (clk),
      .stage_valid_i   (stage_valid_i[DemapMetricStage-1:1]),
      .x_hat_i         (x_hat_i),
      .sinr_i          (sinr_i),
      .ill_cond_i      (ill_cond_i),
      .bits_i_i        (bits_i_i),
      .bits_q_i        (bits_q_i),
      .inv_spacing_i   (inv_spacing_i),
      .energy_mant_i   (energy_mant_i),
      .energy_shift_i  (energy_shift_i),
      .llr_scale_i     (llr_scale_i),
      .ill_derate_i    (ill_derate_i),
      .metric_q7_o     (metric_llr_metric_q7),
      .one_q7_o        (metric_llr_one_q7),
      .bits_q7_o       (metric_llr_bits_q7),
      .scale_mant_q7_o (metric_llr_scale_mant_q7),
      .scale_shift_q7_o(metric_llr_scale_shift_q7),
      .scale_zero_q7_o (metric_llr_scale_zero_q7)
  );

  // Scale the metrics of each axis
  for (genvar a = 0; a < NumAxes; a++) begin : g_axis
    lgm_demap_llr u_llr (
        .clk             (clk),
        .stage_valid_i   (stage_valid_i[DemapLatency-1:DemapMetricStage]),
        .metric_q7_i     (metric_llr_metric_q7[a]),
        .one_q7_i        (metric_llr_one_q7[a]),
        .bits_q7_i       (metric_llr_bits_q7[a]),
        .scale_mant_q7_i (metric_llr_scale_mant_q7),
        .scale_shift_q7_i(metric_llr_scale_shift_q7),
        .scale_zero_q7_i (metric_llr_scale_zero_q7),
        .llr_q9_o        (llr_q9[a])
    );
  end

  assign llr_i_o = llr_q9[0];
  assign llr_q_o = llr_q9[1];

  logic unused_stage;
  assign unused_stage = stage_valid_i[DemapLatency];

endmodule
