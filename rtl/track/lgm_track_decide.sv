// Detector verdict tests and correction
module lgm_track_decide
  import lgm_pkg::*;
  import lgm_track_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8
) (
    input  logic                                  clk,
    input  logic                                  rst_ni,
    input  logic                                  soft_reset_i,
    input  logic        [TrackVerdictLatency-2:6] stage_valid_i,
    input  logic                                  ok_v8_i,
    input  logic        [               TagW-1:0] tag_v8_i,
    input  logic signed [               ManW-1:0] corr_re_v8_i,
    input  logic signed [               ManW-1:0] corr_im_v8_i,
    input  logic signed [              FexpW-1:0] corr_exp_v8_i,
    input  logic                                  corr_zero_v8_i,
    input  tfloat_t                               ref_v8_i,
    input  tfloat_t                               corr_sq_v8_i,
    input  tfloat_t                               ref_sq_v8_i,
    input  tfloat_t                               thresh_energy_v8_i,
    input  tfloat_t                               gain_min_energy_v8_i,
    input  tfloat_t                               gain_max_energy_v8_i,
    input  tfloat_t                               window_corr_v8_i,
    input  tfloat_t                               window_energy_v8_i,
    input  logic        [               ManW-1:0] corr_sq_recip_v9_i,
    input  noise_var_t  [          MaxChains-1:0] noise_new_i,
    input  noise_var_t  [          MaxChains-1:0] noise_ref_i,
    input  logic        [          MaxChains-1:0] chain_mask_i,
    input  derate_t                               derate_v20_i,
    input  logic                                  residual_trip_v11_i,
    input  derate_t                               residual_derate_v11_i,
    input  logic                                  cells_trip_v19_i,
    output verdict_t                              verdict_o,
    output logic                                  sat_o
);

  // Correction format
  localparam int unsigned RecipShift = 2 * ManW - 1;
  localparam int unsigned CorrFracW = 14;
  localparam int unsigned RoundW = RawW + ManW;
  localparam int unsigned MaxRightShift = 40;
  localparam int unsigned MaxLeftShift = ManW - 1;
  localparam logic signed [SampleW-1:0] CorrOne = SampleW'(1 << CorrFracW);
  localparam int unsigned VerdictLatency = TrackVerdictLatency;
  localparam logic signed [RoundW-1:0] CorrMax = RoundW'(32767);
  localparam logic signed [RoundW-1:0] CorrMin = -RoundW'(32768);
  localparam logic signed [RoundW-1:0] HalfMax = RoundW'(65534);
  localparam logic signed [RoundW-1:0] HalfMin = -RoundW'(65537);
  localparam int unsigned DerateFracW = 8;
  localparam int unsigned DerateProdW = 2 * PacketDerateW;

  function automatic tprod_t multiply(input tfloat_t a, input tfloat_t b);
    tprod_t result;
    result = '0;
    result.zero = a.zero | b.zero;
    result.exponent = a.exponent + b.exponent;
    result.mantissa = RawW'(a.mantissa) * RawW'(b.mantissa);
    return result;
  endfunction

  // Convert a noise variance
  // Only the top 8 mantissa bits are kept, so that the low bits are constant zero.
  function automatic tfloat_t noise_float(input noise_var_t noise);
    tfloat_t result;
    tfloat_t short_float;
    result = '0;
    short_float = to_float(AccW'(noise.mantissa) << (ManW - NoiseMantissaW),
                           -FexpW'(ManW + 2 * int'(noise.exponent)));
    result.zero = short_float.zero;
    result.exponent = short_float.exponent;
    result.mantissa = {short_float.mantissa[ManW-1-:NoiseMantissaW], (ManW - NoiseMantissaW)'(0)};
    return result;
  endfunction

  // Round and saturate
  function automatic logic [SampleW:0] round_corr(input logic signed [RawW:0] value,
                                                  input logic signed [FexpW-1:0] shift);
    logic signed [ RoundW-1:0] wide;
    logic signed [SampleW+1:0] halved;
    logic                      saturated;
    logic signed [SampleW-1:0] result;
    int unsigned               amount;
    wide = '0;
    halved = '0;
    saturated = 1'b1;
    result = '0;
    amount = 0;
    if (shift >= 0) begin
      amount = (int'(shift) > MaxLeftShift) ? MaxLeftShift : int'(shift);
      wide   = RoundW'(value) <<< amount;
      if (wide > CorrMax) result = CorrMax[SampleW-1:0];
      else if (wide < CorrMin) result = CorrMin[SampleW-1:0];
      else begin
        result = SampleW'(wide);
        saturated = 1'b0;
      end
    end else begin
      // Shift by one bit less and add the rounding bit on 18 bits, because a full-width add
      // does not fit the cycle.
      amount = (-int'(shift) > MaxRightShift) ? MaxRightShift : -int'(shift);
      wide   = RoundW'(value) >>> (amount - 1);
      if (wide > HalfMax) result = CorrMax[SampleW-1:0];
      else if (wide < HalfMin) result = CorrMin[SampleW-1:0];
      else begin
        halved = (SampleW + 2)'(wide) + 1'b1;
        result = SampleW'(halved >>> 1);
        saturated = 1'b0;
      end
    end
    return {saturated, result};
  endfunction

  // Test correlation and gain
  logic                    ok_v9;
  logic        [ TagW-1:0] tag_v9;
  logic signed [ ManW-1:0] corr_re_v9;
  logic signed [ ManW-1:0] corr_im_v9;
  logic signed [FexpW-1:0] corr_exp_v9;
  logic                    corr_zero_v9;
  tfloat_t                 ref_v9;
  logic signed [FexpW-1:0] corr_sq_exp_v9;
  logic                    trip_corr_v9;
  logic                    trip_gain_v9;
  logic                    trip_corr_d9;
  logic                    trip_gain_d9;

  assign trip_corr_d9 = less_than(corr_sq_v8_i, thresh_energy_v8_i);
  assign trip_gain_d9 = less_than(
      corr_sq_v8_i, gain_min_energy_v8_i
  ) || less_than(
      gain_max_energy_v8_i, corr_sq_v8_i
  );

  always_ff @(posedge clk) begin
    if (stage_valid_i[7]) begin
      ok_v9 <= ok_v8_i;
      tag_v9 <= tag_v8_i;
      corr_re_v9 <= corr_re_v8_i;
      corr_im_v9 <= corr_im_v8_i;
      corr_exp_v9 <= corr_exp_v8_i;
      corr_zero_v9 <= corr_zero_v8_i;
      ref_v9 <= ref_v8_i;
      corr_sq_exp_v9 <= corr_sq_v8_i.exponent;
      trip_corr_v9 <= trip_corr_d9;
      trip_gain_v9 <= trip_gain_d9;
    end
  end

  // Start E_ref / |c|^2
  logic                    ok_v10;
  logic        [ TagW-1:0] tag_v10;
  logic signed [ ManW-1:0] corr_re_v10;
  logic signed [ ManW-1:0] corr_im_v10;
  logic signed [FexpW-1:0] corr_exp_v10;
  logic                    corr_zero_v10;
  logic                    ref_zero_v10;
  logic                    trip_corr_v10;
  logic                    trip_gain_v10;
  tparts_t                 gain_inverse_v10;
  tfloat_t                 recip_float;

  // Float the reciprocal
  assign recip_float = '{
          zero: 1'b0,
          exponent: -corr_sq_exp_v9 - FexpW'(RecipShift),
          mantissa: corr_sq_recip_v9_i
      };

  always_ff @(posedge clk) begin
    if (stage_valid_i[8]) begin
      ok_v10           <= ok_v9;
      tag_v10          <= tag_v9;
      corr_re_v10      <= corr_re_v9;
      corr_im_v10      <= corr_im_v9;
      corr_exp_v10     <= corr_exp_v9;
      corr_zero_v10    <= corr_zero_v9;
      ref_zero_v10     <= ref_v9.zero;
      trip_corr_v10    <= trip_corr_v9;
      trip_gain_v10    <= trip_gain_v9;
      gain_inverse_v10 <= multiply_parts(ref_v9, recip_float);
    end
  end

  // Compare the noise ratios
  logic                        ok_v11;
  logic        [     TagW-1:0] tag_v11;
  logic signed [     ManW-1:0] corr_re_v11;
  logic signed [     ManW-1:0] corr_im_v11;
  logic signed [    FexpW-1:0] corr_exp_v11;
  logic                        corr_zero_v11;
  logic                        ref_zero_v11;
  logic                        trip_corr_v11;
  logic                        trip_gain_v11;
  logic        [MaxChains-1:0] trip_noise_v11;
  tprod_t                      gain_inverse_v11;
  logic        [MaxChains-1:0] trip_noise_d11;

  // Noise test per chain
  for (genvar r = 0; r < MaxChains; r++) begin : gen_noise
    if (r < NUM_CHAINS) begin : gen_built
      tfloat_t noise_new_v8;
      tfloat_t noise_ref_v8;
      tprod_t  new_up_v9;
      tprod_t  ref_up_v9;
      tprod_t  new_down_v9;
      tprod_t  ref_down_v9;
      tfloat_t new_up_v10;
      tfloat_t ref_up_v10;
      tfloat_t new_down_v10;
      tfloat_t ref_down_v10;

      // Convert the noise variances
      always_ff @(posedge clk) begin
        if (stage_valid_i[6]) begin
          noise_new_v8 <= noise_float(noise_new_i[r]);
          noise_ref_v8 <= noise_float(noise_ref_i[r]);
        end
      end

      // Scale the variances
      // The 8-bit mantissas let each product fit one stage.
      always_ff @(posedge clk) begin
        if (stage_valid_i[7]) begin
          new_up_v9   <= multiply(noise_new_v8, ref_sq_v8_i);
          ref_up_v9   <= multiply(noise_ref_v8, window_corr_v8_i);
          new_down_v9 <= multiply(noise_new_v8, window_energy_v8_i);
          ref_down_v9 <= multiply(noise_ref_v8, corr_sq_v8_i);
        end
      end

      // Normalize the scaled variances
      always_ff @(posedge clk) begin
        if (stage_valid_i[8]) begin
          new_up_v10   <= normalize_product(new_up_v9);
          ref_up_v10   <= normalize_product(ref_up_v9);
          new_down_v10 <= normalize_product(new_down_v9);
          ref_down_v10 <= normalize_product(ref_down_v9);
        end
      end

      assign trip_noise_d11[r] = chain_mask_i[r] && (less_than(
          ref_up_v10, new_up_v10
      ) || less_than(
          new_down_v10, ref_down_v10
      ));
    end else begin : gen_zero
      logic unused_chain;

      assign unused_chain = ^{noise_new_i[r], noise_ref_i[r], chain_mask_i[r]};
      assign trip_noise_d11[r] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[9]) begin
      ok_v11           <= ok_v10;
      tag_v11          <= tag_v10;
      corr_re_v11      <= corr_re_v10;
      corr_im_v11      <= corr_im_v10;
      corr_exp_v11     <= corr_exp_v10;
      corr_zero_v11    <= corr_zero_v10;
      ref_zero_v11     <= ref_zero_v10;
      trip_corr_v11    <= trip_corr_v10;
      trip_gain_v11    <= trip_gain_v10;
      trip_noise_v11   <= trip_noise_d11;
      gain_inverse_v11 <= multiply_sum(gain_inverse_v10);
    end
  end

  // Decide the trip
  // verilator lint_off UNUSEDSIGNAL
  // The zero flag is never read, because a zero E_ref has already tripped the verdict.
  tfloat_t gain_inverse_next;
  // verilator lint_on UNUSEDSIGNAL

  assign gain_inverse_next = normalize(gain_inverse_v11);

  logic                    trip_v12;
  logic        [ TagW-1:0] tag_v12;
  logic signed [ ManW-1:0] corr_re_v12;
  logic signed [   ManW:0] corr_im_neg_v12;
  logic signed [FexpW-1:0] corr_exp_v12;
  logic signed [FexpW-1:0] gain_inverse_exp_v12;
  logic        [ ManW-1:0] gain_inverse_man_v12;
  derate_t                 residual_derate_v12;

  // Negate the imaginary part here, where the path is short, so that the product needs no
  // negation after its sum.
  always_ff @(posedge clk) begin
    if (stage_valid_i[10]) begin
      trip_v12         <= !ok_v11 || corr_zero_v11 || ref_zero_v11 || trip_corr_v11
          || trip_gain_v11 || trip_noise_v11 != '0 || residual_trip_v11_i;
      tag_v12 <= tag_v11;
      corr_re_v12 <= corr_re_v11;
      corr_im_neg_v12 <= -(ManW + 1)'(corr_im_v11);
      corr_exp_v12 <= corr_exp_v11;
      gain_inverse_exp_v12 <= gain_inverse_next.exponent;
      gain_inverse_man_v12 <= gain_inverse_next.mantissa;
      residual_derate_v12 <= residual_derate_v11_i;
    end
  end

  // Form the correction
  logic                    trip_v13;
  logic        [ TagW-1:0] tag_v13;
  logic signed [  PartW:0] corr_re_hi_v13;
  logic signed [  PartW:0] corr_re_lo_v13;
  logic signed [  PartW:0] corr_im_hi_v13;
  logic signed [  PartW:0] corr_im_lo_v13;
  logic signed [FexpW-1:0] corr_shift_v13;
  logic signed [  HalfW:0] gain_upper;
  logic signed [  HalfW:0] gain_lower;

  assign gain_upper = {1'b0, gain_inverse_man_v12[ManW-1:HalfW]};
  assign gain_lower = {1'b0, gain_inverse_man_v12[HalfW-1:0]};

  always_ff @(posedge clk) begin
    if (stage_valid_i[11]) begin
      trip_v13       <= trip_v12;
      tag_v13        <= tag_v12;
      corr_re_hi_v13 <= (PartW + 1)'(corr_re_v12) * (PartW + 1)'(gain_upper);
      corr_re_lo_v13 <= (PartW + 1)'(corr_re_v12) * (PartW + 1)'(gain_lower);
      corr_im_hi_v13 <= (PartW + 1)'(corr_im_neg_v12) * (PartW + 1)'(gain_upper);
      corr_im_lo_v13 <= (PartW + 1)'(corr_im_neg_v12) * (PartW + 1)'(gain_lower);
      corr_shift_v13 <= corr_exp_v12 + gain_inverse_exp_v12 + FexpW'(CorrFracW);
    end
  end

  logic                    trip_v14;
  logic        [ TagW-1:0] tag_v14;
  logic signed [   RawW:0] corr_re_v14;
  logic signed [   RawW:0] corr_im_v14;
  logic signed [FexpW-1:0] corr_shift_v14;

  always_ff @(posedge clk) begin
    if (stage_valid_i[12]) begin
      trip_v14       <= trip_v13;
      tag_v14        <= tag_v13;
      corr_re_v14    <= ((RawW + 1)'(corr_re_hi_v13) <<< HalfW) + (RawW + 1)'(corr_re_lo_v13);
      corr_im_v14    <= ((RawW + 1)'(corr_im_hi_v13) <<< HalfW) + (RawW + 1)'(corr_im_lo_v13);
      corr_shift_v14 <= corr_shift_v13;
    end
  end

  // Round to Q14
  // The stage 14 registers hold until the next detecting job reaches them, which is after this
  // verdict, so the rounding waits for the derate without a delay line.
  logic [SampleW:0] corr_re_rounded;
  logic [SampleW:0] corr_im_rounded;

  assign corr_re_rounded = round_corr(corr_re_v14, corr_shift_v14);
  assign corr_im_rounded = round_corr(corr_im_v14, corr_shift_v14);

  // Apply the residual derate
  // The stage 12 bin derate holds until the next job as well. The 9 x 9 product fits the last
  // stage beside the trip select.
  logic [DerateProdW-1:0] derate_product;

  assign derate_product = DerateProdW'(derate_v20_i) * DerateProdW'(residual_derate_v12);

  // Join the cell trip
  // The cell test ends in the last stages, so its trip joins the verdict only here.
  logic trip_d21;

  assign trip_d21 = trip_v14 || cells_trip_v19_i;

  always_ff @(posedge clk) begin
    if (stage_valid_i[VerdictLatency-2]) begin
      verdict_o.trip <= trip_d21;
      verdict_o.tag  <= tag_v14;
      if (trip_d21) begin
        verdict_o.corr.i <= CorrOne;
        verdict_o.corr.q <= '0;
        verdict_o.derate <= PacketDerateOne;
      end else begin
        verdict_o.corr.i <= corr_re_rounded[SampleW-1:0];
        verdict_o.corr.q <= corr_im_rounded[SampleW-1:0];
        verdict_o.derate <= derate_t'(derate_product >> DerateFracW);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) sat_o <= 1'b0;
    else if (soft_reset_i) sat_o <= 1'b0;
    else
      sat_o <= stage_valid_i[VerdictLatency-2] && !trip_d21
        && (corr_re_rounded[SampleW] || corr_im_rounded[SampleW]);
  end

endmodule
