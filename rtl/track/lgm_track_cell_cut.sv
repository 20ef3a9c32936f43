// Detector cell test cut
module lgm_track_cell_cut
  import lgm_pkg::*;
  import lgm_track_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 4,
    localparam int unsigned StreamW     = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1,
    localparam int unsigned LaneStages  = 10
) (
    input  logic                                         clk,
    input  logic                                         valid_i,
    input  logic        [12+NUM_STREAMS:0]               stage_valid_i,
    input  logic signed [        AccW-1:0]               corr_re_i,
    input  logic signed [        AccW-1:0]               corr_im_i,
    input  logic signed [        AccW-1:0]               ref_energy_i,
    input  cell_sum_t   [ NUM_STREAMS-1:0][NumBands-1:0] cell_sums_i,
    input  tfloat_t                                      quota_v9_i,
    output logic        [  LaneStages-1:0]               cut_band_valid_o,
    output logic        [     StreamW-1:0]               cut_band_cut_stream_o,
    output logic        [     StreamW-1:0]               cut_band_share_stream_o,
    output logic        [$clog2(AccW)-1:0]               cut_band_shift_v2_o,
    output logic        [        ManW-2:0]               cut_band_ref_v3_o,
    output logic signed [        ManW-1:0]               cut_band_corr_re_v3_o,
    output logic signed [        ManW-1:0]               cut_band_corr_im_v3_o,
    output tfloat_t                                      cut_band_quota_ref_v12_o
);

  // Cut format
  localparam int unsigned CutW = ManW;
  localparam int unsigned EnergyCutW = ManW - 1;
  localparam int unsigned ShiftW = $clog2(AccW);

  // Group stages
  localparam int unsigned CutStage = 6;
  localparam int unsigned ShareStage = 6;

  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : gen_bad_streams
    $error("lgm_track_cell_cut: NUM_STREAMS out of range");
  end

  // Stage enables
  for (genvar k = 0; k < LaneStages; k++) begin : gen_valid
    assign cut_band_valid_o[k] = |stage_valid_i[CutStage-2+k+:NUM_STREAMS];
  end

  // Pick the stream of a stage
  always_comb begin
    cut_band_cut_stream_o   = '0;
    cut_band_share_stream_o = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (stage_valid_i[CutStage-2+s]) cut_band_cut_stream_o = StreamW'(s);
      if (stage_valid_i[CutStage-2+ShareStage+s]) cut_band_share_stream_o = StreamW'(s);
    end
  end

  logic unused_valid;

  assign unused_valid = ^stage_valid_i[CutStage-3:2];

  // Find the common cut
  logic    [AccW-1:0] span_d1;
  logic    [AccW-1:0] span_v1;
  tfloat_t            ref_v1;

  always_comb begin
    span_d1 = ref_energy_i | (corr_re_i ^ {AccW{corr_re_i[AccW-1]}})
        | (corr_im_i ^ {AccW{corr_im_i[AccW-1]}});
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int b = 0; b < NumBands; b++) begin
        span_d1 = span_d1 | AccW'(cell_sums_i[s][b].corr_re ^ {CellW{cell_sums_i[s][b].corr_re[CellW-1]}})
            | AccW'(cell_sums_i[s][b].corr_im ^ {CellW{cell_sums_i[s][b].corr_im[CellW-1]}});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      span_v1 <= span_d1;
      ref_v1  <= to_float(ref_energy_i, '0);
    end
  end

  logic [ShiftW-1:0] cut_v2;

  always_ff @(posedge clk) begin
    if (stage_valid_i[0]) begin
      cut_v2 <= (bit_length(span_v1) > CutW - 1) ? ShiftW'(bit_length(span_v1) - (CutW - 1)) : '0;
    end
  end

  assign cut_band_shift_v2_o = cut_v2;

  // Cut the job sums
  logic        [EnergyCutW-1:0] ref_cut_v3;
  logic signed [      CutW-1:0] corr_re_cut_v3;
  logic signed [      CutW-1:0] corr_im_cut_v3;

  always_ff @(posedge clk) begin
    if (stage_valid_i[1]) begin
      ref_cut_v3     <= EnergyCutW'(ref_energy_i >> cut_v2);
      corr_re_cut_v3 <= CutW'(corr_re_i >>> cut_v2);
      corr_im_cut_v3 <= CutW'(corr_im_i >>> cut_v2);
    end
  end

  assign cut_band_ref_v3_o     = ref_cut_v3;
  assign cut_band_corr_re_v3_o = corr_re_cut_v3;
  assign cut_band_corr_im_v3_o = corr_im_cut_v3;

  // Scale the limit by the reference energy
  tparts_t quota_ref_v10;
  tprod_t  quota_ref_v11;
  tfloat_t quota_ref_v12;

  always_ff @(posedge clk) begin
    if (stage_valid_i[8]) quota_ref_v10 <= multiply_parts(quota_v9_i, ref_v1);
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[9]) quota_ref_v11 <= multiply_sum(quota_ref_v10);
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[10]) quota_ref_v12 <= normalize_product(quota_ref_v11);
  end

  assign cut_band_quota_ref_v12_o = quota_ref_v12;

endmodule
