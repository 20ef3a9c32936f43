// Detector cell test
module lgm_track_cells
  import lgm_pkg::*;
  import lgm_track_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input  logic                                         clk,
    input  logic                                         valid_i,
    input  logic        [13+NUM_STREAMS:0]               stage_valid_i,
    input  logic signed [        AccW-1:0]               corr_re_i,
    input  logic signed [        AccW-1:0]               corr_im_i,
    input  logic signed [        AccW-1:0]               ref_energy_i,
    input  cell_sum_t   [ NUM_STREAMS-1:0][NumBands-1:0] cell_sums_i,
    input  tfloat_t                                      quota_v9_i,
    output logic                                         trip_v19_o
);

  // Group stages
  // Stream s enters the cut s cycles after stream 0, and every later stage follows it.
  localparam int unsigned CutStage = 6;
  localparam int unsigned Stages = 11;
  localparam int unsigned LaneStages = Stages - 1;
  localparam int unsigned GatherStage = CutStage - 2 + LaneStages;
  localparam int unsigned StreamW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : gen_bad_streams
    $error("lgm_track_cells: NUM_STREAMS out of range");
  end
  if (CutStage + Stages - 1 + MaxStreams - 1 > TrackVerdictLatency - 1) begin : gen_bad_latency
    $error("lgm_track_cells: the last stream misses the verdict");
  end

  logic        [  LaneStages-1:0] cut_band_valid;
  logic        [     StreamW-1:0] cut_band_cut_stream;
  logic        [     StreamW-1:0] cut_band_share_stream;
  logic        [$clog2(AccW)-1:0] cut_band_shift_v2;
  logic        [        ManW-2:0] cut_band_ref_v3;
  logic signed [        ManW-1:0] cut_band_corr_re_v3;
  logic signed [        ManW-1:0] cut_band_corr_im_v3;
  tfloat_t                        cut_band_quota_ref_v12;
  logic        [    NumBands-1:0] band_above_d16;

  // Cut the sums of the job
  lgm_track_cell_cut #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_cut (
      .clk                     (clk),
      .valid_i                 (valid_i),
      .stage_valid_i           (stage_valid_i[12+NUM_STREAMS:0]),
      .corr_re_i               (corr_re_i),
      .corr_im_i               (corr_im_i),
      .ref_energy_i            (ref_energy_i),
      .cell_sums_i             (cell_sums_i),
      .quota_v9_i              (quota_v9_i),
      .cut_band_valid_o        (cut_band_valid),
      .cut_band_cut_stream_o   (cut_band_cut_stream),
      .cut_band_share_stream_o (cut_band_share_stream),
      .cut_band_shift_v2_o     (cut_band_shift_v2),
      .cut_band_ref_v3_o       (cut_band_ref_v3),
      .cut_band_corr_re_v3_o   (cut_band_corr_re_v3),
      .cut_band_corr_im_v3_o   (cut_band_corr_im_v3),
      .cut_band_quota_ref_v12_o(cut_band_quota_ref_v12)
  );

  // Test the cells of one stream per cycle
  for (genvar b = 0; b < NumBands; b++) begin : gen_band
    cell_sum_t [NUM_STREAMS-1:0] band_sums;

    for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_stream
      assign band_sums[s] = cell_sums_i[s][b];
    end

    lgm_track_cell_band #(
        .NUM_STREAMS(NUM_STREAMS)
    ) u_band (
        .clk                     (clk),
        .cut_band_valid_i        (cut_band_valid),
        .cut_band_cut_stream_i   (cut_band_cut_stream),
        .cut_band_share_stream_i (cut_band_share_stream),
        .cut_band_shift_v2_i     (cut_band_shift_v2),
        .cut_band_ref_v3_i       (cut_band_ref_v3),
        .cut_band_corr_re_v3_i   (cut_band_corr_re_v3),
        .cut_band_corr_im_v3_i   (cut_band_corr_im_v3),
        .cut_band_quota_ref_v12_i(cut_band_quota_ref_v12),
        .cell_sums_i             (band_sums),
        .above_d16_o             (band_above_d16[b])
    );
  end

  // Gather the trips
  logic gather_valid;

  assign gather_valid = |stage_valid_i[GatherStage+:NUM_STREAMS];

  always_ff @(posedge clk) begin
    if (gather_valid) begin
      trip_v19_o <= (stage_valid_i[GatherStage] ? 1'b0 : trip_v19_o) || band_above_d16 != '0;
    end
  end

endmodule
