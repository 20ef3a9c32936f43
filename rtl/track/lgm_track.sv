// Channel-change detector
module lgm_track
  import lgm_pkg::*;
  import lgm_track_pkg::*;
#(
    parameter int unsigned NUM_CHAINS  = 8,
    parameter int unsigned NUM_STREAMS = 4
) (
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         soft_reset_i,
    input  cfg_t       [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
    input  logic                         ingest_track_valid_i,
    input  track_tap_t                   ingest_track_tap_i,
    input  bank_tag_t  [   NumBanks-1:0] wbuf_track_tag_i,
    output logic                         track_seq_verdict_valid_o,
    output verdict_t                     track_seq_verdict_o,
    output events_t                      track_events_o
);

  logic                                         sum_verdict_soft_reset;
  logic                                         sum_verdict_valid;
  logic                                         sum_verdict_ok;
  logic        [        TagW-1:0]               sum_verdict_tag;
  logic signed [        AccW-1:0]               sum_verdict_corr_re;
  logic signed [        AccW-1:0]               sum_verdict_corr_im;
  logic signed [        AccW-1:0]               sum_verdict_ref_energy;
  logic signed [        AccW-1:0]               sum_verdict_new_energy;
  logic        [  ThresholdW-1:0]               sum_verdict_corr_thresh;
  logic        [  ThresholdW-1:0]               sum_verdict_gain_min;
  logic        [  ThresholdW-1:0]               sum_verdict_gain_max;
  logic        [  ThresholdW-1:0]               sum_verdict_snr_window;
  noise_var_t  [   MaxChains-1:0]               sum_verdict_noise_new;
  noise_var_t  [   MaxChains-1:0]               sum_verdict_noise_ref;
  logic        [   MaxChains-1:0]               sum_verdict_chain_mask;
  logic        [SampleCountW-1:0]               sum_verdict_active_samples;
  cell_sum_t   [ NUM_STREAMS-1:0][NumBands-1:0] sum_verdict_cell_sums;
  logic                                         verdict_sat;

  // Sum the lanes
  lgm_track_sum #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS),
      .ACC_W      (AccW)
  ) u_sum (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .soft_reset_i        (soft_reset_i),
      .seq_all_ctx_cfg_i   (seq_all_ctx_cfg_i),
      .ingest_track_valid_i(ingest_track_valid_i),
      .ingest_track_tap_i  (ingest_track_tap_i),
      .wbuf_track_tag_i    (wbuf_track_tag_i),
      .soft_reset_o        (sum_verdict_soft_reset),
      .valid_o             (sum_verdict_valid),
      .ok_o                (sum_verdict_ok),
      .tag_o               (sum_verdict_tag),
      .corr_re_o           (sum_verdict_corr_re),
      .corr_im_o           (sum_verdict_corr_im),
      .ref_energy_o        (sum_verdict_ref_energy),
      .new_energy_o        (sum_verdict_new_energy),
      .cell_sums_o         (sum_verdict_cell_sums),
      .corr_thresh_o       (sum_verdict_corr_thresh),
      .gain_min_o          (sum_verdict_gain_min),
      .gain_max_o          (sum_verdict_gain_max),
      .snr_window_o        (sum_verdict_snr_window),
      .noise_new_o         (sum_verdict_noise_new),
      .noise_ref_o         (sum_verdict_noise_ref),
      .chain_mask_o        (sum_verdict_chain_mask),
      .active_samples_o    (sum_verdict_active_samples)
  );

  // Decide the verdict
  lgm_track_verdict #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS),
      .ACC_W      (AccW)
  ) u_verdict (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .soft_reset_i    (sum_verdict_soft_reset),
      .valid_i         (sum_verdict_valid),
      .ok_i            (sum_verdict_ok),
      .tag_i           (sum_verdict_tag),
      .corr_re_i       (sum_verdict_corr_re),
      .corr_im_i       (sum_verdict_corr_im),
      .ref_energy_i    (sum_verdict_ref_energy),
      .new_energy_i    (sum_verdict_new_energy),
      .cell_sums_i     (sum_verdict_cell_sums),
      .corr_thresh_i   (sum_verdict_corr_thresh),
      .gain_min_i      (sum_verdict_gain_min),
      .gain_max_i      (sum_verdict_gain_max),
      .snr_window_i    (sum_verdict_snr_window),
      .noise_new_i     (sum_verdict_noise_new),
      .noise_ref_i     (sum_verdict_noise_ref),
      .chain_mask_i    (sum_verdict_chain_mask),
      .active_samples_i(sum_verdict_active_samples),
      .verdict_valid_o (track_seq_verdict_valid_o),
      .verdict_o       (track_seq_verdict_o),
      .sat_o           (verdict_sat)
  );

  // Report trips and saturation
  always_comb begin
    track_events_o = '0;
    track_events_o.trip = track_seq_verdict_valid_o & track_seq_verdict_o.trip;
    track_events_o.sat[UnitTrack] = verdict_sat;
  end

endmodule
