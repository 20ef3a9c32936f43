// Weight product and quantization
module lgm_wgen_weights
  import lgm_pkg::*;
  import lgm_wgen_pkg::*;
(
    input  logic                                        clk,
    input  cplx24_t     [          MaxStreams-1:0][3:0] r_q1_i,
    input  cplx16_t     [           MaxChains-1:0][3:0] h_q1_i,
    input  logic signed [               WExpW-1:0]      exp_base_q1_i,
    output cplxw_t      [MaxStreams*MaxChains-1:0]      w_q9_o,
    output logic signed [                ExpW-1:0]      exponent_q9_o,
    output logic                                        exp_sat_q9_o
);

  localparam int unsigned NumParts = 2 * MaxStreams * MaxChains;
  localparam int unsigned NumGroups = 8;
  localparam int unsigned GroupSize = NumParts / NumGroups;
  localparam int unsigned ShiftW = WeightW + 1;
  localparam int signed WeightMax = 2 ** (WeightW - 1) - 1;
  localparam int signed ExpMax = 2 ** (ExpW - 1) - 1;
  localparam int signed ExpMin = -(2 ** (ExpW - 1));

  // Partial products of the upper and lower halves of R and their sums
  localparam int unsigned HiW = InvW - RSplitW;
  localparam int unsigned PartHiW = HiW + SampleW;
  localparam int unsigned PartLoW = RSplitW + 1 + SampleW;
  localparam int unsigned MergeW = PartHiW + 4;

  // Bring the sign count to exactly 14 significant bits for the largest part
  localparam int signed ScaleBase = GSumW - WeightW;
  localparam int unsigned ShiftAmountW = SignCountW + 1;

  // A part just below -1/2 that would round onto -1/2 is rounded down instead
  localparam int signed HalfBelow = -(2 ** (ShiftW - 2)) - 1;
  localparam int signed HalfBelowWeight = -(2 ** (WeightW - 2)) - 1;

  // Check configuration
  if (MergeW > 32 || PartLoW + 3 > 32) begin : g_bad_add_width
    $error("lgm_wgen_weights: an add of the weight sums is wider than 32 bits");
  end
  if (GSumW > MergeW + RSplitW) begin : g_bad_sum_width
    $error("lgm_wgen_weights: GSumW exceeds the merged sum");
  end

  logic [NumParts-1:0][GSumW-1:0] sum_q6;

  // Form the weights of every stream and chain
  for (genvar k = 0; k < MaxStreams; k++) begin : g_stream
    for (genvar r = 0; r < MaxChains; r++) begin : g_chain
      for (genvar part = 0; part < 2; part++) begin : g_part
        logic [3:0][1:0][PartHiW-1:0] hi_q2;
        logic [3:0][1:0][PartLoW-1:0] lo_q2;

        // Multiply by both halves of R, the terms of a real part being Re R Re h and Im R Im h
        for (genvar l = 0; l < 4; l++) begin : g_term
          logic signed [InvW-1:0] r_term0;
          logic signed [InvW-1:0] r_term1;
          logic signed [SampleW-1:0] h_term0;
          logic signed [SampleW-1:0] h_term1;

          assign r_term0 = (part == 0) ? r_q1_i[k][l].i : r_q1_i[k][l].q;
          assign r_term1 = (part == 0) ? r_q1_i[k][l].q : r_q1_i[k][l].i;
          assign h_term0 = h_q1_i[r][l].i;
          assign h_term1 = h_q1_i[r][l].q;

          always_ff @(posedge clk) begin
            hi_q2[l][0] <= PartHiW'($signed(r_term0[InvW-1:RSplitW]) * h_term0);
            hi_q2[l][1] <= PartHiW'($signed(r_term1[InvW-1:RSplitW]) * h_term1);
            lo_q2[l][0] <= PartLoW'($signed({1'b0, r_term0[RSplitW-1:0]}) * h_term0);
            lo_q2[l][1] <= PartLoW'($signed({1'b0, r_term1[RSplitW-1:0]}) * h_term1);
          end
        end

        logic [3:0][PartHiW:0] hi_q3;
        logic [3:0][PartLoW:0] lo_q3;

        // Add the two terms of each product, or subtract Re R Im h for an imaginary part
        always_ff @(posedge clk) begin
          for (int l = 0; l < 4; l++) begin
            if (part == 0) begin
              hi_q3[l] <= (PartHiW + 1)'($signed(
                  hi_q2[l][0]
              )) + (PartHiW + 1)'($signed(
                  hi_q2[l][1]
              ));
              lo_q3[l] <= (PartLoW + 1)'($signed(
                  lo_q2[l][0]
              )) + (PartLoW + 1)'($signed(
                  lo_q2[l][1]
              ));
            end else begin
              hi_q3[l] <= (PartHiW + 1)'($signed(
                  hi_q2[l][0]
              )) - (PartHiW + 1)'($signed(
                  hi_q2[l][1]
              ));
              lo_q3[l] <= (PartLoW + 1)'($signed(
                  lo_q2[l][0]
              )) - (PartLoW + 1)'($signed(
                  lo_q2[l][1]
              ));
            end
          end
        end

        logic [1:0][PartHiW+1:0] hi_q4;
        logic [1:0][PartLoW+1:0] lo_q4;
        logic [PartHiW+2:0] hi_q5;
        logic [PartLoW+2:0] lo_q5;
        logic [MergeW-1:0] merged;

        // Sum over the streams of R, high and low halves apart
        always_ff @(posedge clk) begin
          for (int m = 0; m < 2; m++) begin
            hi_q4[m] <= (PartHiW + 2)'($signed(hi_q3[2*m])) + (PartHiW + 2)'($signed(hi_q3[2*m+1]));
            lo_q4[m] <= (PartLoW + 2)'($signed(lo_q3[2*m])) + (PartLoW + 2)'($signed(lo_q3[2*m+1]));
          end
          hi_q5 <= (PartHiW + 3)'($signed(hi_q4[0])) + (PartHiW + 3)'($signed(hi_q4[1]));
          lo_q5 <= (PartLoW + 3)'($signed(lo_q4[0])) + (PartLoW + 3)'($signed(lo_q4[1]));
        end

        // Merge the carries of the low sum into the high sum
        assign merged = MergeW'($signed(hi_q5)) + MergeW'($signed(lo_q5) >>> RSplitW);

        always_ff @(posedge clk) begin
          sum_q6[2*(MaxChains*k+r)+part] <= GSumW'({merged, lo_q5[RSplitW-1:0]});
        end

        // Bits above the sum width are copies of its sign
        logic unused_merged;

        assign unused_merged = ^merged[MergeW-1:GSumW-RSplitW];
      end
    end
  end

  logic [NumGroups-1:0][GSumW-2:0] differ_q7;
  logic [NumGroups-1:0]            sign_q7;
  logic [ NumParts-1:0][GSumW-1:0] sum_q7;
  logic [          7:2][WExpW-1:0] exp_base_q;

  // Delay the exponent base to the scale stage
  always_ff @(posedge clk) begin
    exp_base_q[2] <= exp_base_q1_i;
    for (int s = 3; s <= 7; s++) exp_base_q[s] <= exp_base_q[s-1];
  end

  // Merge the bits that differ from each sign, in groups
  always_ff @(posedge clk) begin
    sum_q7 <= sum_q6;
    for (int g = 0; g < NumGroups; g++) begin
      logic [GSumW-2:0] group_differ;
      logic             group_sign;
      group_differ = '0;
      group_sign   = 1'b0;
      for (int n = GroupSize * g; n < GroupSize * (g + 1); n++) begin
        group_differ |= sum_q6[n][GSumW-2:0] ^ {(GSumW - 1) {sum_q6[n][GSumW-1]}};
        group_sign |= sum_q6[n][GSumW-1];
      end
      differ_q7[g] <= group_differ;
      sign_q7[g]   <= group_sign;
    end
  end

  logic [     GSumW-2:0]            differ;
  logic [SignCountW-1:0]            sign_count;
  logic [  NumParts-1:0][GSumW-1:0] sum_q8;
  logic [SignCountW-1:0]            sign_count_q8;
  logic                             zero_q8;
  logic [     WExpW-1:0]            exp_base_q8;

  // Merge the groups
  always_comb begin
    differ = '0;
    for (int g = 0; g < NumGroups; g++) differ |= differ_q7[g];
  end

  // Count redundant sign bits of the largest part
  always_comb begin
    sign_count = SignCountW'(GSumW - 1);
    for (int b = 0; b < GSumW - 1; b++) begin
      if (differ[b]) sign_count = SignCountW'(GSumW - 2 - b);
    end
  end

  always_ff @(posedge clk) begin
    sum_q8        <= sum_q7;
    sign_count_q8 <= sign_count;
    zero_q8       <= (differ == '0) && (sign_q7 == '0);
    exp_base_q8   <= exp_base_q[7];
  end

  logic signed [ShiftAmountW-1:0]             scale;
  logic        [    NumParts-1:0][ShiftW-1:0] shifted_q9;
  logic                                       round_q9;
  logic                                       zero_q9;
  logic signed [       WExpW-1:0]             exponent;

  assign scale    = ShiftAmountW'(ScaleBase) - $signed({1'b0, sign_count_q8});
  assign exponent = $signed(exp_base_q8) - WExpW'($signed({1'b0, sign_count_q8}));

  // Shift to 15 bits ahead of rounding, or left into place
  always_ff @(posedge clk) begin
    round_q9 <= (scale > 0);
    zero_q9  <= zero_q8;
    for (int n = 0; n < NumParts; n++) begin
      if (scale > 0) begin
        shifted_q9[n] <= ShiftW'($signed(sum_q8[n]) >>> (scale - 1));
      end else begin
        shifted_q9[n] <= ShiftW'($signed(sum_q8[n]) <<< (-scale));
      end
    end
  end

  // Clip the exponent
  always_ff @(posedge clk) begin
    exp_sat_q9_o <= 1'b0;
    if (zero_q8) begin
      exponent_q9_o <= '0;
    end else if (exponent > WExpW'(ExpMax)) begin
      exponent_q9_o <= ExpW'(ExpMax);
      exp_sat_q9_o  <= 1'b1;
    end else if (exponent < WExpW'(ExpMin)) begin
      exponent_q9_o <= ExpW'(ExpMin);
      exp_sat_q9_o  <= 1'b1;
    end else begin
      exponent_q9_o <= ExpW'(exponent);
    end
  end

  // Round half up, a carry to 8192 stays at 8191 and -1/2 is never reached from below
  always_comb begin
    for (int n = 0; n < NumParts; n++) begin
      logic signed [ShiftW:0] rounded;
      logic signed [WeightW-1:0] part;
      rounded = ($signed({shifted_q9[n][ShiftW-1], shifted_q9[n]}) + (ShiftW + 1)'(1)) >>> 1;
      if (zero_q9) part = '0;
      else if (!round_q9) part = WeightW'(shifted_q9[n]);
      else if (rounded > (ShiftW + 1)'(WeightMax)) part = WeightW'(WeightMax);
      else if ($signed(shifted_q9[n]) == ShiftW'(HalfBelow)) part = WeightW'(HalfBelowWeight);
      else part = WeightW'(rounded);
      if (n % 2 == 0) w_q9_o[n/2].i = part;
      else w_q9_o[n/2].q = part;
    end
  end

endmodule
