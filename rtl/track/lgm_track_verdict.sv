// Detector verdict arithmetic
module lgm_track_verdict
  import lgm_pkg::*;
#(
    parameter int unsigned ACC_W = 44
) (
    input  logic                        clk,
    input  logic                        rst_ni,
    input  logic                        soft_reset_i,
    input  logic                        valid_i,
    input  logic                        ok_i,
    input  logic        [     TagW-1:0] tag_i,
    input  logic signed [    ACC_W-1:0] corr_re_i,
    input  logic signed [    ACC_W-1:0] corr_im_i,
    input  logic signed [    ACC_W-1:0] ref_energy_i,
    input  logic signed [    ACC_W-1:0] new_energy_i,
    input  logic        [         15:0] corr_thresh_i,
    input  logic        [         15:0] gain_min_i,
    input  logic        [         15:0] gain_max_i,
    input  logic        [         15:0] snr_window_i,
    input  noise_var_t  [MaxChains-1:0] noise_new_i,
    input  noise_var_t  [MaxChains-1:0] noise_ref_i,
    input  logic        [MaxChains-1:0] chain_mask_i,
    output logic                        verdict_valid_o,
    output verdict_t                    verdict_o,
    output logic                        sat_o
);

  // Float format of the verdict path
  localparam int unsigned ManW = 18;
  localparam int unsigned FexpW = 10;
  localparam int unsigned RawW = 2 * ManW;
  localparam int unsigned RecipShift = 2 * ManW - 1;
  localparam int unsigned CorrFracW = 14;
  localparam int unsigned RoundW = RawW + ManW;
  localparam int unsigned MaxRightShift = 40;
  localparam int unsigned MaxLeftShift = ManW - 1;
  localparam logic signed [SampleW-1:0] CorrOne = SampleW'(1 << CorrFracW);
  localparam int unsigned VerdictLatency = 12;
  localparam logic signed [RoundW-1:0] CorrMax = RoundW'(32767);
  localparam logic signed [RoundW-1:0] CorrMin = -RoundW'(32768);
  localparam logic signed [RoundW-1:0] HalfMax = RoundW'(65534);
  localparam logic signed [RoundW-1:0] HalfMin = -RoundW'(65537);

  // Positive value mantissa * 2^exponent, mantissa in [2^17, 2^18) unless zero
  typedef struct packed {
    logic                    zero;
    logic signed [FexpW-1:0] exponent;
    logic [ManW-1:0]         mantissa;
  } tfloat_t;

  // Product of two floats before normalization
  typedef struct packed {
    logic                    zero;
    logic signed [FexpW-1:0] exponent;
    logic [RawW-1:0]         mantissa;
  } tprod_t;

  // Count significant bits
  function automatic int unsigned bit_length(input logic [ACC_W-1:0] value);
    int unsigned length;
    length = 0;
    for (int b = 0; b < ACC_W; b++) begin
      if (value[b]) length = b + 1;
    end
    return length;
  endfunction

  // Normalize an unsigned integer times 2^exponent
  function automatic tfloat_t to_float(input logic [ACC_W-1:0] value,
                                       input logic signed [FexpW-1:0] exponent);
    tfloat_t result;
    int unsigned length;
    result = '0;
    length = bit_length(value);
    result.zero = length == 0;
    if (length == 0) begin
      result.exponent = '0;
      result.mantissa = '0;
    end else if (length >= ManW) begin
      result.exponent = exponent + FexpW'(length - ManW);
      result.mantissa = ManW'(value >> (length - ManW));
    end else begin
      result.exponent = exponent - FexpW'(ManW - length);
      result.mantissa = ManW'(value << (ManW - length));
    end
    return result;
  endfunction

  function automatic tprod_t multiply(input tfloat_t a, input tfloat_t b);
    tprod_t result;
    result = '0;
    result.zero = a.zero | b.zero;
    result.exponent = a.exponent + b.exponent;
    result.mantissa = RawW'(a.mantissa) * RawW'(b.mantissa);
    return result;
  endfunction

  function automatic tfloat_t normalize(input tprod_t product);
    tfloat_t result;
    result = to_float(ACC_W'(product.mantissa), product.exponent);
    result.zero = result.zero | product.zero;
    return result;
  endfunction

  // Compare two floats, zero below every positive value
  function automatic logic less_than(input tfloat_t a, input tfloat_t b);
    logic result;
    result = 1'b0;
    if (a.zero) result = !b.zero;
    else if (b.zero) result = 1'b0;
    else if (a.exponent != b.exponent) result = a.exponent < b.exponent;
    else result = a.mantissa < b.mantissa;
    return result;
  endfunction

  // Build the noise float from its 8-bit mantissa, so that the low mantissa bits are constant zero.
  function automatic tfloat_t noise_float(input noise_var_t noise);
    tfloat_t result;
    tfloat_t short_float;
    result = '0;
    short_float =
        to_float(ACC_W'(noise.mantissa) << (ManW - 8), -FexpW'(ManW + 2 * int'(noise.exponent)));
    result.zero = short_float.zero;
    result.exponent = short_float.exponent;
    result.mantissa = {short_float.mantissa[ManW-1-:8], (ManW - 8)'(0)};
    return result;
  endfunction

  // Round half up by a signed power of two and saturate to 16 bits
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

  logic                             ok_v1;
  logic        [          TagW-1:0] tag_v1;
  logic signed [          ManW-1:0] corr_re_v1;
  logic signed [          ManW-1:0] corr_im_v1;
  logic signed [         FexpW-1:0] corr_exp_v1;
  logic                             corr_zero_v1;
  tfloat_t                          ref_v1;
  tfloat_t                          new_v1;

  logic signed [         FexpW-1:0] corr_exp_next;
  logic signed [          ManW-1:0] corr_re_shifted;
  logic signed [          ManW-1:0] corr_im_shifted;
  logic        [VerdictLatency-1:0] valid_q;

  // Normalize the accumulated sums
  always_comb begin
    logic [FexpW-1:0] re_length;
    logic [FexpW-1:0] im_length;
    re_length = FexpW'(bit_length(corr_re_i[ACC_W-1] ? ~corr_re_i : corr_re_i));
    im_length = FexpW'(bit_length(corr_im_i[ACC_W-1] ? ~corr_im_i : corr_im_i));
    corr_exp_next = $signed((re_length > im_length) ? re_length : im_length) - FexpW'(ManW - 1);
  end

  assign corr_re_shifted = ManW'((corr_exp_next >= 0) ? corr_re_i >>> corr_exp_next
                                                      : corr_re_i <<< -corr_exp_next);
  assign corr_im_shifted = ManW'((corr_exp_next >= 0) ? corr_im_i >>> corr_exp_next
                                                      : corr_im_i <<< -corr_exp_next);

  tfloat_t ref_d1;
  tfloat_t new_d1;

  assign ref_d1 = to_float(ref_energy_i, '0);
  assign new_d1 = to_float(new_energy_i, '0);

  always_ff @(posedge clk) begin
    if (valid_i) begin
      ok_v1        <= ok_i;
      tag_v1       <= tag_i;
      corr_re_v1   <= corr_re_shifted;
      corr_im_v1   <= corr_im_shifted;
      corr_exp_v1  <= corr_exp_next;
      corr_zero_v1 <= corr_re_i == '0 && corr_im_i == '0;
      ref_v1       <= ref_d1;
      new_v1       <= new_d1;
    end
  end

  // Square the correlation and form the energy products
  logic                    ok_v2;
  logic        [ TagW-1:0] tag_v2;
  logic signed [ ManW-1:0] corr_re_v2;
  logic signed [ ManW-1:0] corr_im_v2;
  logic signed [FexpW-1:0] corr_exp_v2;
  logic                    corr_zero_v2;
  tfloat_t                 ref_v2;
  logic        [ RawW-1:0] corr_re_sq_v2;
  logic        [ RawW-1:0] corr_im_sq_v2;
  tprod_t                  ref_sq_v2;
  tprod_t                  ref_new_v2;

  tprod_t                  ref_sq_d2;
  tprod_t                  ref_new_d2;

  assign ref_sq_d2  = multiply(ref_v1, ref_v1);
  assign ref_new_d2 = multiply(ref_v1, new_v1);

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      ok_v2         <= ok_v1;
      tag_v2        <= tag_v1;
      corr_re_v2    <= corr_re_v1;
      corr_im_v2    <= corr_im_v1;
      corr_exp_v2   <= corr_exp_v1;
      corr_zero_v2  <= corr_zero_v1;
      ref_v2        <= ref_v1;
      corr_re_sq_v2 <= RawW'(corr_re_v1 * corr_re_v1);
      corr_im_sq_v2 <= RawW'(corr_im_v1 * corr_im_v1);
      ref_sq_v2     <= ref_sq_d2;
      ref_new_v2    <= ref_new_d2;
    end
  end

  // Add the squares and normalize the energy products
  logic                    ok_v3;
  logic        [ TagW-1:0] tag_v3;
  logic signed [ ManW-1:0] corr_re_v3;
  logic signed [ ManW-1:0] corr_im_v3;
  logic signed [FexpW-1:0] corr_exp_v3;
  logic                    corr_zero_v3;
  tfloat_t                 ref_v3;
  logic        [ RawW-1:0] corr_sq_v3;
  tfloat_t                 ref_sq_v3;
  tfloat_t                 ref_new_v3;

  tfloat_t                 ref_sq_d3;
  tfloat_t                 ref_new_d3;

  assign ref_sq_d3  = normalize(ref_sq_v2);
  assign ref_new_d3 = normalize(ref_new_v2);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      ok_v3        <= ok_v2;
      tag_v3       <= tag_v2;
      corr_re_v3   <= corr_re_v2;
      corr_im_v3   <= corr_im_v2;
      corr_exp_v3  <= corr_exp_v2;
      corr_zero_v3 <= corr_zero_v2;
      ref_v3       <= ref_v2;
      corr_sq_v3   <= corr_re_sq_v2 + corr_im_sq_v2;
      ref_sq_v3    <= ref_sq_d3;
      ref_new_v3   <= ref_new_d3;
    end
  end

  // Normalize |c|^2 and convert the windows
  logic                    ok_v4;
  logic        [ TagW-1:0] tag_v4;
  logic signed [ ManW-1:0] corr_re_v4;
  logic signed [ ManW-1:0] corr_im_v4;
  logic signed [FexpW-1:0] corr_exp_v4;
  logic                    corr_zero_v4;
  tfloat_t                 ref_v4;
  tfloat_t                 corr_sq_v4;
  tfloat_t                 ref_sq_v4;
  tfloat_t                 ref_new_v4;
  tfloat_t                 thresh_v4;
  tfloat_t                 gain_min_v4;
  tfloat_t                 gain_max_v4;
  tfloat_t                 window_v4;

  tfloat_t                 corr_sq_d4;
  tfloat_t                 thresh_d4;
  tfloat_t                 gain_min_d4;
  tfloat_t                 gain_max_d4;
  tfloat_t                 window_d4;

  assign corr_sq_d4  = to_float(ACC_W'(corr_sq_v3), corr_exp_v3 <<< 1);
  assign thresh_d4   = to_float(ACC_W'(corr_thresh_i), -FexpW'(16));
  assign gain_min_d4 = to_float(ACC_W'(gain_min_i), -FexpW'(12));
  assign gain_max_d4 = to_float(ACC_W'(gain_max_i), -FexpW'(12));
  assign window_d4   = to_float(ACC_W'(snr_window_i), -FexpW'(12));

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      ok_v4        <= ok_v3;
      tag_v4       <= tag_v3;
      corr_re_v4   <= corr_re_v3;
      corr_im_v4   <= corr_im_v3;
      corr_exp_v4  <= corr_exp_v3;
      corr_zero_v4 <= corr_zero_v3;
      ref_v4       <= ref_v3;
      corr_sq_v4   <= corr_sq_d4;
      ref_sq_v4    <= ref_sq_v3;
      ref_new_v4   <= ref_new_v3;
      thresh_v4    <= thresh_d4;
      gain_min_v4  <= gain_min_d4;
      gain_max_v4  <= gain_max_d4;
      window_v4    <= window_d4;
    end
  end

  // Scale by the thresholds
  logic                    ok_v5;
  logic        [ TagW-1:0] tag_v5;
  logic signed [ ManW-1:0] corr_re_v5;
  logic signed [ ManW-1:0] corr_im_v5;
  logic signed [FexpW-1:0] corr_exp_v5;
  logic                    corr_zero_v5;
  tfloat_t                 ref_v5;
  tfloat_t                 corr_sq_v5;
  tfloat_t                 ref_sq_v5;
  tprod_t                  thresh_energy_v5;
  tprod_t                  gain_min_energy_v5;
  tprod_t                  gain_max_energy_v5;
  tprod_t                  window_corr_v5;
  tprod_t                  window_energy_v5;

  tprod_t                  thresh_energy_d5;
  tprod_t                  gain_min_energy_d5;
  tprod_t                  gain_max_energy_d5;
  tprod_t                  window_corr_d5;
  tprod_t                  window_energy_d5;

  assign thresh_energy_d5 = multiply(thresh_v4, ref_new_v4);
  assign gain_min_energy_d5 = multiply(gain_min_v4, ref_sq_v4);
  assign gain_max_energy_d5 = multiply(gain_max_v4, ref_sq_v4);
  assign window_corr_d5 = multiply(window_v4, corr_sq_v4);
  assign window_energy_d5 = multiply(window_v4, ref_sq_v4);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      ok_v5              <= ok_v4;
      tag_v5             <= tag_v4;
      corr_re_v5         <= corr_re_v4;
      corr_im_v5         <= corr_im_v4;
      corr_exp_v5        <= corr_exp_v4;
      corr_zero_v5       <= corr_zero_v4;
      ref_v5             <= ref_v4;
      corr_sq_v5         <= corr_sq_v4;
      ref_sq_v5          <= ref_sq_v4;
      thresh_energy_v5   <= thresh_energy_d5;
      gain_min_energy_v5 <= gain_min_energy_d5;
      gain_max_energy_v5 <= gain_max_energy_d5;
      window_corr_v5     <= window_corr_d5;
      window_energy_v5   <= window_energy_d5;
    end
  end

  // Start the reciprocal of |c|^2
  logic [ManW-1:0] corr_sq_recip_v8;

  lgm_recip #(
      .IW   (ManW),
      .OW   (ManW),
      .SEEDW(10)
  ) u_recip (
      .clk (clk),
      .en_i(1'b1),
      .x_i (corr_sq_v4.mantissa),
      .r_o (corr_sq_recip_v8)
  );

  // Normalize the scaled products and convert the noise variances
  logic                        ok_v6;
  logic        [     TagW-1:0] tag_v6;
  logic signed [     ManW-1:0] corr_re_v6;
  logic signed [     ManW-1:0] corr_im_v6;
  logic signed [    FexpW-1:0] corr_exp_v6;
  logic                        corr_zero_v6;
  tfloat_t                     ref_v6;
  tfloat_t                     corr_sq_v6;
  tfloat_t                     ref_sq_v6;
  tfloat_t                     thresh_energy_v6;
  tfloat_t                     gain_min_energy_v6;
  tfloat_t                     gain_max_energy_v6;
  tfloat_t                     window_corr_v6;
  tfloat_t                     window_energy_v6;
  tfloat_t     [MaxChains-1:0] noise_new_v6;
  tfloat_t     [MaxChains-1:0] noise_ref_v6;

  tfloat_t                     thresh_energy_d6;
  tfloat_t                     gain_min_energy_d6;
  tfloat_t                     gain_max_energy_d6;
  tfloat_t                     window_corr_d6;
  tfloat_t                     window_energy_d6;

  tfloat_t     [MaxChains-1:0] noise_new_d6;
  tfloat_t     [MaxChains-1:0] noise_ref_d6;

  assign thresh_energy_d6 = normalize(thresh_energy_v5);
  assign gain_min_energy_d6 = normalize(gain_min_energy_v5);
  assign gain_max_energy_d6 = normalize(gain_max_energy_v5);
  assign window_corr_d6 = normalize(window_corr_v5);
  assign window_energy_d6 = normalize(window_energy_v5);

  for (genvar r = 0; r < MaxChains; r++) begin : gen_noise_float
    assign noise_new_d6[r] = noise_float(noise_new_i[r]);
    assign noise_ref_d6[r] = noise_float(noise_ref_i[r]);
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      ok_v6              <= ok_v5;
      tag_v6             <= tag_v5;
      corr_re_v6         <= corr_re_v5;
      corr_im_v6         <= corr_im_v5;
      corr_exp_v6        <= corr_exp_v5;
      corr_zero_v6       <= corr_zero_v5;
      ref_v6             <= ref_v5;
      corr_sq_v6         <= corr_sq_v5;
      ref_sq_v6          <= ref_sq_v5;
      thresh_energy_v6   <= thresh_energy_d6;
      gain_min_energy_v6 <= gain_min_energy_d6;
      gain_max_energy_v6 <= gain_max_energy_d6;
      window_corr_v6     <= window_corr_d6;
      window_energy_v6   <= window_energy_d6;
      noise_new_v6       <= noise_new_d6;
      noise_ref_v6       <= noise_ref_d6;
    end
  end

  // Scale the noise variances
  logic                        ok_v7;
  logic        [     TagW-1:0] tag_v7;
  logic signed [     ManW-1:0] corr_re_v7;
  logic signed [     ManW-1:0] corr_im_v7;
  logic signed [    FexpW-1:0] corr_exp_v7;
  logic                        corr_zero_v7;
  tfloat_t                     ref_v7;
  logic signed [    FexpW-1:0] corr_sq_exp_v7;
  logic                        trip_corr_v7;
  logic                        trip_gain_v7;
  tprod_t      [MaxChains-1:0] new_up_v7;
  tprod_t      [MaxChains-1:0] ref_up_v7;
  tprod_t      [MaxChains-1:0] new_down_v7;
  tprod_t      [MaxChains-1:0] ref_down_v7;
  logic                        trip_corr_d7;
  logic                        trip_gain_d7;
  tprod_t      [MaxChains-1:0] new_up_d7;
  tprod_t      [MaxChains-1:0] ref_up_d7;
  tprod_t      [MaxChains-1:0] new_down_d7;
  tprod_t      [MaxChains-1:0] ref_down_d7;

  assign trip_corr_d7 = less_than(corr_sq_v6, thresh_energy_v6);
  assign trip_gain_d7 = less_than(
      corr_sq_v6, gain_min_energy_v6
  ) || less_than(
      gain_max_energy_v6, corr_sq_v6
  );

  for (genvar r = 0; r < MaxChains; r++) begin : gen_noise_scale
    assign new_up_d7[r]   = multiply(noise_new_v6[r], ref_sq_v6);
    assign ref_up_d7[r]   = multiply(noise_ref_v6[r], window_corr_v6);
    assign new_down_d7[r] = multiply(noise_new_v6[r], window_energy_v6);
    assign ref_down_d7[r] = multiply(noise_ref_v6[r], corr_sq_v6);
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      ok_v7 <= ok_v6;
      tag_v7 <= tag_v6;
      corr_re_v7 <= corr_re_v6;
      corr_im_v7 <= corr_im_v6;
      corr_exp_v7 <= corr_exp_v6;
      corr_zero_v7 <= corr_zero_v6;
      ref_v7 <= ref_v6;
      corr_sq_exp_v7 <= corr_sq_v6.exponent;
      trip_corr_v7 <= trip_corr_d7;
      trip_gain_v7 <= trip_gain_d7;
      new_up_v7 <= new_up_d7;
      ref_up_v7 <= ref_up_d7;
      new_down_v7 <= new_down_d7;
      ref_down_v7 <= ref_down_d7;
    end
  end

  // Normalize the scaled noise variances
  logic                        ok_v8;
  logic        [     TagW-1:0] tag_v8;
  logic signed [     ManW-1:0] corr_re_v8;
  logic signed [     ManW-1:0] corr_im_v8;
  logic signed [    FexpW-1:0] corr_exp_v8;
  logic                        corr_zero_v8;
  tfloat_t                     ref_v8;
  logic signed [    FexpW-1:0] corr_sq_exp_v8;
  logic                        trip_corr_v8;
  logic                        trip_gain_v8;
  tfloat_t     [MaxChains-1:0] new_up_v8;
  tfloat_t     [MaxChains-1:0] ref_up_v8;
  tfloat_t     [MaxChains-1:0] new_down_v8;
  tfloat_t     [MaxChains-1:0] ref_down_v8;
  tfloat_t     [MaxChains-1:0] new_up_d8;
  tfloat_t     [MaxChains-1:0] ref_up_d8;
  tfloat_t     [MaxChains-1:0] new_down_d8;
  tfloat_t     [MaxChains-1:0] ref_down_d8;

  for (genvar r = 0; r < MaxChains; r++) begin : gen_noise_normalize
    assign new_up_d8[r]   = normalize(new_up_v7[r]);
    assign ref_up_d8[r]   = normalize(ref_up_v7[r]);
    assign new_down_d8[r] = normalize(new_down_v7[r]);
    assign ref_down_d8[r] = normalize(ref_down_v7[r]);
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      ok_v8          <= ok_v7;
      tag_v8         <= tag_v7;
      corr_re_v8     <= corr_re_v7;
      corr_im_v8     <= corr_im_v7;
      corr_exp_v8    <= corr_exp_v7;
      corr_zero_v8   <= corr_zero_v7;
      ref_v8         <= ref_v7;
      corr_sq_exp_v8 <= corr_sq_exp_v7;
      trip_corr_v8   <= trip_corr_v7;
      trip_gain_v8   <= trip_gain_v7;
      new_up_v8      <= new_up_d8;
      ref_up_v8      <= ref_up_d8;
      new_down_v8    <= new_down_d8;
      ref_down_v8    <= ref_down_d8;
    end
  end

  // Compare the noise ratios and form E_ref / |c|^2
  logic                        ok_v9;
  logic        [     TagW-1:0] tag_v9;
  logic signed [     ManW-1:0] corr_re_v9;
  logic signed [     ManW-1:0] corr_im_v9;
  logic signed [    FexpW-1:0] corr_exp_v9;
  logic                        corr_zero_v9;
  logic                        ref_zero_v9;
  logic                        trip_corr_v9;
  logic                        trip_gain_v9;
  logic        [MaxChains-1:0] trip_noise_v9;
  tprod_t                      gain_inverse_v9;
  logic        [MaxChains-1:0] trip_noise_d9;

  for (genvar r = 0; r < MaxChains; r++) begin : gen_noise_compare
    assign trip_noise_d9[r] = chain_mask_i[r] && (less_than(
        ref_up_v8[r], new_up_v8[r]
    ) || less_than(
        new_down_v8[r], ref_down_v8[r]
    ));
  end

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      ok_v9                    <= ok_v8;
      tag_v9                   <= tag_v8;
      corr_re_v9               <= corr_re_v8;
      corr_im_v9               <= corr_im_v8;
      corr_exp_v9              <= corr_exp_v8;
      corr_zero_v9             <= corr_zero_v8;
      ref_zero_v9              <= ref_v8.zero;
      trip_corr_v9             <= trip_corr_v8;
      trip_gain_v9             <= trip_gain_v8;
      gain_inverse_v9.zero     <= 1'b0;
      gain_inverse_v9.exponent <= ref_v8.exponent - corr_sq_exp_v8 - FexpW'(RecipShift);
      gain_inverse_v9.mantissa <= RawW'(ref_v8.mantissa) * RawW'(corr_sq_recip_v8);
      trip_noise_v9            <= trip_noise_d9;
    end
  end

  // Decide the trip
  // verilator lint_off UNUSEDSIGNAL
  // The zero flag is never read, because a zero E_ref has already tripped the verdict.
  tfloat_t gain_inverse_next;
  // verilator lint_on UNUSEDSIGNAL

  assign gain_inverse_next = normalize(gain_inverse_v9);

  logic                    trip_v10;
  logic        [ TagW-1:0] tag_v10;
  logic signed [ ManW-1:0] corr_re_v10;
  logic signed [ ManW-1:0] corr_im_v10;
  logic signed [FexpW-1:0] corr_exp_v10;
  logic signed [FexpW-1:0] gain_inverse_exp_v10;
  logic        [ ManW-1:0] gain_inverse_man_v10;

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      trip_v10         <= !ok_v9 || corr_zero_v9 || ref_zero_v9 || trip_corr_v9 || trip_gain_v9
          || trip_noise_v9 != '0;
      tag_v10 <= tag_v9;
      corr_re_v10 <= corr_re_v9;
      corr_im_v10 <= corr_im_v9;
      corr_exp_v10 <= corr_exp_v9;
      gain_inverse_exp_v10 <= gain_inverse_next.exponent;
      gain_inverse_man_v10 <= gain_inverse_next.mantissa;
    end
  end

  // Multiply conj(c) by E_ref / |c|^2
  logic                    trip_v11;
  logic        [ TagW-1:0] tag_v11;
  logic signed [   RawW:0] corr_re_v11;
  logic signed [   RawW:0] corr_im_v11;
  logic signed [FexpW-1:0] corr_shift_v11;

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      trip_v11       <= trip_v10;
      tag_v11        <= tag_v10;
      corr_re_v11    <= (RawW + 1)'(corr_re_v10) * $signed({1'b0, gain_inverse_man_v10});
      corr_im_v11    <= -((RawW + 1)'(corr_im_v10) * $signed({1'b0, gain_inverse_man_v10}));
      corr_shift_v11 <= corr_exp_v10 + gain_inverse_exp_v10 + FexpW'(CorrFracW);
    end
  end

  // Round to Q14 and drive the verdict
  logic [SampleW:0] corr_re_rounded;
  logic [SampleW:0] corr_im_rounded;

  assign corr_re_rounded = round_corr(corr_re_v11, corr_shift_v11);
  assign corr_im_rounded = round_corr(corr_im_v11, corr_shift_v11);

  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      verdict_o.trip <= trip_v11;
      verdict_o.tag  <= tag_v11;
      if (trip_v11) begin
        verdict_o.corr.i <= CorrOne;
        verdict_o.corr.q <= '0;
      end else begin
        verdict_o.corr.i <= corr_re_rounded[SampleW-1:0];
        verdict_o.corr.q <= corr_im_rounded[SampleW-1:0];
      end
    end
  end

  // Carry the valid bit
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else if (soft_reset_i) valid_q <= '0;
    else valid_q <= {valid_q[VerdictLatency-2:0], valid_i};
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) sat_o <= 1'b0;
    else if (soft_reset_i) sat_o <= 1'b0;
    else
      sat_o <= valid_q[VerdictLatency-2] && !trip_v11
        && (corr_re_rounded[SampleW] || corr_im_rounded[SampleW]);
  end

  assign verdict_valid_o = valid_q[VerdictLatency-1];

endmodule
