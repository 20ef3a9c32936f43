// Detector lane sums
module lgm_track_sum
  import lgm_pkg::*;
  import lgm_track_pkg::NumBands;
  import lgm_track_pkg::cell_sum_t;
  import lgm_track_pkg::NumSums;
  import lgm_track_pkg::column_sum_t;
  import lgm_track_pkg::track_ctrl_t;
#(
    parameter int unsigned NUM_CHAINS  = 8,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned ACC_W       = 44
) (
    input  logic                                             clk,
    input  logic                                             rst_ni,
    input  logic                                             soft_reset_i,
    input  cfg_t        [     NumCtxSlots-1:0]               seq_all_ctx_cfg_i,
    input  logic                                             ingest_track_valid_i,
    input  track_tap_t                                       ingest_track_tap_i,
    input  bank_tag_t   [        NumBanks-1:0]               wbuf_track_tag_i,
    output logic                                             soft_reset_o,
    output logic                                             valid_o,
    output logic                                             ok_o,
    output logic        [            TagW-1:0]               tag_o,
    output logic signed [           ACC_W-1:0]               corr_re_o,
    output logic signed [           ACC_W-1:0]               corr_im_o,
    output logic signed [           ACC_W-1:0]               ref_energy_o,
    output logic signed [           ACC_W-1:0]               new_energy_o,
    output cell_sum_t   [     NUM_STREAMS-1:0][NumBands-1:0] cell_sums_o,
    output logic        [                15:0]               corr_thresh_o,
    output logic        [                15:0]               gain_min_o,
    output logic        [                15:0]               gain_max_o,
    output logic        [                15:0]               snr_window_o,
    output noise_var_t  [       MaxChains-1:0]               noise_new_o,
    output noise_var_t  [       MaxChains-1:0]               noise_ref_o,
    output logic        [       MaxChains-1:0]               chain_mask_o,
    output logic        [$clog2(RefSamples):0]               active_samples_o
);

  localparam int unsigned NumLanes = NUM_CHAINS * NUM_STREAMS;

  logic                                        ref_total_soft_reset;
  track_ctrl_t                                 ref_total_ctrl_q3;
  logic        [NumLanes-1:0][  2*SampleW-1:0] ref_lane_new_q3;
  logic        [NumLanes-1:0][  2*SampleW-1:0] ref_lane_ref_q3;
  column_sum_t [ NumSums-1:0][NUM_STREAMS-1:0] lane_total_columns;

  // Capture the reference
  lgm_track_ref #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_ref (
      .clk                   (clk),
      .rst_ni                (rst_ni),
      .soft_reset_i          (soft_reset_i),
      .seq_all_ctx_cfg_i     (seq_all_ctx_cfg_i),
      .ingest_track_valid_i  (ingest_track_valid_i),
      .ingest_track_tap_i    (ingest_track_tap_i),
      .wbuf_track_tag_i      (wbuf_track_tag_i),
      .ref_total_soft_reset_o(ref_total_soft_reset),
      .ref_total_ctrl_q3_o   (ref_total_ctrl_q3),
      .ref_lane_new_q3_o     (ref_lane_new_q3),
      .ref_lane_ref_q3_o     (ref_lane_ref_q3),
      .corr_thresh_o         (corr_thresh_o),
      .gain_min_o            (gain_min_o),
      .gain_max_o            (gain_max_o),
      .snr_window_o          (snr_window_o),
      .noise_new_o           (noise_new_o),
      .noise_ref_o           (noise_ref_o),
      .chain_mask_o          (chain_mask_o)
  );

  // Multiply and sum over the chains
  lgm_track_lane #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_lane (
      .clk                 (clk),
      .ref_lane_new_q3_i   (ref_lane_new_q3),
      .ref_lane_ref_q3_i   (ref_lane_ref_q3),
      .lane_total_columns_o(lane_total_columns)
  );

  // Accumulate the job and cell sums
  lgm_track_total #(
      .NUM_STREAMS(NUM_STREAMS),
      .ACC_W      (ACC_W)
  ) u_total (
      .clk                   (clk),
      .rst_ni                (rst_ni),
      .ref_total_soft_reset_i(ref_total_soft_reset),
      .ref_total_ctrl_q3_i   (ref_total_ctrl_q3),
      .lane_total_columns_i  (lane_total_columns),
      .valid_o               (valid_o),
      .ok_o                  (ok_o),
      .tag_o                 (tag_o),
      .corr_re_o             (corr_re_o),
      .corr_im_o             (corr_im_o),
      .ref_energy_o          (ref_energy_o),
      .new_energy_o          (new_energy_o),
      .cell_sums_o           (cell_sums_o),
      .active_samples_o      (active_samples_o)
  );

  assign soft_reset_o = ref_total_soft_reset;

endmodule
