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

  // Cut format
  // Every cut value fits 18 signed bits, and the energies 17 unsigned bits.
  localparam int unsigned CutW = ManW;
  localparam int unsigned EnergyCutW = ManW - 1;
  localparam int unsigned ShiftW = $clog2(AccW);
  localparam int unsigned DiffW = PartW + 1;
  localparam int unsigned MissW = RawW;
  localparam int unsigned LengthW = $clog2(MissW + 1);
  localparam int signed CellExp = 25;

  // Group stages
  // Stream s enters the cut s cycles after stream 0, and every later stage follows it. The
  // suffixes name the stages of stream 0.
  localparam int unsigned CutStage = 6;
  localparam int unsigned Stages = 11;
  localparam int unsigned ShareStage = 6;
  localparam int unsigned StreamW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : gen_bad_streams
    $error("lgm_track_cells: NUM_STREAMS out of range");
  end
  if (CutStage + Stages - 1 + MaxStreams - 1 > TrackVerdictLatency - 1) begin : gen_bad_latency
    $error("lgm_track_cells: the last stream misses the verdict");
  end

  // Signed bit length
  function automatic logic [LengthW-1:0] signed_length(input logic signed [MissW-1:0] value);
    logic [  MissW-1:0] magnitude;
    logic [LengthW-1:0] length;
    magnitude = value[MissW-1] ? ~value : value;
    length = '0;
    for (int b = 0; b < MissW; b++) begin
      if (magnitude[b]) length = LengthW'(b + 1);
    end
    return length;
  endfunction

  // Stage enables
  logic [Stages-1:0] group_valid;

  for (genvar k = 0; k < Stages; k++) begin : gen_valid
    assign group_valid[k] = |stage_valid_i[CutStage-2+k+:NUM_STREAMS];
  end

  // Pick the stream of a stage
  logic [StreamW-1:0] cut_stream;
  logic [StreamW-1:0] share_stream;

  always_comb begin
    cut_stream   = '0;
    share_stream = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (stage_valid_i[CutStage-2+s]) cut_stream = StreamW'(s);
      if (stage_valid_i[CutStage-2+ShareStage+s]) share_stream = StreamW'(s);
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

  logic signed [HalfW:0] ref_upper;
  logic signed [HalfW:0] ref_lower;

  assign ref_upper = (HalfW + 1)'(ref_cut_v3[EnergyCutW-1:HalfW]);
  assign ref_lower = {1'b0, ref_cut_v3[HalfW-1:0]};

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

  // Test the cells of one stream per cycle
  logic [NumBands-1:0] above_d16;

  for (genvar b = 0; b < NumBands; b++) begin : gen_band
    // Cut the cell sums
    logic        [EnergyCutW-1:0] share_v6;
    logic signed [      CutW-1:0] gain_re_v6;
    logic signed [      CutW-1:0] gain_im_v6;

    always_ff @(posedge clk) begin
      if (group_valid[0]) begin
        share_v6   <= EnergyCutW'(cell_sums_i[cut_stream][b].ref_energy >> cut_v2);
        gain_re_v6 <= CutW'(cell_sums_i[cut_stream][b].corr_re >>> cut_v2);
        gain_im_v6 <= CutW'(cell_sums_i[cut_stream][b].corr_im >>> cut_v2);
      end
    end

    // Form partial products
    // Each energy is split at bit HalfW, so that every product is 18 x 9 bits.
    logic signed [HalfW:0] share_upper;
    logic signed [HalfW:0] share_lower;

    assign share_upper = (HalfW + 1)'(share_v6[EnergyCutW-1:HalfW]);
    assign share_lower = {1'b0, share_v6[HalfW-1:0]};

    logic signed [PartW-1:0] gain_re_hi_v7;
    logic signed [PartW-1:0] gain_re_lo_v7;
    logic signed [PartW-1:0] gain_im_hi_v7;
    logic signed [PartW-1:0] gain_im_lo_v7;
    logic signed [PartW-1:0] corr_re_hi_v7;
    logic signed [PartW-1:0] corr_re_lo_v7;
    logic signed [PartW-1:0] corr_im_hi_v7;
    logic signed [PartW-1:0] corr_im_lo_v7;

    always_ff @(posedge clk) begin
      if (group_valid[1]) begin
        gain_re_hi_v7 <= PartW'(gain_re_v6) * PartW'(ref_upper);
        gain_re_lo_v7 <= PartW'(gain_re_v6) * PartW'(ref_lower);
        gain_im_hi_v7 <= PartW'(gain_im_v6) * PartW'(ref_upper);
        gain_im_lo_v7 <= PartW'(gain_im_v6) * PartW'(ref_lower);
        corr_re_hi_v7 <= PartW'(corr_re_cut_v3) * PartW'(share_upper);
        corr_re_lo_v7 <= PartW'(corr_re_cut_v3) * PartW'(share_lower);
        corr_im_hi_v7 <= PartW'(corr_im_cut_v3) * PartW'(share_upper);
        corr_im_lo_v7 <= PartW'(corr_im_cut_v3) * PartW'(share_lower);
      end
    end

    // Subtract the job's share
    logic signed [DiffW-1:0] miss_re_hi_v8;
    logic signed [DiffW-1:0] miss_re_lo_v8;
    logic signed [DiffW-1:0] miss_im_hi_v8;
    logic signed [DiffW-1:0] miss_im_lo_v8;

    always_ff @(posedge clk) begin
      if (group_valid[2]) begin
        miss_re_hi_v8 <= DiffW'(gain_re_hi_v7) - DiffW'(corr_re_hi_v7);
        miss_re_lo_v8 <= DiffW'(gain_re_lo_v7) - DiffW'(corr_re_lo_v7);
        miss_im_hi_v8 <= DiffW'(gain_im_hi_v7) - DiffW'(corr_im_hi_v7);
        miss_im_lo_v8 <= DiffW'(gain_im_lo_v7) - DiffW'(corr_im_lo_v7);
      end
    end

    // Join the halves
    // Only bits HalfW and up take a carry, so the add is DiffW bits wide.
    logic signed [MissW-1:0] miss_re_v9;
    logic signed [MissW-1:0] miss_im_v9;

    always_ff @(posedge clk) begin
      if (group_valid[3]) begin
        miss_re_v9 <= MissW'({miss_re_hi_v8 + (miss_re_lo_v8 >>> HalfW), miss_re_lo_v8[HalfW-1:0]});
        miss_im_v9 <= MissW'({miss_im_hi_v8 + (miss_im_lo_v8 >>> HalfW), miss_im_lo_v8[HalfW-1:0]});
      end
    end

    // Measure the difference
    logic signed [  MissW-1:0] miss_re_v10;
    logic signed [  MissW-1:0] miss_im_v10;
    logic        [LengthW-1:0] miss_length_v10;
    logic        [LengthW-1:0] re_length;
    logic        [LengthW-1:0] im_length;

    assign re_length = signed_length(miss_re_v9);
    assign im_length = signed_length(miss_im_v9);

    always_ff @(posedge clk) begin
      if (group_valid[4]) begin
        miss_re_v10     <= miss_re_v9;
        miss_im_v10     <= miss_im_v9;
        miss_length_v10 <= (re_length > im_length) ? re_length : im_length;
      end
    end

    // Normalize the difference
    logic signed [FexpW-1:0] miss_shift;
    logic signed [ CutW-1:0] miss_re_v11;
    logic signed [ CutW-1:0] miss_im_v11;
    logic signed [FexpW-1:0] miss_exp_v11;

    assign miss_shift = FexpW'(miss_length_v10) - FexpW'(CutW - 1);

    always_ff @(posedge clk) begin
      if (group_valid[5]) begin
        miss_re_v11  <= CutW'((miss_shift >= 0) ? miss_re_v10 >>> miss_shift
                                                : miss_re_v10 <<< -miss_shift);
        miss_im_v11  <= CutW'((miss_shift >= 0) ? miss_im_v10 >>> miss_shift
                                                : miss_im_v10 <<< -miss_shift);
        miss_exp_v11 <= (miss_shift <<< 1) + (FexpW'(cut_v2) <<< 2);
      end
    end

    // Square the difference
    sq_parts_t               miss_re_sq_v12;
    sq_parts_t               miss_im_sq_v12;
    logic signed [FexpW-1:0] miss_exp_v12;

    always_ff @(posedge clk) begin
      if (group_valid[6]) begin
        miss_re_sq_v12 <= square_parts(miss_re_v11);
        miss_im_sq_v12 <= square_parts(miss_im_v11);
        miss_exp_v12   <= miss_exp_v11;
      end
    end

    sq_pair_t                miss_sq_pair_v13;
    logic signed [FexpW-1:0] miss_exp_v13;

    always_ff @(posedge clk) begin
      if (group_valid[7]) begin
        miss_sq_pair_v13 <= square_pair(miss_re_sq_v12, miss_im_sq_v12);
        miss_exp_v13     <= miss_exp_v12;
      end
    end

    logic        [ RawW-1:0] miss_sq_v14;
    logic signed [FexpW-1:0] miss_exp_v14;

    always_ff @(posedge clk) begin
      if (group_valid[8]) begin
        miss_sq_v14  <= square_merge(miss_sq_pair_v13);
        miss_exp_v14 <= miss_exp_v13;
      end
    end

    tfloat_t miss_v15;

    always_ff @(posedge clk) begin
      if (group_valid[9]) miss_v15 <= to_float(AccW'(miss_sq_v14), miss_exp_v14);
    end

    // Scale the limit by the cell energy
    tfloat_t share_v12;
    tparts_t limit_v13;
    tprod_t  limit_v14;
    tfloat_t limit_v15;

    always_ff @(posedge clk) begin
      if (group_valid[ShareStage]) begin
        share_v12 <= to_float(AccW'(cell_sums_i[share_stream][b].ref_energy), FexpW'(CellExp));
      end
    end

    always_ff @(posedge clk) begin
      if (group_valid[7]) limit_v13 <= multiply_parts(quota_ref_v12, share_v12);
    end

    always_ff @(posedge clk) begin
      if (group_valid[8]) limit_v14 <= multiply_sum(limit_v13);
    end

    always_ff @(posedge clk) begin
      if (group_valid[9]) limit_v15 <= normalize_product(limit_v14);
    end

    assign above_d16[b] = less_than(limit_v15, miss_v15);
  end

  // Gather the trips
  always_ff @(posedge clk) begin
    if (group_valid[Stages-1]) begin
      trip_v19_o <= (stage_valid_i[CutStage-2+Stages-1] ? 1'b0 : trip_v19_o) || above_d16 != '0;
    end
  end

endmodule
