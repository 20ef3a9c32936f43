// Detector residual test
module lgm_track_residual
  import lgm_pkg::*;
  import lgm_track_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8
) (
    input  logic                           clk,
    input  logic                           valid_i,
    input  logic        [             9:0] stage_valid_i,
    input  logic signed [        AccW-1:0] corr_re_i,
    input  logic signed [        AccW-1:0] corr_im_i,
    input  logic signed [        AccW-1:0] ref_energy_i,
    input  logic signed [        AccW-1:0] new_energy_i,
    input  logic        [SampleCountW-1:0] active_samples_i,
    input  noise_var_t  [   MaxChains-1:0] noise_new_i,
    input  logic        [   MaxChains-1:0] chain_mask_i,
    output tfloat_t                        quota_v9_o,
    output logic                           trip_v11_o,
    output derate_t                        derate_v11_o
);

  // Cut and split format
  localparam int unsigned CutW = 28;
  localparam int unsigned SplitW = 14;
  localparam int unsigned ShiftW = $clog2(AccW);
  localparam int unsigned UpperW = CutW + 1 - SplitW;
  localparam int unsigned ProdW = 2 * SplitW;
  localparam int unsigned SumW = 32;
  localparam int unsigned ResidualW = 2 * CutW;
  localparam int unsigned LengthW = $clog2(ResidualW + 1);
  localparam int signed ResidualExp = -24;

  // Residual bins
  // Bin j holds the residual float under the exponent shifted down by j.
  localparam int unsigned Bins = 7;
  localparam int unsigned GapW = FexpW + 1;
  localparam derate_t [Bins-1:0] BinDerate = {
    derate_t'(128),
    derate_t'(170),
    derate_t'(204),
    derate_t'(227),
    derate_t'(240),
    derate_t'(248),
    derate_t'(252)
  };

  // Noise limit format
  // Each chain's term is m << (30 - 2e), split at bit NoiseLoW so that every compare stays
  // narrow.
  localparam int unsigned NoiseShift = 30;
  localparam int unsigned TermW = NoiseMantissaW + NoiseShift;
  localparam int unsigned NoiseLoW = 20;
  localparam int unsigned NoiseHiW = TermW - NoiseLoW;
  localparam int unsigned ChainCountW = $clog2(MaxChains + 1);
  localparam int unsigned LimitScaleW = SampleCountW + ChainCountW;
  localparam int signed NoiseExp = -38;

  typedef struct packed {
    logic [NoiseHiW-1:0] hi;
    logic [NoiseLoW-1:0] lo;
  } noise_term_t;

  // Pick the smaller noise term
  function automatic noise_term_t smaller_term(input noise_term_t a, input noise_term_t b);
    logic a_below;
    a_below = a.hi < b.hi || (a.hi == b.hi && a.lo < b.lo);
    return a_below ? a : b;
  endfunction

  // Count significant bits of the residual
  function automatic logic [LengthW-1:0] residual_length(input logic [ResidualW-1:0] value);
    logic [LengthW-1:0] length;
    length = '0;
    for (int b = 0; b < ResidualW; b++) begin
      if (value[b]) length = LengthW'(b + 1);
    end
    return length;
  endfunction

  // Cut the sums
  logic        [      ShiftW-1:0] cut_d1;
  logic        [      ShiftW-1:0] cut_v1;
  logic        [        CutW-1:0] ref_cut_v1;
  logic        [        CutW-1:0] new_cut_v1;
  logic signed [          CutW:0] corr_re_cut_v1;
  logic signed [          CutW:0] corr_im_cut_v1;
  tfloat_t                        ref_v1;
  logic        [SampleCountW-1:0] samples_v1;
  logic        [ ChainCountW-1:0] chain_count_v1;
  logic        [ ChainCountW-1:0] chain_count_d1;

  always_comb begin
    chain_count_d1 = '0;
    for (int r = 0; r < NUM_CHAINS; r++) begin
      chain_count_d1 = chain_count_d1 + ChainCountW'(chain_mask_i[r]);
    end
  end

  always_comb begin
    int unsigned length;
    length = bit_length(ref_energy_i);
    if (bit_length(new_energy_i) > length) length = bit_length(new_energy_i);
    cut_d1 = (length > CutW) ? ShiftW'(length - CutW) : '0;
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      cut_v1         <= cut_d1;
      ref_cut_v1     <= CutW'(ref_energy_i >> cut_d1);
      new_cut_v1     <= CutW'(new_energy_i >> cut_d1);
      corr_re_cut_v1 <= (CutW + 1)'(corr_re_i >>> cut_d1);
      corr_im_cut_v1 <= (CutW + 1)'(corr_im_i >>> cut_d1);
      ref_v1         <= to_float(ref_energy_i, '0);
      samples_v1     <= active_samples_i;
      chain_count_v1 <= chain_count_d1;
    end
  end

  // Form partial products
  // Each cut value is split at bit SplitW into a signed upper part and an unsigned lower part.
  logic        [ShiftW-1:0] cut_v2;
  logic        [ ProdW-1:0] energy_hh_v2;
  logic        [ ProdW-1:0] energy_hl_v2;
  logic        [ ProdW-1:0] energy_lh_v2;
  logic        [ ProdW-1:0] energy_ll_v2;
  logic        [   ProdW:0] corr_re_hh_v2;
  logic signed [   ProdW:0] corr_re_hl_v2;
  logic        [ ProdW-1:0] corr_re_ll_v2;
  logic        [   ProdW:0] corr_im_hh_v2;
  logic signed [   ProdW:0] corr_im_hl_v2;
  logic        [ ProdW-1:0] corr_im_ll_v2;
  tfloat_t                  ref_v2;
  tfloat_t                  scale_v2;

  logic        [SplitW-1:0] ref_upper;
  logic        [SplitW-1:0] ref_lower;
  logic        [SplitW-1:0] new_upper;
  logic        [SplitW-1:0] new_lower;
  logic signed [UpperW-1:0] corr_re_upper;
  logic signed [  SplitW:0] corr_re_lower;
  logic signed [UpperW-1:0] corr_im_upper;
  logic signed [  SplitW:0] corr_im_lower;

  assign ref_upper     = ref_cut_v1[CutW-1:SplitW];
  assign ref_lower     = ref_cut_v1[SplitW-1:0];
  assign new_upper     = new_cut_v1[CutW-1:SplitW];
  assign new_lower     = new_cut_v1[SplitW-1:0];
  assign corr_re_upper = corr_re_cut_v1[CutW:SplitW];
  assign corr_re_lower = {1'b0, corr_re_cut_v1[SplitW-1:0]};
  assign corr_im_upper = corr_im_cut_v1[CutW:SplitW];
  assign corr_im_lower = {1'b0, corr_im_cut_v1[SplitW-1:0]};

  always_ff @(posedge clk) begin
    if (stage_valid_i[0]) begin
      cut_v2        <= cut_v1;
      energy_hh_v2  <= ProdW'(ref_upper) * ProdW'(new_upper);
      energy_hl_v2  <= ProdW'(ref_upper) * ProdW'(new_lower);
      energy_lh_v2  <= ProdW'(ref_lower) * ProdW'(new_upper);
      energy_ll_v2  <= ProdW'(ref_lower) * ProdW'(new_lower);
      corr_re_hh_v2 <= (ProdW + 1)'((ProdW + 1)'(corr_re_upper) * (ProdW + 1)'(corr_re_upper));
      corr_re_hl_v2 <= (ProdW + 1)'(corr_re_upper) * (ProdW + 1)'(corr_re_lower);
      corr_re_ll_v2 <= ProdW'(corr_re_lower[SplitW-1:0]) * ProdW'(corr_re_lower[SplitW-1:0]);
      corr_im_hh_v2 <= (ProdW + 1)'((ProdW + 1)'(corr_im_upper) * (ProdW + 1)'(corr_im_upper));
      corr_im_hl_v2 <= (ProdW + 1)'(corr_im_upper) * (ProdW + 1)'(corr_im_lower);
      corr_im_ll_v2 <= ProdW'(corr_im_lower[SplitW-1:0]) * ProdW'(corr_im_lower[SplitW-1:0]);
      ref_v2        <= ref_v1;
      scale_v2      <= to_float(AccW'(LimitScaleW'(samples_v1) * LimitScaleW'(chain_count_v1)), '0);
    end
  end

  // Pair the products of each weight
  logic        [ShiftW-1:0] cut_v3;
  logic signed [ ProdW+1:0] upper_pair_v3;
  logic        [   ProdW:0] upper_single_v3;
  logic        [   ProdW:0] middle_energy_v3;
  logic signed [ ProdW+1:0] middle_corr_v3;
  logic signed [   ProdW:0] lower_pair_v3;
  logic        [ ProdW-1:0] lower_single_v3;
  tparts_t                  ref_scale_v3;

  always_ff @(posedge clk) begin
    if (stage_valid_i[1]) begin
      cut_v3           <= cut_v2;
      upper_pair_v3    <= (ProdW + 2)'(energy_hh_v2) - (ProdW + 2)'(corr_re_hh_v2);
      upper_single_v3  <= corr_im_hh_v2;
      middle_energy_v3 <= (ProdW + 1)'(energy_hl_v2) + (ProdW + 1)'(energy_lh_v2);
      middle_corr_v3   <= (ProdW + 2)'(corr_re_hl_v2) + (ProdW + 2)'(corr_im_hl_v2);
      lower_pair_v3    <= (ProdW + 1)'(energy_ll_v2) - (ProdW + 1)'(corr_re_ll_v2);
      lower_single_v3  <= corr_im_ll_v2;
      ref_scale_v3     <= multiply_parts(ref_v2, scale_v2);
    end
  end

  // Sum each weight
  logic        [ShiftW-1:0] cut_v4;
  logic signed [  SumW-1:0] upper_v4;
  logic signed [  SumW-1:0] middle_v4;
  logic signed [  SumW-1:0] lower_v4;
  tprod_t                   ref_scale_v4;

  always_ff @(posedge clk) begin
    if (stage_valid_i[2]) begin
      cut_v4       <= cut_v3;
      upper_v4     <= SumW'(upper_pair_v3) - SumW'(upper_single_v3);
      middle_v4    <= SumW'(middle_energy_v3) - (SumW'(middle_corr_v3) <<< 1);
      lower_v4     <= SumW'(lower_pair_v3) - SumW'(lower_single_v3);
      ref_scale_v4 <= multiply_sum(ref_scale_v3);
    end
  end

  // Join the lower and middle weights
  logic        [ShiftW-1:0] cut_v5;
  logic signed [  SumW-1:0] upper_v5;
  logic signed [  SumW-1:0] joined_hi_v5;
  logic        [SplitW-1:0] joined_lo_v5;
  tfloat_t                  ref_scale_v5;

  always_ff @(posedge clk) begin
    if (stage_valid_i[3]) begin
      cut_v5       <= cut_v4;
      upper_v5     <= upper_v4;
      joined_hi_v5 <= middle_v4 + (lower_v4 >>> SplitW);
      joined_lo_v5 <= lower_v4[SplitW-1:0];
      ref_scale_v5 <= normalize_product(ref_scale_v4);
    end
  end

  // Join the upper weight
  logic        [ShiftW-1:0] cut_v6;
  logic signed [  SumW-1:0] residual_hi_v6;
  logic        [  CutW-1:0] residual_lo_v6;

  always_ff @(posedge clk) begin
    if (stage_valid_i[4]) begin
      cut_v6         <= cut_v5;
      residual_hi_v6 <= upper_v5 + (joined_hi_v5 >>> SplitW);
      residual_lo_v6 <= {joined_hi_v5[SplitW-1:0], joined_lo_v5};
    end
  end

  // Measure the residual
  // A positive residual is below 2^56, so the upper part's low CutW bits hold all of it.
  logic                        positive_v7;
  logic signed [    FexpW-1:0] residual_exp_v7;
  logic        [ResidualW-1:0] residual_v7;
  logic        [  LengthW-1:0] residual_length_v7;
  logic        [ResidualW-1:0] residual_magnitude;

  assign residual_magnitude = {residual_hi_v6[CutW-1:0], residual_lo_v6};

  always_ff @(posedge clk) begin
    if (stage_valid_i[5]) begin
      positive_v7 <= !residual_hi_v6[SumW-1] && (residual_hi_v6 != '0 || residual_lo_v6 != '0);
      residual_exp_v7 <= FexpW'(2 * int'(cut_v6) + ResidualExp);
      residual_v7 <= residual_magnitude;
      residual_length_v7 <= residual_length(residual_magnitude);
    end
  end

  // Normalize the residual
  tfloat_t residual_v8;

  always_ff @(posedge clk) begin
    if (stage_valid_i[6]) begin
      residual_v8.zero <= !positive_v7;
      if (residual_length_v7 >= LengthW'(ManW)) begin
        residual_v8.exponent <= residual_exp_v7 + FexpW'(residual_length_v7 - LengthW'(ManW));
        residual_v8.mantissa <= ManW'(residual_v7 >> (residual_length_v7 - LengthW'(ManW)));
      end else begin
        residual_v8.exponent <= residual_exp_v7 - FexpW'(LengthW'(ManW) - residual_length_v7);
        residual_v8.mantissa <= ManW'(residual_v7 << (LengthW'(ManW) - residual_length_v7));
      end
    end
  end

  // Find the quietest taking-part chain
  // A chain that takes no part gets the largest term, so it never wins the compare. The noise
  // inputs are held from the job's first beat, so the compares start two cycles late and the
  // term is ready just when the limit product needs it.
  noise_term_t [MaxChains-1:0] term;

  for (genvar r = 0; r < MaxChains; r++) begin : gen_term
    if (r < NUM_CHAINS) begin : gen_built
      assign term[r] = chain_mask_i[r]
          ? TermW'(noise_new_i[r].mantissa) << (NoiseShift - 2 * int'(noise_new_i[r].exponent))
          : '1;
    end else begin : gen_absent
      logic unused_chain;

      assign unused_chain = ^{noise_new_i[r], chain_mask_i[r]};
      assign term[r]      = '1;
    end
  end

  if (MaxChains != 8) begin : gen_bad_chains
    $error("lgm_track_residual: the noise tree assumes 8 chains");
  end

  noise_term_t [MaxChains/2-1:0] noise_min_v3;
  noise_term_t [MaxChains/4-1:0] noise_min_v4;
  noise_term_t                   noise_min_v5;

  always_ff @(posedge clk) begin
    if (stage_valid_i[1]) begin
      for (int p = 0; p < MaxChains / 2; p++) begin
        noise_min_v3[p] <= smaller_term(term[2*p], term[2*p+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[2]) begin
      for (int p = 0; p < MaxChains / 4; p++) begin
        noise_min_v4[p] <= smaller_term(noise_min_v3[2*p], noise_min_v3[2*p+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[3]) noise_min_v5 <= smaller_term(noise_min_v4[0], noise_min_v4[1]);
  end

  // Normalize the smallest term
  tfloat_t noise_v6;

  always_ff @(posedge clk) begin
    if (stage_valid_i[4]) noise_v6 <= to_float(AccW'(noise_min_v5), FexpW'(NoiseExp));
  end

  // Scale the limit by the reference energy, the sample count and the chain count
  tparts_t quota_v7;
  tprod_t  quota_v8;
  tfloat_t quota_v9;

  always_ff @(posedge clk) begin
    if (stage_valid_i[5]) quota_v7 <= multiply_parts(ref_scale_v5, noise_v6);
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[6]) quota_v8 <= multiply_sum(quota_v7);
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[7]) quota_v9 <= normalize_product(quota_v8);
  end

  assign quota_v9_o = quota_v9;

  // Compare the limit with every bin
  // The residual float stays in its register until the next job, so it is read here directly.
  logic signed [GapW-1:0] gap;
  logic                   quota_below;
  logic        [Bins-1:0] above_v10;
  logic                   fixed_v10;

  assign gap         = GapW'(residual_v8.exponent) - GapW'(quota_v9.exponent);
  assign quota_below = quota_v9.mantissa < residual_v8.mantissa;

  always_ff @(posedge clk) begin
    if (stage_valid_i[8]) begin
      fixed_v10 <= quota_v9.zero || residual_v8.zero;
      for (int j = 0; j < Bins; j++) begin
        if (residual_v8.zero) above_v10[j] <= 1'b0;
        else if (quota_v9.zero) above_v10[j] <= 1'b1;
        else above_v10[j] <= gap > GapW'(j) || (gap == GapW'(j) && quota_below);
      end
    end
  end

  // Pick the trip and the bin derate
  derate_t bin_derate;

  always_comb begin
    bin_derate = BinDerate[Bins-1];
    for (int j = Bins - 1; j >= 0; j--) begin
      if (!above_v10[j]) bin_derate = BinDerate[j];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[9]) begin
      trip_v11_o   <= above_v10[Bins-1];
      derate_v11_o <= fixed_v10 ? PacketDerateOne : bin_derate;
    end
  end

endmodule
