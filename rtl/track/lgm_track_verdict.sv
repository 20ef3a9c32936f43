// Detector verdict arithmetic
module lgm_track_verdict
  import lgm_pkg::*;
  import lgm_track_pkg::*;
#(
    parameter int unsigned NUM_CHAINS  = 8,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned ACC_W       = 44
) (
    input  logic                                         clk,
    input  logic                                         rst_ni,
    input  logic                                         soft_reset_i,
    input  logic                                         valid_i,
    input  logic                                         ok_i,
    input  logic        [        TagW-1:0]               tag_i,
    input  logic signed [       ACC_W-1:0]               corr_re_i,
    input  logic signed [       ACC_W-1:0]               corr_im_i,
    input  logic signed [       ACC_W-1:0]               ref_energy_i,
    input  logic signed [       ACC_W-1:0]               new_energy_i,
    input  cell_sum_t   [ NUM_STREAMS-1:0][NumBands-1:0] cell_sums_i,
    input  logic        [  ThresholdW-1:0]               corr_thresh_i,
    input  logic        [  ThresholdW-1:0]               gain_min_i,
    input  logic        [  ThresholdW-1:0]               gain_max_i,
    input  logic        [  ThresholdW-1:0]               snr_window_i,
    input  noise_var_t  [   MaxChains-1:0]               noise_new_i,
    input  noise_var_t  [   MaxChains-1:0]               noise_ref_i,
    input  logic        [   MaxChains-1:0]               chain_mask_i,
    input  logic        [SampleCountW-1:0]               active_samples_i,
    output logic                                         verdict_valid_o,
    output verdict_t                                     verdict_o,
    output logic                                         sat_o
);

  localparam int unsigned VerdictLatency = TrackVerdictLatency;

  // Check configuration
  if (ACC_W != AccW) begin : gen_bad_acc
    $error("lgm_track_verdict: ACC_W differs from the sum width");
  end

  logic        [VerdictLatency-1:0] valid_q;

  logic                             scale_decide_ok_v8;
  logic        [          TagW-1:0] scale_decide_tag_v8;
  logic signed [          ManW-1:0] scale_decide_corr_re_v8;
  logic signed [          ManW-1:0] scale_decide_corr_im_v8;
  logic signed [         FexpW-1:0] scale_decide_corr_exp_v8;
  logic                             scale_decide_corr_zero_v8;
  tfloat_t                          scale_decide_ref_v8;
  tfloat_t                          scale_decide_corr_sq_v8;
  tfloat_t                          scale_decide_ref_sq_v8;
  tfloat_t                          scale_decide_thresh_energy_v8;
  tfloat_t                          scale_decide_gain_min_energy_v8;
  tfloat_t                          scale_decide_gain_max_energy_v8;
  tfloat_t                          scale_decide_window_corr_v8;
  tfloat_t                          scale_decide_window_energy_v8;
  logic        [          ManW-1:0] scale_decide_corr_sq_recip_v9;
  tfloat_t                          scale_derate_corr_sq_v5;
  tfloat_t                          scale_derate_ref_sq_v5;
  derate_t                          derate_decide_derate_v20;
  logic                             residual_decide_trip_v11;
  derate_t                          residual_decide_derate_v11;
  tfloat_t                          residual_cells_quota_v9;
  logic                             cells_decide_trip_v19;

  // Normalize and scale the energies
  lgm_track_scale u_scale (
      .clk                 (clk),
      .valid_i             (valid_i),
      .stage_valid_i       (valid_q[6:0]),
      .ok_i                (ok_i),
      .tag_i               (tag_i),
      .corr_re_i           (corr_re_i),
      .corr_im_i           (corr_im_i),
      .ref_energy_i        (ref_energy_i),
      .new_energy_i        (new_energy_i),
      .corr_thresh_i       (corr_thresh_i),
      .gain_min_i          (gain_min_i),
      .gain_max_i          (gain_max_i),
      .snr_window_i        (snr_window_i),
      .ok_v8_o             (scale_decide_ok_v8),
      .tag_v8_o            (scale_decide_tag_v8),
      .corr_re_v8_o        (scale_decide_corr_re_v8),
      .corr_im_v8_o        (scale_decide_corr_im_v8),
      .corr_exp_v8_o       (scale_decide_corr_exp_v8),
      .corr_zero_v8_o      (scale_decide_corr_zero_v8),
      .ref_v8_o            (scale_decide_ref_v8),
      .corr_sq_v8_o        (scale_decide_corr_sq_v8),
      .ref_sq_v8_o         (scale_decide_ref_sq_v8),
      .thresh_energy_v8_o  (scale_decide_thresh_energy_v8),
      .gain_min_energy_v8_o(scale_decide_gain_min_energy_v8),
      .gain_max_energy_v8_o(scale_decide_gain_max_energy_v8),
      .window_corr_v8_o    (scale_decide_window_corr_v8),
      .window_energy_v8_o  (scale_decide_window_energy_v8),
      .corr_sq_recip_v9_o  (scale_decide_corr_sq_recip_v9),
      .corr_sq_v5_o        (scale_derate_corr_sq_v5),
      .ref_sq_v5_o         (scale_derate_ref_sq_v5)
  );

  // Test the residual
  lgm_track_residual #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_residual (
      .clk             (clk),
      .valid_i         (valid_i),
      .stage_valid_i   (valid_q[9:0]),
      .corr_re_i       (corr_re_i),
      .corr_im_i       (corr_im_i),
      .ref_energy_i    (ref_energy_i),
      .new_energy_i    (new_energy_i),
      .active_samples_i(active_samples_i),
      .noise_new_i     (noise_new_i),
      .chain_mask_i    (chain_mask_i),
      .quota_v9_o      (residual_cells_quota_v9),
      .trip_v11_o      (residual_decide_trip_v11),
      .derate_v11_o    (residual_decide_derate_v11)
  );

  // Test the cells
  lgm_track_cells #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_cells (
      .clk          (clk),
      .valid_i      (valid_i),
      .stage_valid_i(valid_q[13+NUM_STREAMS:0]),
      .corr_re_i    (corr_re_i),
      .corr_im_i    (corr_im_i),
      .ref_energy_i (ref_energy_i),
      .cell_sums_i  (cell_sums_i),
      .quota_v9_i   (residual_cells_quota_v9),
      .trip_v19_o   (cells_decide_trip_v19)
  );

  // Derate the SINR
  lgm_track_derate #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_derate (
      .clk          (clk),
      .stage_valid_i(valid_q[VerdictLatency-3:3]),
      .corr_sq_v5_i (scale_derate_corr_sq_v5),
      .ref_sq_v5_i  (scale_derate_ref_sq_v5),
      .noise_new_i  (noise_new_i),
      .noise_ref_i  (noise_ref_i),
      .chain_mask_i (chain_mask_i),
      .derate_v20_o (derate_decide_derate_v20)
  );

  // Test and correct
  lgm_track_decide #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_decide (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .soft_reset_i         (soft_reset_i),
      .stage_valid_i        (valid_q[VerdictLatency-2:6]),
      .ok_v8_i              (scale_decide_ok_v8),
      .tag_v8_i             (scale_decide_tag_v8),
      .corr_re_v8_i         (scale_decide_corr_re_v8),
      .corr_im_v8_i         (scale_decide_corr_im_v8),
      .corr_exp_v8_i        (scale_decide_corr_exp_v8),
      .corr_zero_v8_i       (scale_decide_corr_zero_v8),
      .ref_v8_i             (scale_decide_ref_v8),
      .corr_sq_v8_i         (scale_decide_corr_sq_v8),
      .ref_sq_v8_i          (scale_decide_ref_sq_v8),
      .thresh_energy_v8_i   (scale_decide_thresh_energy_v8),
      .gain_min_energy_v8_i (scale_decide_gain_min_energy_v8),
      .gain_max_energy_v8_i (scale_decide_gain_max_energy_v8),
      .window_corr_v8_i     (scale_decide_window_corr_v8),
      .window_energy_v8_i   (scale_decide_window_energy_v8),
      .corr_sq_recip_v9_i   (scale_decide_corr_sq_recip_v9),
      .noise_new_i          (noise_new_i),
      .noise_ref_i          (noise_ref_i),
      .chain_mask_i         (chain_mask_i),
      .derate_v20_i         (derate_decide_derate_v20),
      .residual_trip_v11_i  (residual_decide_trip_v11),
      .residual_derate_v11_i(residual_decide_derate_v11),
      .cells_trip_v19_i     (cells_decide_trip_v19),
      .verdict_o            (verdict_o),
      .sat_o                (sat_o)
  );

  // Carry the valid bit
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else if (soft_reset_i) valid_q <= '0;
    else valid_q <= {valid_q[VerdictLatency-2:0], valid_i};
  end

  assign verdict_valid_o = valid_q[VerdictLatency-1];

endmodule
