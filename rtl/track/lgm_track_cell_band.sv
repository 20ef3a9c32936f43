// Detector cell test band lane
module lgm_track_cell_band
  import lgm_pkg::*;
  import lgm_track_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 4,
    localparam int unsigned StreamW     = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1,
    localparam int unsigned LaneStages  = 10
) (
    input  logic                           clk,
    input  logic        [  LaneStages-1:0] cut_band_valid_i,
    input  logic        [     StreamW-1:0] cut_band_cut_stream_i,
    input  logic        [     StreamW-1:0] cut_band_share_stream_i,
    input  logic        [$clog2(AccW)-1:0] cut_band_shift_v2_i,
    input  logic        [        ManW-2:0] cut_band_ref_v3_i,
    input  logic signed [        ManW-1:0] cut_band_corr_re_v3_i,
    input  logic signed [        ManW-1:0] cut_band_corr_im_v3_i,
    input  tfloat_t                        cut_band_quota_ref_v12_i,
    input  cell_sum_t   [ NUM_STREAMS-1:0] cell_sums_i,
    output logic                           above_d16_o
);

  // Cut format
  // Every cut value fits 18 signed bits, and the energies 17 unsigned bits.
  localparam int unsigned CutW = ManW;
  localparam int unsigned EnergyCutW = ManW - 1;
  localparam int unsigned DiffW = PartW + 1;
  localparam int unsigned MissW = RawW;
  localparam int unsigned LengthW = $clog2(MissW + 1);
  localparam int signed CellExp = 25;

  // Group stages
  // Stream s enters the cut s cycles after stream 0, and every later stage follows it. The
  // suffixes name the stages of stream 0.
  localparam int unsigned ShareStage = 6;

  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : gen_bad_streams
    $error("lgm_track_cell_band: NUM_STREAMS out of range");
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

  // Cut the cell sums
  logic        [EnergyCutW-1:0] share_v6;
  logic signed [      CutW-1:0] gain_re_v6;
  logic signed [      CutW-1:0] gain_im_v6;

  always_ff @(posedge clk) begin
    if (cut_band_valid_i[0]) begin
      share_v6 <= EnergyCutW'(cell_sums_i[cut_band_cut_stream_i].ref_energy >> cut_band_shift_v2_i);
      gain_re_v6 <= CutW'(cell_sums_i[cut_band_cut_stream_i].corr_re >>> cut_band_shift_v2_i);
      gain_im_v6 <= CutW'(cell_sums_i[cut_band_cut_stream_i].corr_im >>> cut_band_shift_v2_i);
    end
  end

  // Form partial products
  // Each energy is split at bit HalfW, so that every product is 18 x 9 bits.
  logic signed [HalfW:0] ref_upper;
  logic signed [HalfW:0] ref_lower;
  logic signed [HalfW:0] share_upper;
  logic signed [HalfW:0] share_lower;

  assign ref_upper   = (HalfW + 1)'(cut_band_ref_v3_i[EnergyCutW-1:HalfW]);
  assign ref_lower   = {1'b0, cut_band_ref_v3_i[HalfW-1:0]};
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
    if (cut_band_valid_i[1]) begin
      gain_re_hi_v7 <= PartW'(gain_re_v6) * PartW'(ref_upper);
      gain_re_lo_v7 <= PartW'(gain_re_v6) * PartW'(ref_lower);
      gain_im_hi_v7 <= PartW'(gain_im_v6) * PartW'(ref_upper);
      gain_im_lo_v7 <= PartW'(gain_im_v6) * PartW'(ref_lower);
      corr_re_hi_v7 <= PartW'(cut_band_corr_re_v3_i) * PartW'(share_upper);
      corr_re_lo_v7 <= PartW'(cut_band_corr_re_v3_i) * PartW'(share_lower);
      corr_im_hi_v7 <= PartW'(cut_band_corr_im_v3_i) * PartW'(share_upper);
      corr_im_lo_v7 <= PartW'(cut_band_corr_im_v3_i) * PartW'(share_lower);
    end
  end

  // Subtract the job's share
  logic signed [DiffW-1:0] miss_re_hi_v8;
  logic signed [DiffW-1:0] miss_re_lo_v8;
  logic signed [DiffW-1:0] miss_im_hi_v8;
  logic signed [DiffW-1:0] miss_im_lo_v8;

  always_ff @(posedge clk) begin
    if (cut_band_valid_i[2]) begin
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
    if (cut_band_valid_i[3]) begin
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
    if (cut_band_valid_i[4]) begin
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
    if (cut_band_valid_i[5]) begin
      miss_re_v11  <= CutW'((miss_shift >= 0) ? miss_re_v10 >>> miss_shift
                                              : miss_re_v10 <<< -miss_shift);
      miss_im_v11  <= CutW'((miss_shift >= 0) ? miss_im_v10 >>> miss_shift
                                              : miss_im_v10 <<< -miss_shift);
      miss_exp_v11 <= (miss_shift <<< 1) + (FexpW'(cut_band_shift_v2_i) <<< 2);
    end
  end

  // Square the difference
  sq_parts_t               miss_re_sq_v12;
  sq_parts_t               miss_im_sq_v12;
  logic signed [FexpW-1:0] miss_exp_v12;

  always_ff @(posedge clk) begin
    if (cut_band_valid_i[6]) begin
      miss_re_sq_v12 <= square_parts(miss_re_v11);
      miss_im_sq_v12 <= square_parts(miss_im_v11);
      miss_exp_v12   <= miss_exp_v11;
    end
  end

  sq_pair_t                miss_sq_pair_v13;
  logic signed [FexpW-1:0] miss_exp_v13;

  always_ff @(posedge clk) begin
    if (cut_band_valid_i[7]) begin
      miss_sq_pair_v13 <= square_pair(miss_re_sq_v12, miss_im_sq_v12);
      miss_exp_v13     <= miss_exp_v12;
    end
  end

  logic        [ RawW-1:0] miss_sq_v14;
  logic signed [FexpW-1:0] miss_exp_v14;

  always_ff @(posedge clk) begin
    if (cut_band_valid_i[8]) begin
      miss_sq_v14  <= square_merge(miss_sq_pair_v13);
      miss_exp_v14 <= miss_exp_v13;
    end
  end

  tfloat_t miss_v15;

  always_ff @(posedge clk) begin
    if (cut_band_valid_i[9]) miss_v15 <= to_float(AccW'(miss_sq_v14), miss_exp_v14);
  end

  // Scale the limit by the cell energy
  tfloat_t share_v12;
  tparts_t limit_v13;
  tprod_t  limit_v14;
  tfloat_t limit_v15;

  always_ff @(posedge clk) begin
    if (cut_band_valid_i[ShareStage]) begin
      share_v12 <=
          to_float(AccW'(cell_sums_i[cut_band_share_stream_i].ref_energy), FexpW'(CellExp));
    end
  end

  always_ff @(posedge clk) begin
    if (cut_band_valid_i[7]) limit_v13 <= multiply_parts(cut_band_quota_ref_v12_i, share_v12);
  end

  always_ff @(posedge clk) begin
    if (cut_band_valid_i[8]) limit_v14 <= multiply_sum(limit_v13);
  end

  always_ff @(posedge clk) begin
    if (cut_band_valid_i[9]) limit_v15 <= normalize_product(limit_v14);
  end

  // Compare the miss with its limit
  assign above_d16_o = less_than(limit_v15, miss_v15);

endmodule
