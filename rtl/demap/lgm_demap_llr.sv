// Scaled LLRs of one axis
module lgm_demap_llr
  import lgm_pkg::*;
  import lgm_back_pkg::*;
(
    input  logic                                                            clk,
    input  logic        [DemapLatency-1:DemapMetricStage]                   stage_valid_i,
    input  logic        [                   AxisBits-1:0][DemapMetricW-1:0] metric_q7_i,
    input  logic        [                   AxisBits-1:0]                   one_q7_i,
    input  logic        [                  AxisBitsW-1:0]                   bits_q7_i,
    input  logic        [                 DemapMantW-1:0]                   scale_mant_q7_i,
    input  logic signed [                ScaleShiftW-1:0]                   scale_shift_q7_i,
    input  logic                                                            scale_zero_q7_i,
    output logic        [                   AxisBits-1:0][        LlrW-1:0] llr_q9_o
);

  localparam int unsigned MetricW = DemapMetricW;
  localparam int unsigned ScaleMantW = DemapMantW;
  localparam int unsigned ProductW = ScaleMantW + MetricW;
  localparam int unsigned AmountW = 6;
  localparam int unsigned SatOffset = ScaleMantW - LlrW;

  // Scale the metrics, find the saturated ones from the metric alone
  // The mantissa is at least 2^11, so a metric at or above 2^(shift - 4) always saturates.
  // Below that, the product has no bit above shift + 7 and an 8-bit window of it is exact.
  logic [ AxisBits-1:0][ProductW-1:0] product_q8;
  logic [ AxisBits-1:0]               sat_q8;
  logic [ AxisBits-1:0]               one_q8;
  logic [AxisBitsW-1:0]               bits_q8;
  logic [  AmountW-1:0]               amount_q8;
  logic                               scale_zero_q8;
  logic [  MetricW-1:0]               sat_mask;
  logic [  AmountW-1:0]               amount;

  always_comb begin
    int shift;
    shift = int'(scale_shift_q7_i);
    for (int b = 0; b < MetricW; b++) sat_mask[b] = shift <= b + int'(SatOffset);
    if (shift < 0) amount = '0;
    else if (shift >= 2 ** AmountW) amount = '1;
    else amount = AmountW'(shift);
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[DemapMetricStage]) begin
      for (int j = 0; j < AxisBits; j++) begin
        product_q8[j] <= ProductW'(scale_mant_q7_i) * ProductW'(metric_q7_i[j]);
        sat_q8[j]     <= |(metric_q7_i[j] & sat_mask);
      end
      one_q8        <= one_q7_i;
      bits_q8       <= bits_q7_i;
      amount_q8     <= amount;
      scale_zero_q8 <= scale_zero_q7_i;
    end
  end

  // Take the 8-bit window, saturate and sign
  logic [AxisBits-1:0][LlrW-1:0] llr_q9;

  always_ff @(posedge clk) begin
    if (stage_valid_i[DemapLatency-1]) begin
      for (int j = 0; j < AxisBits; j++) begin
        logic [LlrW-1:0] window;
        logic saturated;
        window = LlrW'(product_q8[j] >> amount_q8);
        saturated = sat_q8[j] || window[LlrW-1];
        if (scale_zero_q8 || AxisBitsW'(j) >= bits_q8) begin
          llr_q9[j] <= '0;
        end else if (one_q8[j]) begin
          llr_q9[j] <= saturated ? {1'b1, (LlrW - 1)'(0)} : -window;
        end else begin
          llr_q9[j] <= saturated ? {1'b0, {(LlrW - 1) {1'b1}}} : window;
        end
      end
    end
  end

  assign llr_q9_o = llr_q9;

endmodule
