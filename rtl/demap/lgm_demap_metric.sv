// Demapper metrics of one stream
module lgm_demap_metric
  import lgm_pkg::*;
  import lgm_back_pkg::*;
(
    input  logic                                                                clk,
    input  logic        [DemapMetricStage-1:1]                                  stage_valid_i,
    input  xhat_t                                                               x_hat_i,
    input  logic        [           SinrW-1:0]                                  sinr_i,
    input  logic                                                                ill_cond_i,
    input  logic        [       AxisBitsW-1:0]                                  bits_i_i,
    input  logic        [       AxisBitsW-1:0]                                  bits_q_i,
    input  logic        [     InvSpacingW-1:0]                                  inv_spacing_i,
    input  logic        [     EnergyMantW-1:0]                                  energy_mant_i,
    input  logic        [    EnergyShiftW-1:0]                                  energy_shift_i,
    input  logic        [       LlrScaleW-1:0]                                  llr_scale_i,
    input  logic        [         DerateW-1:0]                                  ill_derate_i,
    output logic        [         NumAxes-1:0][ AxisBits-1:0][DemapMetricW-1:0] metric_q7_o,
    output logic        [         NumAxes-1:0][ AxisBits-1:0]                   one_q7_o,
    output logic        [         NumAxes-1:0][AxisBitsW-1:0]                   bits_q7_o,
    output logic        [      DemapMantW-1:0]                                  scale_mant_q7_o,
    output logic signed [     ScaleShiftW-1:0]                                  scale_shift_q7_o,
    output logic                                                                scale_zero_q7_o
);

  // Position, distance and scale formats
  localparam int unsigned PosFracW = 10;
  localparam int unsigned PosW = 17;
  localparam int unsigned PosCut = 14;
  localparam int unsigned DistW = 16;
  localparam int unsigned PosProdW = XhatW + InvSpacingW + 1;
  localparam int unsigned PosRoundW = PosProdW - 13;
  localparam int unsigned MetricW = DemapMetricW;
  localparam int unsigned RhoW = SinrFracW + DerateW + 2;
  localparam int unsigned RhoScaledW = 32;
  localparam int unsigned RhoHalfW = RhoScaledW / 2;
  localparam int unsigned ScaleMantW = DemapMantW;
  localparam int unsigned ScaleHalfW = RhoHalfW + EnergyMantW;
  localparam int unsigned ScaleProdW = RhoScaledW + EnergyMantW;
  localparam int unsigned ScaleLenW = 6;
  localparam int ShiftBias = 69;

  // Unity derate, 1.0 in Q8
  localparam int unsigned DerateOne = 256;

  // Ceiling test bitlen(rho scaled) >= 35 + ce - e_s, and the exponent ce + 3 that goes with 2^31
  localparam int unsigned CeilingLen = 35;
  localparam int unsigned CeilingExpOffset = 3;
  localparam int unsigned CeilingMarginW = 6;

  typedef logic signed [PosW-1:0] pos_t;
  typedef logic [DistW-1:0] dist_t;
  typedef dist_t [AxisBits-1:0] axis_dist_t;
  typedef logic [AxisBits-1:0] axis_bits_t;

  // Round the product to 10 fraction bits and clip to the outermost points
  // Adding the last dropped bit to the shifted product keeps the add and compares narrow.
  function automatic pos_t axis_position(input logic signed [PosProdW-1:0] product,
                                         input logic [2:0] bits);
    logic signed [PosRoundW-1:0] rounded;
    logic signed [PosRoundW-1:0] limit;
    rounded = PosRoundW'(product >>> PosCut) + PosRoundW'($signed({1'b0, product[PosCut-1]}));
    limit   = (PosRoundW'(1) <<< (5'(bits) + 5'(PosFracW))) - PosRoundW'(2 ** PosFracW);
    if (rounded > limit) rounded = limit;
    if (rounded < -limit) rounded = -limit;
    return rounded[PosW-1:0];
  endfunction

  // Distance to the boundary of bit j, from the distance of bit j - 1
  function automatic dist_t fold_distance(input dist_t previous, input logic [2:0] bits,
                                          input logic [2:0] j);
    logic [DistW:0] boundary;
    boundary = (DistW + 1)'(1) << (5'(bits) - 5'(j) + 5'(PosFracW));
    return (boundary > (DistW + 1)'(previous)) ? DistW'(boundary - (DistW + 1)'(previous))
                                                : DistW'((DistW + 1)'(previous) - boundary);
  endfunction

  // Bit j is one where the previous distance is inside its boundary
  function automatic logic fold_one(input dist_t previous, input logic [2:0] bits,
                                    input logic [2:0] j);
    logic [DistW:0] boundary;
    boundary = (DistW + 1)'(1) << (5'(bits) - 5'(j) + 5'(PosFracW));
    return boundary > (DistW + 1)'(previous);
  endfunction

  // Look up the ceiling exponent of n = bits_i + bits_q, at most LlrCeilingExp on a flagged tone
  function automatic logic [CeilingExpW-1:0] ceiling_exponent(
      input logic [AxisBitsW-1:0] bits_i, input logic [AxisBitsW-1:0] bits_q, input logic ill_cond);
    logic [BitsW-1:0] index;
    logic [CeilingExpW-1:0] exponent;
    index = BitsW'(bits_i) + BitsW'(bits_q) - BitsW'(1);
    if (index > BitsW'(MaxBits - 1)) index = BitsW'(MaxBits - 1);
    exponent = LlrCeilingTable[index];
    if (ill_cond && exponent > CeilingExpW'(LlrCeilingExp)) exponent = CeilingExpW'(LlrCeilingExp);
    return exponent;
  endfunction

  // Max-log metric 2^-12 ((|t| + 2^10)^2 - e^2), evaluated with one small multiply
  function automatic logic [MetricW-1:0] metric(input dist_t distance);
    logic [DistW-PosFracW-2:0] whole;
    logic [DistW-1:0] offset;
    whole  = distance[DistW-1:PosFracW+1];
    offset = distance - (DistW'(whole) << PosFracW);
    return MetricW'((MetricW'(whole) + MetricW'(1)) * MetricW'(offset));
  endfunction

  // Multiply the axis values by 1/a, derate the SINR
  logic signed [  NumAxes-1:0][    PosProdW-1:0]                prod_q2;
  logic        [     RhoW-1:0]                                  rho_derated_q2;
  logic        [          4:2][ CeilingExpW-1:0]                ceiling_exp_q;
  logic        [          7:2][     NumAxes-1:0][AxisBitsW-1:0] bits_q;
  logic        [          6:2][    SinrExpW-1:0]                sinr_exp_q;
  logic        [          6:2][EnergyShiftW-1:0]                energy_shift_q;
  logic        [LlrScaleW-1:0]                                  llr_scale_q2;
  logic        [          4:2][ EnergyMantW-1:0]                energy_mant_q;
  logic        [    DerateW:0]                                  derate;
  logic        [ SinrExpW-1:0]                                  sinr_exp;
  logic        [SinrFracW-1:0]                                  sinr_frac;

  assign derate    = ill_cond_i ? (DerateW + 1)'(ill_derate_i) : (DerateW + 1)'(DerateOne);
  assign sinr_exp  = sinr_i[SinrW-1:SinrFracW];
  assign sinr_frac = sinr_i[SinrFracW-1:0];

  always_ff @(posedge clk) begin
    if (stage_valid_i[1]) begin
      prod_q2[0] <= PosProdW'(x_hat_i.i * $signed({1'b0, inv_spacing_i}));
      prod_q2[1] <= PosProdW'(x_hat_i.q * $signed({1'b0, inv_spacing_i}));
      rho_derated_q2 <= (sinr_exp == '0) ? '0 : RhoW'({1'b1, sinr_frac}) * RhoW'(derate);
      ceiling_exp_q[2] <= ceiling_exponent(bits_i_i, bits_q_i, ill_cond_i);
      bits_q[2] <= {bits_q_i, bits_i_i};
      sinr_exp_q[2] <= sinr_exp;
      energy_shift_q[2] <= energy_shift_i;
      llr_scale_q2 <= llr_scale_i;
      energy_mant_q[2] <= energy_mant_i;
    end
  end

  // Carry the per-tone constants
  for (genvar s = 3; s <= 7; s++) begin : g_delay
    always_ff @(posedge clk) begin
      if (stage_valid_i[s-1]) bits_q[s] <= bits_q[s-1];
    end

    if (s <= 6) begin : g_scale
      always_ff @(posedge clk) begin
        if (stage_valid_i[s-1]) energy_shift_q[s] <= energy_shift_q[s-1];
      end
    end

    if (s <= 6 && s != 5) begin : g_exp
      always_ff @(posedge clk) begin
        if (stage_valid_i[s-1]) sinr_exp_q[s] <= sinr_exp_q[s-1];
      end
    end

    if (s <= 4) begin : g_mant
      always_ff @(posedge clk) begin
        if (stage_valid_i[s-1]) energy_mant_q[s] <= energy_mant_q[s-1];
      end
    end
  end

  // Carry the ceiling exponent
  for (genvar s = 3; s <= 4; s++) begin : g_ceiling
    always_ff @(posedge clk) begin
      if (stage_valid_i[s-1]) ceiling_exp_q[s] <= ceiling_exp_q[s-1];
    end
  end

  // Round and clip the positions, apply the LLR scale, set the ceiling margin
  pos_t [NumAxes-1:0] pos_q3;
  logic [RhoScaledW-1:0] rho_scaled_q3;
  logic [CeilingMarginW-1:0] ceiling_margin_q3;

  always_ff @(posedge clk) begin
    if (stage_valid_i[2]) begin
      for (int a = 0; a < NumAxes; a++) pos_q3[a] <= axis_position(prod_q2[a], bits_q[2][a]);
      rho_scaled_q3 <= RhoScaledW'(rho_derated_q2) * RhoScaledW'(llr_scale_q2);
      ceiling_margin_q3 <= CeilingMarginW'(CeilingLen) + CeilingMarginW'(ceiling_exp_q[2])
          - CeilingMarginW'(sinr_exp_q[2]);
    end
  end

  // Fold two bits per stage
  axis_dist_t [   NumAxes-1:0]              dist_q4;
  axis_dist_t [   NumAxes-1:0]              dist_q5;
  axis_dist_t [   NumAxes-1:0]              dist_q6;
  axis_dist_t [   NumAxes-1:0]              dist_next4;
  axis_dist_t [   NumAxes-1:0]              dist_next5;
  axis_dist_t [   NumAxes-1:0]              dist_next6;
  axis_bits_t [           7:4][NumAxes-1:0] one_q;
  axis_bits_t [   NumAxes-1:0]              one_next4;
  axis_bits_t [   NumAxes-1:0]              one_next5;
  axis_bits_t [   NumAxes-1:0]              one_next6;
  logic       [ScaleHalfW-1:0]              scale_hi_q4;
  logic       [ScaleHalfW-1:0]              scale_lo_q4;
  logic       [ScaleProdW-1:0]              scale_q5;
  logic       [ScaleProdW-1:0]              scale_q6;
  logic       [ ScaleLenW-1:0]              scale_len;
  logic       [ ScaleLenW-1:0]              scale_len_q6;
  logic                                     ceiling;
  logic                                     ceiling_q4;

  always_comb begin
    for (int a = 0; a < NumAxes; a++) begin
      dist_next4[a]    = '0;
      one_next4[a]     = '0;
      dist_next4[a][0] = pos_q3[a][PosW-1] ? dist_t'(-pos_q3[a]) : dist_t'(pos_q3[a]);
      one_next4[a][0]  = pos_q3[a] > 0;
      dist_next4[a][1] = fold_distance(dist_next4[a][0], bits_q[3][a], 3'd1);
      one_next4[a][1]  = fold_one(dist_next4[a][0], bits_q[3][a], 3'd1);

      dist_next5[a]    = dist_q4[a];
      one_next5[a]     = one_q[4][a];
      dist_next5[a][2] = fold_distance(dist_q4[a][1], bits_q[4][a], 3'd2);
      one_next5[a][2]  = fold_one(dist_q4[a][1], bits_q[4][a], 3'd2);
      dist_next5[a][3] = fold_distance(dist_next5[a][2], bits_q[4][a], 3'd3);
      one_next5[a][3]  = fold_one(dist_next5[a][2], bits_q[4][a], 3'd3);

      dist_next6[a]    = dist_q5[a];
      one_next6[a]     = one_q[5][a];
      dist_next6[a][4] = fold_distance(dist_q5[a][3], bits_q[5][a], 3'd4);
      one_next6[a][4]  = fold_one(dist_q5[a][3], bits_q[5][a], 3'd4);
      dist_next6[a][5] = fold_distance(dist_next6[a][4], bits_q[5][a], 3'd5);
      one_next6[a][5]  = fold_one(dist_next6[a][4], bits_q[5][a], 3'd5);
    end

    scale_len = '0;
    for (int b = 0; b < ScaleProdW; b++) begin
      if (scale_q5[b]) scale_len = ScaleLenW'(b + 1);
    end

    // Test bitlen(rho scaled) against the margin, one constant compare per bit
    ceiling = 1'b0;
    for (int b = 0; b < RhoScaledW; b++) begin
      if (rho_scaled_q3[b] && b + 1 >= int'(ceiling_margin_q3)) ceiling = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[3]) begin
      dist_q4     <= dist_next4;
      one_q[4]    <= one_next4;
      scale_hi_q4 <= rho_scaled_q3[RhoScaledW-1:RhoHalfW] * energy_mant_q[3];
      scale_lo_q4 <= rho_scaled_q3[RhoHalfW-1:0] * energy_mant_q[3];
      ceiling_q4  <= ceiling;
    end
  end

  // Take 2^31 a2_mant and its exponent at the ceiling
  always_ff @(posedge clk) begin
    if (stage_valid_i[4]) begin
      dist_q5  <= dist_next5;
      one_q[5] <= one_next5;
      if (ceiling_q4) begin
        scale_q5      <= ScaleProdW'(energy_mant_q[4]) << (RhoScaledW - 1);
        sinr_exp_q[5] <= SinrExpW'(ceiling_exp_q[4]) + SinrExpW'(CeilingExpOffset);
      end else begin
        scale_q5      <= (ScaleProdW'(scale_hi_q4) << RhoHalfW) + ScaleProdW'(scale_lo_q4);
        sinr_exp_q[5] <= sinr_exp_q[4];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[5]) begin
      dist_q6      <= dist_next6;
      one_q[6]     <= one_next6;
      scale_q6     <= scale_q5;
      scale_len_q6 <= scale_len;
    end
  end

  // Form the metrics and the 12-bit scale mantissa
  logic        [    NumAxes-1:0][AxisBits-1:0][MetricW-1:0] metric_q7;
  logic        [ ScaleMantW-1:0]                            scale_mant_q7;
  logic signed [ScaleShiftW-1:0]                            scale_shift_q7;
  logic                                                     scale_zero_q7;

  always_ff @(posedge clk) begin
    if (stage_valid_i[6]) begin
      for (int a = 0; a < NumAxes; a++) begin
        for (int j = 0; j < AxisBits; j++) metric_q7[a][j] <= metric(dist_q6[a][j]);
      end
      one_q[7] <= one_q[6];
      scale_mant_q7 <= ScaleMantW'(scale_q6 >> (scale_len_q6 - ScaleLenW'(ScaleMantW)));
      scale_shift_q7 <= ScaleShiftW'(ShiftBias) + ScaleShiftW'(energy_shift_q[6])
          - ScaleShiftW'(sinr_exp_q[6]) - ScaleShiftW'(scale_len_q6);
      scale_zero_q7 <= (scale_q6 == '0) || (sinr_exp_q[6] == '0);
    end
  end

  assign metric_q7_o      = metric_q7;
  assign one_q7_o         = one_q[7];
  assign bits_q7_o        = bits_q[7];
  assign scale_mant_q7_o  = scale_mant_q7;
  assign scale_shift_q7_o = scale_shift_q7;
  assign scale_zero_q7_o  = scale_zero_q7;

endmodule
