// Detector verdict arithmetic
module lgm_track_verdict
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8,
    parameter int unsigned ACC_W      = 44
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
  localparam int unsigned VerdictLatency = TrackVerdictLatency;
  localparam int unsigned HalfW = ManW / 2;
  localparam int unsigned PartW = ManW + HalfW;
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

  // Mantissa product as two partial products, multiplier split at HalfW
  typedef struct packed {
    logic                    zero;
    logic signed [FexpW-1:0] exponent;
    logic [PartW-1:0]        hi;
    logic [PartW-1:0]        lo;
  } tparts_t;

  // Square of a signed mantissa as two partial products
  typedef struct packed {
    logic signed [PartW:0] hi;
    logic signed [PartW:0] lo;
  } sq_parts_t;

  // Sum of two squares as two partial sums
  typedef struct packed {
    logic signed [PartW+1:0] hi;
    logic signed [PartW+1:0] lo;
  } sq_pair_t;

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

  // Multiply in two stages: partial products first, then their sum
  function automatic tparts_t multiply_parts(input tfloat_t a, input tfloat_t b);
    tparts_t result;
    result.zero = a.zero | b.zero;
    result.exponent = a.exponent + b.exponent;
    result.hi = PartW'(a.mantissa) * PartW'(b.mantissa[ManW-1:HalfW]);
    result.lo = PartW'(a.mantissa) * PartW'(b.mantissa[HalfW-1:0]);
    return result;
  endfunction

  function automatic tprod_t multiply_sum(input tparts_t parts);
    tprod_t result;
    result.zero = parts.zero;
    result.exponent = parts.exponent;
    result.mantissa = (RawW'(parts.hi) << HalfW) + RawW'(parts.lo);
    return result;
  endfunction

  function automatic sq_parts_t square_parts(input logic signed [ManW-1:0] value);
    sq_parts_t               result;
    logic signed [HalfW-1:0] upper;
    logic signed [  HalfW:0] lower;
    upper = value[ManW-1:HalfW];
    lower = {1'b0, value[HalfW-1:0]};
    result.hi = (PartW + 1)'(value) * (PartW + 1)'(upper);
    result.lo = (PartW + 1)'(value) * (PartW + 1)'(lower);
    return result;
  endfunction

  // Add the partial products of two squares that share a weight
  function automatic sq_pair_t square_pair(input sq_parts_t first, input sq_parts_t second);
    sq_pair_t result;
    result.hi = (PartW + 2)'(first.hi) + (PartW + 2)'(second.hi);
    result.lo = (PartW + 2)'(first.lo) + (PartW + 2)'(second.lo);
    return result;
  endfunction

  // Only bits HalfW and up take a carry, so the add is PartW + 2 bits wide.
  function automatic logic [RawW-1:0] square_merge(input sq_pair_t pair);
    return (RawW'($signed(pair.hi)) << HalfW) + RawW'($signed(pair.lo));
  endfunction

  function automatic tfloat_t normalize(input tprod_t product);
    tfloat_t result;
    result = to_float(ACC_W'(product.mantissa), product.exponent);
    result.zero = result.zero | product.zero;
    return result;
  endfunction

  // A product of two normalized mantissas lies in [2^34, 2^36), so only two shifts can occur.
  // The generic normalize would build a full priority encoder and barrel shifter for it.
  function automatic tfloat_t normalize_product(input tprod_t product);
    tfloat_t result;
    result = '0;
    if (product.mantissa[RawW-1]) begin
      result.exponent = product.exponent + FexpW'(ManW);
      result.mantissa = product.mantissa[RawW-1-:ManW];
    end else if (product.mantissa[RawW-2]) begin
      result.exponent = product.exponent + FexpW'(ManW - 1);
      result.mantissa = product.mantissa[RawW-2-:ManW];
    end else begin
      result.zero = 1'b1;
    end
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

  // Form the partial products of the energy products and of |c|^2
  logic                    ok_v2;
  logic        [ TagW-1:0] tag_v2;
  logic signed [ ManW-1:0] corr_re_v2;
  logic signed [ ManW-1:0] corr_im_v2;
  logic signed [FexpW-1:0] corr_exp_v2;
  logic                    corr_zero_v2;
  tfloat_t                 ref_v2;
  sq_parts_t               corr_re_sq_v2;
  sq_parts_t               corr_im_sq_v2;
  tparts_t                 ref_sq_v2;
  tparts_t                 ref_new_v2;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      ok_v2         <= ok_v1;
      tag_v2        <= tag_v1;
      corr_re_v2    <= corr_re_v1;
      corr_im_v2    <= corr_im_v1;
      corr_exp_v2   <= corr_exp_v1;
      corr_zero_v2  <= corr_zero_v1;
      ref_v2        <= ref_v1;
      corr_re_sq_v2 <= square_parts(corr_re_v1);
      corr_im_sq_v2 <= square_parts(corr_im_v1);
      ref_sq_v2     <= multiply_parts(ref_v1, ref_v1);
      ref_new_v2    <= multiply_parts(ref_v1, new_v1);
    end
  end

  // Add the partial products, pairing those of |c|^2 first
  logic                    ok_v3;
  logic        [ TagW-1:0] tag_v3;
  logic signed [ ManW-1:0] corr_re_v3;
  logic signed [ ManW-1:0] corr_im_v3;
  logic signed [FexpW-1:0] corr_exp_v3;
  logic                    corr_zero_v3;
  tfloat_t                 ref_v3;
  sq_pair_t                corr_sq_pair_v3;
  tprod_t                  ref_sq_v3;
  tprod_t                  ref_new_v3;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      ok_v3           <= ok_v2;
      tag_v3          <= tag_v2;
      corr_re_v3      <= corr_re_v2;
      corr_im_v3      <= corr_im_v2;
      corr_exp_v3     <= corr_exp_v2;
      corr_zero_v3    <= corr_zero_v2;
      ref_v3          <= ref_v2;
      corr_sq_pair_v3 <= square_pair(corr_re_sq_v2, corr_im_sq_v2);
      ref_sq_v3       <= multiply_sum(ref_sq_v2);
      ref_new_v3      <= multiply_sum(ref_new_v2);
    end
  end

  // Merge the partial sums of |c|^2
  logic                    ok_v4;
  logic        [ TagW-1:0] tag_v4;
  logic signed [ ManW-1:0] corr_re_v4;
  logic signed [ ManW-1:0] corr_im_v4;
  logic signed [FexpW-1:0] corr_exp_v4;
  logic                    corr_zero_v4;
  tfloat_t                 ref_v4;
  logic        [ RawW-1:0] corr_sq_v4;
  tprod_t                  ref_sq_v4;
  tprod_t                  ref_new_v4;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      ok_v4        <= ok_v3;
      tag_v4       <= tag_v3;
      corr_re_v4   <= corr_re_v3;
      corr_im_v4   <= corr_im_v3;
      corr_exp_v4  <= corr_exp_v3;
      corr_zero_v4 <= corr_zero_v3;
      ref_v4       <= ref_v3;
      corr_sq_v4   <= square_merge(corr_sq_pair_v3);
      ref_sq_v4    <= ref_sq_v3;
      ref_new_v4   <= ref_new_v3;
    end
  end

  // Normalize |c|^2 and the energy products and convert the windows
  logic                    ok_v5;
  logic        [ TagW-1:0] tag_v5;
  logic signed [ ManW-1:0] corr_re_v5;
  logic signed [ ManW-1:0] corr_im_v5;
  logic signed [FexpW-1:0] corr_exp_v5;
  logic                    corr_zero_v5;
  tfloat_t                 ref_v5;
  tfloat_t                 corr_sq_v5;
  tfloat_t                 ref_sq_v5;
  tfloat_t                 ref_new_v5;
  tfloat_t                 thresh_v5;
  tfloat_t                 gain_min_v5;
  tfloat_t                 gain_max_v5;
  tfloat_t                 window_v5;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      ok_v5        <= ok_v4;
      tag_v5       <= tag_v4;
      corr_re_v5   <= corr_re_v4;
      corr_im_v5   <= corr_im_v4;
      corr_exp_v5  <= corr_exp_v4;
      corr_zero_v5 <= corr_zero_v4;
      ref_v5       <= ref_v4;
      corr_sq_v5   <= to_float(ACC_W'(corr_sq_v4), corr_exp_v4 <<< 1);
      ref_sq_v5    <= normalize_product(ref_sq_v4);
      ref_new_v5   <= normalize_product(ref_new_v4);
      thresh_v5    <= to_float(ACC_W'(corr_thresh_i), -FexpW'(16));
      gain_min_v5  <= to_float(ACC_W'(gain_min_i), -FexpW'(12));
      gain_max_v5  <= to_float(ACC_W'(gain_max_i), -FexpW'(12));
      window_v5    <= to_float(ACC_W'(snr_window_i), -FexpW'(12));
    end
  end

  // Start the reciprocal of |c|^2
  logic [ManW-1:0] corr_sq_recip;

  lgm_recip #(
      .IW   (ManW),
      .OW   (ManW),
      .SEEDW(10)
  ) u_recip (
      .clk (clk),
      .x_i (corr_sq_v5.mantissa),
      .r_o (corr_sq_recip)
  );

  // Form the partial products of the scaled energies
  logic                    ok_v6;
  logic        [ TagW-1:0] tag_v6;
  logic signed [ ManW-1:0] corr_re_v6;
  logic signed [ ManW-1:0] corr_im_v6;
  logic signed [FexpW-1:0] corr_exp_v6;
  logic                    corr_zero_v6;
  tfloat_t                 ref_v6;
  tfloat_t                 corr_sq_v6;
  tfloat_t                 ref_sq_v6;
  tparts_t                 thresh_energy_v6;
  tparts_t                 gain_min_energy_v6;
  tparts_t                 gain_max_energy_v6;
  tparts_t                 window_corr_v6;
  tparts_t                 window_energy_v6;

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
      thresh_energy_v6   <= multiply_parts(thresh_v5, ref_new_v5);
      gain_min_energy_v6 <= multiply_parts(gain_min_v5, ref_sq_v5);
      gain_max_energy_v6 <= multiply_parts(gain_max_v5, ref_sq_v5);
      window_corr_v6     <= multiply_parts(window_v5, corr_sq_v5);
      window_energy_v6   <= multiply_parts(window_v5, ref_sq_v5);
    end
  end

  // Add the partial products of the scaled energies
  logic                    ok_v7;
  logic        [ TagW-1:0] tag_v7;
  logic signed [ ManW-1:0] corr_re_v7;
  logic signed [ ManW-1:0] corr_im_v7;
  logic signed [FexpW-1:0] corr_exp_v7;
  logic                    corr_zero_v7;
  tfloat_t                 ref_v7;
  tfloat_t                 corr_sq_v7;
  tfloat_t                 ref_sq_v7;
  tprod_t                  thresh_energy_v7;
  tprod_t                  gain_min_energy_v7;
  tprod_t                  gain_max_energy_v7;
  tprod_t                  window_corr_v7;
  tprod_t                  window_energy_v7;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      ok_v7              <= ok_v6;
      tag_v7             <= tag_v6;
      corr_re_v7         <= corr_re_v6;
      corr_im_v7         <= corr_im_v6;
      corr_exp_v7        <= corr_exp_v6;
      corr_zero_v7       <= corr_zero_v6;
      ref_v7             <= ref_v6;
      corr_sq_v7         <= corr_sq_v6;
      ref_sq_v7          <= ref_sq_v6;
      thresh_energy_v7   <= multiply_sum(thresh_energy_v6);
      gain_min_energy_v7 <= multiply_sum(gain_min_energy_v6);
      gain_max_energy_v7 <= multiply_sum(gain_max_energy_v6);
      window_corr_v7     <= multiply_sum(window_corr_v6);
      window_energy_v7   <= multiply_sum(window_energy_v6);
    end
  end

  // Normalize the scaled energies
  logic                    ok_v8;
  logic        [ TagW-1:0] tag_v8;
  logic signed [ ManW-1:0] corr_re_v8;
  logic signed [ ManW-1:0] corr_im_v8;
  logic signed [FexpW-1:0] corr_exp_v8;
  logic                    corr_zero_v8;
  tfloat_t                 ref_v8;
  tfloat_t                 corr_sq_v8;
  tfloat_t                 ref_sq_v8;
  tfloat_t                 thresh_energy_v8;
  tfloat_t                 gain_min_energy_v8;
  tfloat_t                 gain_max_energy_v8;
  tfloat_t                 window_corr_v8;
  tfloat_t                 window_energy_v8;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      ok_v8              <= ok_v7;
      tag_v8             <= tag_v7;
      corr_re_v8         <= corr_re_v7;
      corr_im_v8         <= corr_im_v7;
      corr_exp_v8        <= corr_exp_v7;
      corr_zero_v8       <= corr_zero_v7;
      ref_v8             <= ref_v7;
      corr_sq_v8         <= corr_sq_v7;
      ref_sq_v8          <= ref_sq_v7;
      thresh_energy_v8   <= normalize_product(thresh_energy_v7);
      gain_min_energy_v8 <= normalize_product(gain_min_energy_v7);
      gain_max_energy_v8 <= normalize_product(gain_max_energy_v7);
      window_corr_v8     <= normalize_product(window_corr_v7);
      window_energy_v8   <= normalize_product(window_energy_v7);
    end
  end

  // Test the correlation and the gain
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

  assign trip_corr_d9 = less_than(corr_sq_v8, thresh_energy_v8);
  assign trip_gain_d9 = less_than(
      corr_sq_v8, gain_min_energy_v8
  ) || less_than(
      gain_max_energy_v8, corr_sq_v8
  );

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      ok_v9 <= ok_v8;
      tag_v9 <= tag_v8;
      corr_re_v9 <= corr_re_v8;
      corr_im_v9 <= corr_im_v8;
      corr_exp_v9 <= corr_exp_v8;
      corr_zero_v9 <= corr_zero_v8;
      ref_v9 <= ref_v8;
      corr_sq_exp_v9 <= corr_sq_v8.exponent;
      trip_corr_v9 <= trip_corr_d9;
      trip_gain_v9 <= trip_gain_d9;
    end
  end

  // Form the partial products of E_ref / |c|^2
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

  // The reciprocal carries the exponent of the quotient, and the zero flag is never read
  assign recip_float = '{
          zero: 1'b0,
          exponent: -corr_sq_exp_v9 - FexpW'(RecipShift),
          mantissa: corr_sq_recip
      };

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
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

  // Compare the noise ratios and add the partial products of E_ref / |c|^2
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

  // Noise test of each built chain, over stages 8 to 11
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
        if (valid_q[6]) begin
          noise_new_v8 <= noise_float(noise_new_i[r]);
          noise_ref_v8 <= noise_float(noise_ref_i[r]);
        end
      end

      // Scale the variances, whose 8-bit mantissas let each product fit one stage
      always_ff @(posedge clk) begin
        if (valid_q[7]) begin
          new_up_v9   <= multiply(noise_new_v8, ref_sq_v8);
          ref_up_v9   <= multiply(noise_ref_v8, window_corr_v8);
          new_down_v9 <= multiply(noise_new_v8, window_energy_v8);
          ref_down_v9 <= multiply(noise_ref_v8, corr_sq_v8);
        end
      end

      // Normalize the scaled variances
      always_ff @(posedge clk) begin
        if (valid_q[8]) begin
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
    if (valid_q[9]) begin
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

  // Negate the imaginary part here, where it passes without other logic, so that the product
  // needs no negation after its sum.
  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      trip_v12         <= !ok_v11 || corr_zero_v11 || ref_zero_v11 || trip_corr_v11
          || trip_gain_v11 || trip_noise_v11 != '0;
      tag_v12 <= tag_v11;
      corr_re_v12 <= corr_re_v11;
      corr_im_neg_v12 <= -(ManW + 1)'(corr_im_v11);
      corr_exp_v12 <= corr_exp_v11;
      gain_inverse_exp_v12 <= gain_inverse_next.exponent;
      gain_inverse_man_v12 <= gain_inverse_next.mantissa;
    end
  end

  // Multiply conj(c) by E_ref / |c|^2, partial products first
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
    if (valid_q[11]) begin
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
    if (valid_q[12]) begin
      trip_v14       <= trip_v13;
      tag_v14        <= tag_v13;
      corr_re_v14    <= ((RawW + 1)'(corr_re_hi_v13) <<< HalfW) + (RawW + 1)'(corr_re_lo_v13);
      corr_im_v14    <= ((RawW + 1)'(corr_im_hi_v13) <<< HalfW) + (RawW + 1)'(corr_im_lo_v13);
      corr_shift_v14 <= corr_shift_v13;
    end
  end

  // Round to Q14 and drive the verdict
  logic [SampleW:0] corr_re_rounded;
  logic [SampleW:0] corr_im_rounded;

  assign corr_re_rounded = round_corr(corr_re_v14, corr_shift_v14);
  assign corr_im_rounded = round_corr(corr_im_v14, corr_shift_v14);

  always_ff @(posedge clk) begin
    if (valid_q[VerdictLatency-2]) begin
      verdict_o.trip <= trip_v14;
      verdict_o.tag  <= tag_v14;
      if (trip_v14) begin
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
      sat_o <= valid_q[VerdictLatency-2] && !trip_v14
        && (corr_re_rounded[SampleW] || corr_im_rounded[SampleW]);
  end

  assign verdict_valid_o = valid_q[VerdictLatency-1];

endmodule
