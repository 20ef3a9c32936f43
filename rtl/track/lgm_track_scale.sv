// Detector verdict energy scaling
module lgm_track_scale
  import lgm_pkg::*;
  import lgm_track_pkg::*;
(
    input  logic                         clk,
    input  logic                         valid_i,
    input  logic        [           6:0] stage_valid_i,
    input  logic                         ok_i,
    input  logic        [      TagW-1:0] tag_i,
    input  logic signed [      AccW-1:0] corr_re_i,
    input  logic signed [      AccW-1:0] corr_im_i,
    input  logic signed [      AccW-1:0] ref_energy_i,
    input  logic signed [      AccW-1:0] new_energy_i,
    input  logic        [ThresholdW-1:0] corr_thresh_i,
    input  logic        [ThresholdW-1:0] gain_min_i,
    input  logic        [ThresholdW-1:0] gain_max_i,
    input  logic        [ThresholdW-1:0] snr_window_i,
    output logic                         ok_v8_o,
    output logic        [      TagW-1:0] tag_v8_o,
    output logic signed [      ManW-1:0] corr_re_v8_o,
    output logic signed [      ManW-1:0] corr_im_v8_o,
    output logic signed [     FexpW-1:0] corr_exp_v8_o,
    output logic                         corr_zero_v8_o,
    output tfloat_t                      ref_v8_o,
    output tfloat_t                      corr_sq_v8_o,
    output tfloat_t                      ref_sq_v8_o,
    output tfloat_t                      thresh_energy_v8_o,
    output tfloat_t                      gain_min_energy_v8_o,
    output tfloat_t                      gain_max_energy_v8_o,
    output tfloat_t                      window_corr_v8_o,
    output tfloat_t                      window_energy_v8_o,
    output logic        [      ManW-1:0] corr_sq_recip_v9_o,
    output tfloat_t                      corr_sq_v5_o,
    output tfloat_t                      ref_sq_v5_o
);

  logic                    ok_v1;
  logic        [ TagW-1:0] tag_v1;
  logic signed [ ManW-1:0] corr_re_v1;
  logic signed [ ManW-1:0] corr_im_v1;
  logic signed [FexpW-1:0] corr_exp_v1;
  logic                    corr_zero_v1;
  tfloat_t                 ref_v1;
  tfloat_t                 new_v1;

  logic signed [FexpW-1:0] corr_exp_next;
  logic signed [ ManW-1:0] corr_re_shifted;
  logic signed [ ManW-1:0] corr_im_shifted;

  // Normalize the sums
  always_comb begin
    logic [FexpW-1:0] re_length;
    logic [FexpW-1:0] im_length;
    re_length = FexpW'(bit_length(corr_re_i[AccW-1] ? ~corr_re_i : corr_re_i));
    im_length = FexpW'(bit_length(corr_im_i[AccW-1] ? ~corr_im_i : corr_im_i));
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

  // Form partial products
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
    if (stage_valid_i[0]) begin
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

  // Add partial products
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
    if (stage_valid_i[1]) begin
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

  // Merge |c|^2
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
    if (stage_valid_i[2]) begin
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

  // Normalize and convert windows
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
    if (stage_valid_i[3]) begin
      ok_v5        <= ok_v4;
      tag_v5       <= tag_v4;
      corr_re_v5   <= corr_re_v4;
      corr_im_v5   <= corr_im_v4;
      corr_exp_v5  <= corr_exp_v4;
      corr_zero_v5 <= corr_zero_v4;
      ref_v5       <= ref_v4;
      corr_sq_v5   <= to_float(AccW'(corr_sq_v4), corr_exp_v4 <<< 1);
      ref_sq_v5    <= normalize_product(ref_sq_v4);
      ref_new_v5   <= normalize_product(ref_new_v4);
      thresh_v5    <= to_float(AccW'(corr_thresh_i), -FexpW'(16));
      gain_min_v5  <= to_float(AccW'(gain_min_i), -FexpW'(12));
      gain_max_v5  <= to_float(AccW'(gain_max_i), -FexpW'(12));
      window_v5    <= to_float(AccW'(snr_window_i), -FexpW'(12));
    end
  end

  assign corr_sq_v5_o = corr_sq_v5;
  assign ref_sq_v5_o  = ref_sq_v5;

  // Invert |c|^2
  lgm_recip #(
      .IW   (ManW),
      .OW   (ManW),
      .SEEDW(10)
  ) u_recip (
      .clk(clk),
      .x_i(corr_sq_v5.mantissa),
      .r_o(corr_sq_recip_v9_o)
  );

  // Scale the energies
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
    if (stage_valid_i[4]) begin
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

  // Add the scaled parts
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
    if (stage_valid_i[5]) begin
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

  always_ff @(posedge clk) begin
    if (stage_valid_i[6]) begin
      ok_v8_o              <= ok_v7;
      tag_v8_o             <= tag_v7;
      corr_re_v8_o         <= corr_re_v7;
      corr_im_v8_o         <= corr_im_v7;
      corr_exp_v8_o        <= corr_exp_v7;
      corr_zero_v8_o       <= corr_zero_v7;
      ref_v8_o             <= ref_v7;
      corr_sq_v8_o         <= corr_sq_v7;
      ref_sq_v8_o          <= ref_sq_v7;
      thresh_energy_v8_o   <= normalize_product(thresh_energy_v7);
      gain_min_energy_v8_o <= normalize_product(gain_min_energy_v7);
      gain_max_energy_v8_o <= normalize_product(gain_max_energy_v7);
      window_corr_v8_o     <= normalize_product(window_corr_v7);
      window_energy_v8_o   <= normalize_product(window_energy_v7);
    end
  end

endmodule
