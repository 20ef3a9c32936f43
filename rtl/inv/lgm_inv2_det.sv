// Normalized determinant of a Hermitian 2x2 block
module lgm_inv2_det
  import lgm_inv_pkg::*;
#(
    parameter int unsigned W = 24
) (
    input  logic                      clk,
    input  logic        [    4*W-1:0] herm_i,
    input  logic signed [ExpIntW-1:0] exp_i,
    input  logic        [       15:0] floor_i,
    output logic        [    4*W-1:0] adj_o,
    output logic        [      W-1:0] recip_in_o,
    output logic signed [ExpIntW-1:0] exp_adj_o,
    output logic signed [ExpIntW-1:0] exp_recip_o,
    output inv2_flags_t               flags_o
);

  localparam int unsigned MulStages = mul_stages(W);
  localparam int unsigned DetW = 2 * W + 2;
  localparam int unsigned DetMagW = 2 * W - 2;
  localparam int unsigned DetLowW = W;
  localparam int unsigned DetHighW = DetW - DetLowW;
  localparam int unsigned CountW = $clog2(DetMagW + 1);
  localparam int unsigned ShiftW = ExpIntW + 3;
  localparam int signed FloorShiftMax = 2 * W - 13;

  typedef struct packed {
    logic signed [W-1:0] h12_im;
    logic signed [W-1:0] h12_re;
    logic signed [W-1:0] h22;
    logic signed [W-1:0] h11;
  } herm_t;

  herm_t                      herm_in;
  herm_t                      herm_neg;
  logic signed [       W-1:0] h11_mul;
  logic signed [       W-1:0] h22_mul;

  logic signed [    DetW-2:0] prod_ad;
  logic signed [    DetW-2:0] prod_ad_im;
  logic signed [    DetW-2:0] prod_bb;
  logic signed [    DetW-2:0] prod_bb_im;
  logic signed [ ExpIntW-1:0] exp_mul;
  logic        [        15:0] floor_mul;

  logic signed [  ShiftW-1:0] floor_shift;
  logic        [        10:0] floor_mant;
  logic signed [    DetW-1:0] floor_value;
  logic                       floor_sat;

  logic signed [   DetLowW:0] det_low_q1;
  logic signed [DetHighW-1:0] det_high_q1;
  logic signed [    DetW-1:0] floor_q1;
  logic                       floor_sat_q1;
  logic                       diag_ok_q1;
  logic signed [ ExpIntW-1:0] exp_q1;

  logic                       det_borrow;
  logic signed [DetHighW-1:0] det_high;
  logic signed [  DetHighW:0] floor_gap;
  logic                       floor_low_above;
  logic                       floored;

  logic signed [    DetW-1:0] det_used_q2;
  logic                       floored_q2;
  logic                       sat_q2;
  logic                       diag_ok_q2;
  logic signed [ ExpIntW-1:0] exp_q2;

  logic        [  CountW-1:0] lead_zeros;
  logic        [ DetMagW-1:0] det_mag_q3;
  logic        [  CountW-1:0] lead_zeros_q3;
  logic                       nonpos_q3;
  logic                       floored_q3;
  logic                       sat_q3;
  logic                       diag_ok_q3;
  logic signed [ ExpIntW-1:0] exp_q3;

  logic        [ DetMagW-1:0] det_shifted;

  assign herm_in = herm_t'(herm_i);

  // Negate b before the adjugate delay line, so the off-diagonal multiply starts from a
  // register. The W-bit negate wraps exactly as it did at the multiplier port.
  always_comb begin
    herm_neg        = herm_in;
    herm_neg.h12_re = -herm_in.h12_re;
    herm_neg.h12_im = -herm_in.h12_im;
  end

  always_ff @(posedge clk) begin
    adj_o <= herm_neg;
  end

  // Form a*d and |b|^2
  lgm_cmul #(
      .AW    (W),
      .BW    (W),
      .STAGES(MulStages),
      .CONJ_B(1'b0)
  ) u_mul_ad (
      .clk   (clk),
      .a_re_i(herm_in.h11),
      .a_im_i('0),
      .b_re_i(herm_in.h22),
      .b_im_i('0),
      .p_re_o(prod_ad),
      .p_im_o(prod_ad_im)
  );

  lgm_cmul #(
      .AW    (W),
      .BW    (W),
      .STAGES(MulStages),
      .CONJ_B(1'b1)
  ) u_mul_bb (
      .clk   (clk),
      .a_re_i(herm_in.h12_re),
      .a_im_i(herm_in.h12_im),
      .b_re_i(herm_in.h12_re),
      .b_im_i(herm_in.h12_im),
      .p_re_o(prod_bb),
      .p_im_o(prod_bb_im)
  );

  lgm_inv_delay #(
      .WIDTH(2 * W + ExpIntW + 16),
      .DEPTH(MulStages)
  ) u_delay_mul (
      .clk(clk),
      .d_i({herm_in.h11, herm_in.h22, exp_i, floor_i}),
      .q_o({h11_mul, h22_mul, exp_mul, floor_mul})
  );

  // Scale the floor to the units of the determinant
  assign floor_shift = ShiftW'(floor_mul[15:10]) + ShiftW'(2 * W) - ShiftW'(44)
      - (ShiftW'(exp_mul) <<< 1);
  assign floor_mant = {1'b1, floor_mul[9:0]};

  always_comb begin
    floor_sat = 1'b0;
    if (floor_mul[15:10] == '0) begin
      floor_value = '0;
    end else if (floor_shift > ShiftW'(FloorShiftMax)) begin
      floor_value = DetW'((DetW'(1) << DetMagW) - 1);
      floor_sat   = 1'b1;
    end else if (floor_shift >= 0) begin
      floor_value = DetW'(floor_mant) << floor_shift;
    end else if (floor_shift > -ShiftW'(12)) begin
      floor_value = DetW'(floor_mant >> (-floor_shift));
    end else begin
      floor_value = '0;
    end
  end

  // Subtract the low and high halves, and register the floor
  always_ff @(posedge clk) begin
    det_low_q1   <= $signed({1'b0, prod_ad[DetLowW-1:0]}) - $signed({1'b0, prod_bb[DetLowW-1:0]});
    det_high_q1  <= DetHighW'(prod_ad >>> DetLowW) - DetHighW'(prod_bb >>> DetLowW);
    floor_q1     <= floor_value;
    floor_sat_q1 <= floor_sat;
    diag_ok_q1   <= (h11_mul > 0) && (h22_mul > 0);
    exp_q1       <= exp_mul;
  end

  // Carry the low half of the determinant into the high half
  assign det_borrow = det_low_q1[DetLowW];
  assign det_high = det_high_q1 - DetHighW'(det_borrow);

  // Compare with the floor by halves
  assign floor_gap = (DetHighW + 1)'(floor_q1 >>> DetLowW) - (DetHighW + 1)'(det_high_q1);
  assign floor_low_above = floor_q1[DetLowW-1:0] > det_low_q1[DetLowW-1:0];

  // Decide on the high difference before the borrow, as the borrow lowers the high half by one
  always_comb begin
    if (det_borrow) begin
      floored = !floor_gap[DetHighW] || (&floor_gap && floor_low_above);
    end else begin
      floored = (!floor_gap[DetHighW] && |floor_gap) || (~|floor_gap && floor_low_above);
    end
  end

  // Raise to the floor
  always_ff @(posedge clk) begin
    floored_q2  <= floored;
    det_used_q2 <= floored ? floor_q1 : {det_high, det_low_q1[DetLowW-1:0]};
    sat_q2      <= floor_sat_q1;
    diag_ok_q2  <= diag_ok_q1;
    exp_q2      <= exp_q1;
  end

  // Count leading zeros of the determinant
  always_comb begin
    lead_zeros = CountW'(DetMagW);
    for (int b = 0; b < DetMagW; b++) begin
      if (det_used_q2[b]) lead_zeros = CountW'(DetMagW - 1 - b);
    end
  end

  always_ff @(posedge clk) begin
    det_mag_q3    <= det_used_q2[DetMagW-1:0];
    lead_zeros_q3 <= lead_zeros;
    nonpos_q3     <= det_used_q2[DetW-1] || ~|det_used_q2;
    floored_q3    <= floored_q2;
    sat_q3        <= sat_q2;
    diag_ok_q3    <= diag_ok_q2;
    exp_q3        <= exp_q2;
  end

  // Normalize the determinant into [1/2, 1)
  assign det_shifted = det_mag_q3 << lead_zeros_q3;

  always_ff @(posedge clk) begin
    if (nonpos_q3) begin
      recip_in_o  <= W'(1) << (W - 1);
      exp_adj_o   <= -exp_q3;
      exp_recip_o <= -(exp_q3 <<< 1);
    end else begin
      recip_in_o  <= det_shifted[DetMagW-1-:W];
      exp_adj_o   <= ExpIntW'(lead_zeros_q3) - exp_q3;
      exp_recip_o <= ExpIntW'(lead_zeros_q3) - (exp_q3 <<< 1);
    end
    flags_o <= '{floored: floored_q3, invalid: nonpos_q3 || !diag_ok_q3, sat: sat_q3};
  end

  // Drop the product bits that the operand ranges leave redundant
  logic unused_bits;
  assign unused_bits = ^{prod_ad_im, prod_bb_im, det_shifted[DetMagW-W-1:0]};

endmodule
