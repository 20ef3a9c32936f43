// Gram matrix and block split
module lgm_gram
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_CHAINS  = 8,
    parameter int unsigned NUM_STREAMS = 4
) (
    input  logic                                          clk,
    input  logic                                          rst_ni,
    input  logic                                          soft_reset_i,
    input  cfg_t                        [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
    input  logic                                          ingest_gram_valid_i,
    input  lgm_front_pkg::ingest_gram_t                   ingest_gram_tone_i,
    output logic                                          gram_inv_valid_o,
    output gram_inv_t                                     gram_inv_blocks_o,
    output logic                                          gram_wgen_valid_o,
    output gram_q_t                                       gram_wgen_q_o,
    output events_t                                       gram_events_o
);

  localparam int unsigned NumPairs = 6;
  localparam int unsigned ProdW = 2 * SampleW + 1;
  localparam int unsigned SquareW = 2 * SampleW - 1;
  localparam int unsigned TreeLevels = $clog2(MaxChains);
  localparam int unsigned SumW = ProdW + TreeLevels;
  localparam int unsigned SplitW = 16;
  localparam int unsigned PartHighW = ProdW - SplitW;
  localparam int unsigned LowTreeW = SplitW + 1 + TreeLevels;
  localparam int unsigned HighTreeW = PartHighW + TreeLevels;
  localparam int unsigned SumHighW = SumW - SplitW;
  localparam int unsigned DiagW = 42;
  localparam int unsigned WideW = DiagW + 1;
  localparam int unsigned LoadLowW = WideW / 2;
  localparam int unsigned LoadHighW = WideW - LoadLowW;
  localparam int unsigned DiagHighW = WideW - SplitW;
  localparam int unsigned CompareLowW = DiagW / 2;
  localparam int unsigned FloorW = 32;
  localparam int unsigned ShiftAmountW = 8;
  localparam int unsigned LeadW = 6;
  localparam int unsigned KW = 6;
  localparam int unsigned NormShiftW = 6;
  localparam int unsigned CondValues = 16;
  localparam int unsigned Stages = 16;
  localparam logic [DiagW-1:0] DiagMax = '1;

  // Check configuration
  if (NUM_CHAINS < 1 || NUM_CHAINS > MaxChains) begin : g_bad_chains
    $error("lgm_gram: NUM_CHAINS must lie in 1..MaxChains");
  end
  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : g_bad_streams
    $error("lgm_gram: NUM_STREAMS must lie in 1..MaxStreams");
  end
  if (lgm_front_pkg::GramLatency != Stages || lgm_front_pkg::GramQLatency != 6)
  begin : g_bad_latency
    $error("lgm_gram: stage count differs from the package latencies");
  end

  // Row and column of each off-diagonal pair
  function automatic int unsigned pair_row(input int unsigned pair);
    return (pair < 3) ? 0 : (pair < 5) ? 1 : 2;
  endfunction

  function automatic int unsigned pair_col(input int unsigned pair);
    return (pair < 3) ? pair + 1 : (pair < 5) ? pair - 1 : 3;
  endfunction

  // A pair is built when both its streams are, and its column is the higher stream
  function automatic logic pair_built(input int unsigned pair);
    return pair_col(pair) < NUM_STREAMS;
  endfunction

  // Join the low and high chain sums
  function automatic logic [SumW-1:0] join_sum(input logic signed [LowTreeW-1:0] low,
                                               input logic signed [HighTreeW-1:0] high);
    logic [SumHighW-1:0] upper;
    upper = SumHighW'(high) + SumHighW'(low[LowTreeW-1:SplitW]);
    return {upper, low[SplitW-1:0]};
  endfunction

  // Find the right shift that leaves one guard bit in a W-bit mantissa
  function automatic logic [KW-1:0] reduce_shift(input logic [WideW-1:0] merged,
                                                 input int unsigned width);
    logic [KW-1:0] shift;
    shift = '0;
    for (int b = 0; b < WideW - 1; b++) begin
      if (merged[b] && b + 3 > int'(width)) shift = KW'(b + 3 - int'(width));
    end
    return shift;
  endfunction

  // Mark the bits of x that differ from the bit above
  function automatic logic [WideW-1:0] sign_change(input logic signed [WideW-1:0] x);
    return x ^ (x >>> 1);
  endfunction

  // Round x right by k, half up, keeping the low InvW bits
  // Only the low bits of the sum are kept, so the add is InvW + 1 bits wide.
  function automatic logic [InvW-1:0] round_right(input logic signed [WideW-1:0] x,
                                                  input logic [KW-1:0] k);
    logic [InvW:0] half;
    logic [InvW:0] half_up;
    half    = (InvW + 1)'(x >>> (k - KW'(1)));
    half_up = half + (InvW + 1)'(1);
    return (k == '0) ? InvW'(x) : InvW'(half_up >> 1);
  endfunction

  // Pick the largest of four diagonals from the low compares and the high parts
  function automatic logic [DiagW-1:0] diag_max(
      input logic [MaxStreams-1:0][DiagW-1:0] values,
      input logic [MaxStreams-1:0][MaxStreams-1:0] low_greater);
    logic [MaxStreams-1:0][MaxStreams-1:0] greater;
    logic [DiagW-1:0] largest;
    logic found;
    logic wins;
    for (int i = 0; i < MaxStreams; i++) begin
      for (int j = 0; j < MaxStreams; j++) begin
        greater[i][j] = (values[i][DiagW-1:CompareLowW] > values[j][DiagW-1:CompareLowW]) ||
            ((values[i][DiagW-1:CompareLowW] == values[j][DiagW-1:CompareLowW]) &&
             low_greater[i][j]);
      end
    end
    largest = '0;
    found   = 1'b0;
    for (int i = 0; i < MaxStreams; i++) begin
      wins = 1'b1;
      for (int j = 0; j < MaxStreams; j++) begin
        if (j != i && greater[j][i]) wins = 1'b0;
      end
      if (wins && !found) begin
        largest = values[i];
        found   = 1'b1;
      end
    end
    return largest;
  endfunction

  // Header fields along the Q path
  typedef struct packed {
    tone_hdr_t                  hdr;
    logic signed [ToneExpW-1:0] tone_exp;
  } q_meta_t;

  // Stage valids
  logic [Stages:1] valid_q;
  tone_hdr_t [Stages-3:0] hdr_q;

  // Registered input
  tone_hdr_t hdr_q1;
  logic signed [ToneExpW-1:0] tone_exp_q1;
  logic [NoiseLinW-1:0] s_ref_q1;

  // Registered lanes, zero outside the RU and the built lanes
  hmat_t h_masked;

  // Products
  logic signed [NUM_STREAMS-1:0][NUM_CHAINS-1:0][2*SampleW-1:0] square_re_q2;
  logic signed [NUM_STREAMS-1:0][NUM_CHAINS-1:0][2*SampleW-1:0] square_im_q2;
  logic [NUM_STREAMS-1:0][NUM_CHAINS*ProdW-1:0] square_sum_q3;

  // Loading
  logic signed [ShiftAmountW-1:0] load_shift;
  logic [WideW-1:0] load_pre;
  logic load_inc;
  logic load_sat;
  logic [LoadLowW:0] load_low_q2;
  logic [LoadHighW-1:0] load_high_q2;
  logic load_sat_q2;
  logic [WideW-1:0] load_joined;
  logic [DiagW-1:0] load_q3;
  logic [FloorW-1:0] load_floor;
  logic [FloorW-1:0] floor_q3;
  logic [DiagW-1:0] used_q4;
  logic [DiagW-1:0] used_q5;
  logic [DiagW-1:0] used_q6;
  logic [DiagW-1:0] used_q7;
  logic [FloorW-1:0] floor_q4;
  logic [FloorW-1:0] floor_q5;
  logic [FloorW-1:0] floor_q6;
  logic [FloorW-1:0] floor_q7;
  logic [LeadW-1:0] lead;
  logic [LeadW-1:0] lead_q5;
  logic [InvW+1:0] load_shifted;
  logic [InvW+1:0] load_shifted_up;
  logic [InvW:0] load_round;
  ufloat24_t load_float;

  // Q output
  q_meta_t q_meta_q2;
  q_meta_t q_meta_q3;
  q_meta_t q_meta_q4;
  q_meta_t q_meta_q5;
  q_meta_t q_meta_q6;
  ufloat24_t load_q6;
  hmat_t q_h_q6;

  // Loaded diagonals
  logic [DiagW-SplitW-1:0] used_high_q8;
  logic [FloorW-SplitW-1:0] floor_high_q8;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p0;
  logic [MaxStreams-1:0] diag_sat;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p_q9;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p0_q9;
  logic [MaxStreams-1:0] active_q9;
  logic diag_sat_q9;

  // Largest active diagonal and replacement
  logic [MaxStreams-1:0][DiagW-1:0] masked_p;
  logic [MaxStreams-1:0][DiagW-1:0] masked_p0;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p_q10;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p0_q10;
  logic [MaxStreams-1:0][MaxStreams-1:0] low_greater_p_q10;
  logic [MaxStreams-1:0][MaxStreams-1:0] low_greater_p0_q10;
  logic [MaxStreams-1:0][DiagW-1:0] masked_p_q10;
  logic [MaxStreams-1:0][DiagW-1:0] masked_p0_q10;
  logic [DiagW-1:0] largest_p;
  logic [DiagW-1:0] largest_p0;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p_q11;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p0_q11;

  // Off-diagonal sums at the block sets, zero for pairs that are not built
  logic signed [NumPairs-1:0][SumW-1:0] off_re_q11;
  logic signed [NumPairs-1:0][SumW-1:0] off_im_q11;

  // Block sets A, D and P0, wide
  logic signed [3:0][WideW-1:0] set_a;
  logic signed [3:0][WideW-1:0] set_d;
  logic signed [CondValues-1:0][WideW-1:0] set_p0;
  logic [WideW-1:0] merged_a;
  logic [WideW-1:0] merged_d;
  logic [WideW-1:0] merged_p0;
  logic signed [3:0][WideW-1:0] set_a_q12;
  logic signed [3:0][WideW-1:0] set_d_q12;
  logic signed [CondValues-1:0][WideW-1:0] set_p0_q12;
  logic [KW-1:0] k_a_q12;
  logic [KW-1:0] k_d_q12;
  logic [KW-1:0] k_p0_q12;
  logic [KW-1:0] k_a_q13;
  logic [KW-1:0] k_d_q13;
  logic [KW-1:0] k_p0_q13;
  logic [KW-1:0] k_a_q14;
  logic [KW-1:0] k_d_q14;
  logic [KW-1:0] k_p0_q14;
  logic [KW-1:0] k_a_q15;
  logic [KW-1:0] k_d_q15;
  logic [KW-1:0] k_p0_q15;

  // Rounded sets into the normalizers
  logic [4*InvW-1:0] round_a_q13;
  logic [4*InvW-1:0] round_d_q13;
  logic [CondValues*CondW-1:0] round_p0_q13;
  logic [4*InvW-1:0] norm_a;
  logic [4*InvW-1:0] norm_d;
  logic [CondValues*CondW-1:0] norm_p0;
  logic signed [NormShiftW-1:0] norm_shift_a;
  logic signed [NormShiftW-1:0] norm_shift_d;
  logic signed [NormShiftW-1:0] norm_shift_p0;
  logic norm_zero_a;
  logic norm_zero_d;
  logic norm_zero_p0;

  // Block outputs
  herm2_t block_a;
  herm2_t block_d;
  cond_gram_t block_p0;
  tone_hdr_t hdr_q16;
  herm2_t block_a_q16;
  blk2_t block_b_q16;
  herm2_t block_d_q16;
  cond_gram_t block_p0_q16;

  // Track valid stages
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else if (soft_reset_i) valid_q <= '0;
    else valid_q <= {valid_q[Stages-1:1], ingest_gram_valid_i};
  end

  // Register the tone fields at the unit boundary
  always_ff @(posedge clk) begin
    if (ingest_gram_valid_i) begin
      hdr_q1      <= ingest_gram_tone_i.hdr;
      tone_exp_q1 <= ingest_gram_tone_i.tone_exp;
      s_ref_q1    <= ingest_gram_tone_i.s_ref;
    end
  end

  // Carry the header along the block path
  always_ff @(posedge clk) begin
    hdr_q[0] <= hdr_q1;
    for (int s = 1; s < Stages - 2; s++) hdr_q[s] <= hdr_q[s-1];
  end

  // Build one input lane per chain
  // The streams outside the RU are zeroed as the lane is registered, so the multipliers see
  // plain registers. A mask applied after the register would drive every multiplier of the
  // chain, and synthesis by module buffers such a net in series.
  for (genvar r = 0; r < MaxChains; r++) begin : g_chain
    if (r < NUM_CHAINS) begin : g_built
      cplx16_t [NUM_STREAMS-1:0] h_q1;
      cplx16_t [NUM_STREAMS-1:0] h_q2;
      cplx16_t [NUM_STREAMS-1:0] h_q3;
      cplx16_t [NUM_STREAMS-1:0] h_q4;
      cplx16_t [NUM_STREAMS-1:0] h_q5;
      cplx16_t [NUM_STREAMS-1:0] h_q6;

      // Register the lane, zero outside the RU
      always_ff @(posedge clk) begin
        if (ingest_gram_valid_i) begin
          for (int s = 0; s < NUM_STREAMS; s++) begin
            if (3'(s) < ingest_gram_tone_i.hdr.nstreams) begin
              h_q1[s] <= ingest_gram_tone_i.h[MaxStreams*r+s];
            end else begin
              h_q1[s] <= '0;
            end
          end
        end
      end

      // Route the built streams
      for (genvar s = 0; s < MaxStreams; s++) begin : g_stream
        if (s < NUM_STREAMS) begin : g_built
          assign h_masked[MaxStreams*r+s] = h_q1[s];
          assign q_h_q6[MaxStreams*r+s]   = h_q6[s];
        end else begin : g_absent
          assign h_masked[MaxStreams*r+s] = '0;
          assign q_h_q6[MaxStreams*r+s]   = '0;
        end
      end

      // Delay the masked lane to the Q output
      always_ff @(posedge clk) begin
        if (valid_q[1]) h_q2 <= h_masked[MaxStreams*r+:NUM_STREAMS];
        if (valid_q[2]) h_q3 <= h_q2;
        if (valid_q[3]) h_q4 <= h_q3;
        if (valid_q[4]) h_q5 <= h_q4;
        if (valid_q[5]) h_q6 <= h_q5;
      end
    end else begin : g_absent
      assign h_masked[MaxStreams*r+:MaxStreams] = '0;
      assign q_h_q6[MaxStreams*r+:MaxStreams]   = '0;
    end
  end

  // Square the diagonal terms
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int r = 0; r < NUM_CHAINS; r++) begin
        square_re_q2[k][r] <= h_masked[MaxStreams*r+k].i * h_masked[MaxStreams*r+k].i;
        square_im_q2[k][r] <= h_masked[MaxStreams*r+k].q * h_masked[MaxStreams*r+k].q;
      end
    end
  end

  // Add the squares in 2*SampleW bits, because each square is at most 2^30
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int r = 0; r < NUM_CHAINS; r++) begin
        square_sum_q3[k][ProdW*r+:ProdW] <= ProdW'(
            (2 * SampleW)'(square_re_q2[k][r][SquareW-1:0]) +
            (2 * SampleW)'(square_im_q2[k][r][SquareW-1:0]));
      end
    end
  end

  // Sum the cross terms of the built pairs, conj(h_row) * h_col
  // A tree over fewer chains is delayed to the depth of the full tree, so the latency holds.
  for (genvar j = 0; j < NumPairs; j++) begin : g_pair
    if (pair_built(j)) begin : g_built
      logic [NUM_CHAINS*ProdW-1:0] cross_re;
      logic [NUM_CHAINS*ProdW-1:0] cross_im;
      logic signed [LowTreeW-1:0] re_low_sum;
      logic signed [HighTreeW-1:0] re_high_sum;
      logic signed [LowTreeW-1:0] im_low_sum;
      logic signed [HighTreeW-1:0] im_high_sum;
      logic signed [SumW-1:0] re_q7;
      logic signed [SumW-1:0] im_q7;
      logic signed [SumW-1:0] re_q8;
      logic signed [SumW-1:0] im_q8;
      logic signed [SumW-1:0] re_q9;
      logic signed [SumW-1:0] im_q9;
      logic signed [SumW-1:0] re_q10;
      logic signed [SumW-1:0] im_q10;
      logic signed [SumW-1:0] re_q11;
      logic signed [SumW-1:0] im_q11;

      for (genvar r = 0; r < NUM_CHAINS; r++) begin : g_chain
        lgm_cmul #(
            .AW    (SampleW),
            .BW    (SampleW),
            .STAGES(2),
            .CONJ_B(1'b1)
        ) u_cmul (
            .clk   (clk),
            .a_re_i(h_masked[MaxStreams*r+pair_col(j)].i),
            .a_im_i(h_masked[MaxStreams*r+pair_col(j)].q),
            .b_re_i(h_masked[MaxStreams*r+pair_row(j)].i),
            .b_im_i(h_masked[MaxStreams*r+pair_row(j)].q),
            .p_re_o(cross_re[ProdW*r+:ProdW]),
            .p_im_o(cross_im[ProdW*r+:ProdW])
        );
      end

      lgm_gram_split_sum #(
          .N      (NUM_CHAINS),
          .IW     (ProdW),
          .SPLIT_W(SplitW),
          .LEVELS (TreeLevels)
      ) u_sum_re (
          .clk   (clk),
          .in_i  (cross_re),
          .low_o (re_low_sum),
          .high_o(re_high_sum)
      );

      lgm_gram_split_sum #(
          .N      (NUM_CHAINS),
          .IW     (ProdW),
          .SPLIT_W(SplitW),
          .LEVELS (TreeLevels)
      ) u_sum_im (
          .clk   (clk),
          .in_i  (cross_im),
          .low_o (im_low_sum),
          .high_o(im_high_sum)
      );

      // Join the low and high sums and carry them to the block sets
      always_ff @(posedge clk) begin
        if (valid_q[6]) begin
          re_q7 <= join_sum(re_low_sum, re_high_sum);
          im_q7 <= join_sum(im_low_sum, im_high_sum);
        end
        if (valid_q[7]) begin
          re_q8 <= re_q7;
          im_q8 <= im_q7;
        end
        if (valid_q[8]) begin
          re_q9 <= re_q8;
          im_q9 <= im_q8;
        end
        if (valid_q[9]) begin
          re_q10 <= re_q9;
          im_q10 <= im_q9;
        end
        if (valid_q[10]) begin
          re_q11 <= re_q10;
          im_q11 <= im_q10;
        end
      end

      assign off_re_q11[j] = re_q11;
      assign off_im_q11[j] = im_q11;
    end else begin : g_absent
      assign off_re_q11[j] = '0;
      assign off_im_q11[j] = '0;
    end
  end

  // Scale the loading to the tone, s_ref * 2^(-2 e_t) in Q30
  // The loading is (load_pre + load_inc) / 2, which the next two stages add in halves.
  always_comb begin
    logic [NoiseLinW+64-1:0] widened;
    load_shift = ShiftAmountW'(8) + (ShiftAmountW'(tone_exp_q1) <<< 1);
    load_sat   = 1'b0;
    load_pre   = '0;
    load_inc   = 1'b0;
    widened    = '0;
    if (load_shift == '0) begin
      load_pre = WideW'(s_ref_q1) << 1;
    end else if (load_shift > 0) begin
      load_pre = WideW'(s_ref_q1 >> (load_shift - ShiftAmountW'(1)));
      load_inc = 1'b1;
    end else begin
      widened  = (NoiseLinW + 64)'(s_ref_q1) << (-load_shift);
      load_sat = widened[NoiseLinW+64-1:DiagW] != '0;
      load_pre = {load_sat ? DiagMax : widened[DiagW-1:0], 1'b0};
    end
  end

  // Round the low half of the loading
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      load_low_q2 <= (LoadLowW + 1)'(load_pre[LoadLowW-1:0]) + (LoadLowW + 1)'(load_inc);
      load_high_q2 <= load_pre[WideW-1:LoadLowW];
      q_meta_q2 <= '{hdr: hdr_q1, tone_exp: tone_exp_q1};
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) load_sat_q2 <= 1'b0;
    else if (soft_reset_i) load_sat_q2 <= 1'b0;
    else load_sat_q2 <= valid_q[1] && load_sat;
  end

  // Pick the floor of the context
  always_comb begin
    load_floor = '0;
    for (int slot = 0; slot < NumCtxSlots; slot++) begin
      if (q_meta_q2.hdr.ctx == CtxW'(slot)) load_floor = seq_all_ctx_cfg_i[slot].load_floor;
    end
  end

  // Carry into the high half of the loading
  assign load_joined = {
    load_high_q2 + LoadHighW'(load_low_q2[LoadLowW]), load_low_q2[LoadLowW-1:0]
  };

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      load_q3   <= DiagW'(load_joined >> 1);
      floor_q3  <= load_floor;
      q_meta_q3 <= q_meta_q2;
    end
  end

  // Raise the loading to the floor, comparing the 32 bits of the floor only
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      if (load_q3[DiagW-1:FloorW] != '0 || load_q3[FloorW-1:0] > floor_q3) used_q4 <= load_q3;
      else used_q4 <= DiagW'(floor_q3);
      floor_q4  <= floor_q3;
      q_meta_q4 <= q_meta_q3;
    end
    if (valid_q[4]) begin
      used_q5   <= used_q4;
      floor_q5  <= floor_q4;
      lead_q5   <= lead;
      q_meta_q5 <= q_meta_q4;
    end
    if (valid_q[5]) begin
      used_q6  <= used_q5;
      floor_q6 <= floor_q5;
    end
    if (valid_q[6]) begin
      used_q7  <= used_q6;
      floor_q7 <= floor_q6;
    end
  end

  // Find the leading one of the loading
  always_comb begin
    lead = '0;
    for (int b = 0; b < DiagW; b++) begin
      if (used_q4[b]) lead = LeadW'(b);
    end
  end

  // Convert the loading to a float
  always_comb begin
    load_float      = '0;
    load_shifted    = (InvW + 2)'(used_q5 >> (lead_q5 - LeadW'(InvW)));
    load_shifted_up = load_shifted + (InvW + 2)'(1);
    load_round      = (InvW + 1)'(load_shifted_up >> 1);
    if (used_q5 != '0) begin
      if (lead_q5 <= LeadW'(InvW - 1)) begin
        load_float.mantissa = InvW'(used_q5 << (LeadW'(InvW - 1) - lead_q5));
        load_float.exponent = ExpW'(lead_q5) - ExpW'(30);
      end else if (load_round[InvW]) begin
        load_float.mantissa = InvW'(1) << (InvW - 1);
        load_float.exponent = ExpW'(lead_q5) - ExpW'(29);
      end else begin
        load_float.mantissa = load_round[InvW-1:0];
        load_float.exponent = ExpW'(lead_q5) - ExpW'(30);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      q_meta_q6 <= q_meta_q5;
      load_q6   <= load_float;
    end
  end

  // Send Q with the lanes that are built
  always_comb begin
    gram_wgen_q_o          = '0;
    gram_wgen_q_o.hdr      = q_meta_q6.hdr;
    gram_wgen_q_o.tone_exp = q_meta_q6.tone_exp;
    gram_wgen_q_o.load     = load_q6;
    gram_wgen_q_o.h        = q_h_q6;
  end

  assign gram_wgen_valid_o = valid_q[6];

  // Split the loadings for the diagonal adds
  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      used_high_q8  <= used_q7[DiagW-1:SplitW];
      floor_high_q8 <= floor_q7[FloorW-1:SplitW];
    end
  end

  // Carry the whole loadings for the diagonals of streams that are not built
  if (NUM_STREAMS < MaxStreams) begin : g_load_only
    logic [ DiagW-1:0] used_q8;
    logic [FloorW-1:0] floor_q8;

    always_ff @(posedge clk) begin
      if (valid_q[7]) begin
        used_q8  <= used_q7;
        floor_q8 <= floor_q7;
      end
    end
  end

  // Sum and load the diagonals of the built streams
  for (genvar k = 0; k < MaxStreams; k++) begin : g_diag
    if (k < NUM_STREAMS) begin : g_built
      logic signed [LowTreeW-1:0] low_sum;
      logic signed [HighTreeW-1:0] high_sum;
      logic [SumW-1:0] sum_q7;
      logic [SplitW:0] low_p_q8;
      logic [SplitW:0] low_p0_q8;
      logic [SumHighW-1:0] high_q8;
      logic [DiagHighW-1:0] high_p;
      logic [DiagHighW-2:0] high_p0;

      lgm_gram_split_sum #(
          .N      (NUM_CHAINS),
          .IW     (ProdW),
          .SPLIT_W(SplitW),
          .LEVELS (TreeLevels)
      ) u_sum_diag (
          .clk   (clk),
          .in_i  (square_sum_q3[k]),
          .low_o (low_sum),
          .high_o(high_sum)
      );

      // Join the low and high chain sums
      always_ff @(posedge clk) begin
        if (valid_q[6]) sum_q7 <= join_sum(low_sum, high_sum);
      end

      // Load the low halves
      always_ff @(posedge clk) begin
        if (valid_q[7]) begin
          low_p_q8  <= (SplitW + 1)'(sum_q7[SplitW-1:0]) + (SplitW + 1)'(used_q7[SplitW-1:0]);
          low_p0_q8 <= (SplitW + 1)'(sum_q7[SplitW-1:0]) + (SplitW + 1)'(floor_q7[SplitW-1:0]);
          high_q8   <= sum_q7[SumW-1:SplitW];
        end
      end

      // Load the high halves, saturating the loaded diagonal
      assign high_p = DiagHighW'(high_q8) + DiagHighW'(used_high_q8) + DiagHighW'(low_p_q8[SplitW]);
      assign high_p0 = (DiagHighW - 1)'(high_q8) + (DiagHighW - 1)'(floor_high_q8) +
          (DiagHighW - 1)'(low_p0_q8[SplitW]);
      assign diag_sat[k] = high_p[DiagHighW-1];
      assign diag_p[k] = diag_sat[k] ? DiagMax : {high_p[DiagHighW-2:0], low_p_q8[SplitW-1:0]};
      assign diag_p0[k] = {high_p0, low_p0_q8[SplitW-1:0]};
    end else begin : g_absent
      // The Gram sum of a stream that is not built is zero, so the loaded diagonals are the
      // loadings themselves and never saturate.
      assign diag_sat[k] = 1'b0;
      assign diag_p[k]   = g_load_only.used_q8;
      assign diag_p0[k]  = DiagW'(g_load_only.floor_q8);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      for (int k = 0; k < MaxStreams; k++) begin
        active_q9[k] <= 3'(k) < hdr_q[6].nstreams;
      end
      diag_p_q9  <= diag_p;
      diag_p0_q9 <= diag_p0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) diag_sat_q9 <= 1'b0;
    else if (soft_reset_i) diag_sat_q9 <= 1'b0;
    else diag_sat_q9 <= valid_q[8] && (diag_sat != '0);
  end

  // Zero the diagonals of inactive streams for the largest one
  always_comb begin
    for (int k = 0; k < MaxStreams; k++) begin
      masked_p[k]  = active_q9[k] ? diag_p_q9[k] : '0;
      masked_p0[k] = active_q9[k] ? diag_p0_q9[k] : '0;
    end
  end

  // Compare the low halves of every pair of diagonals
  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      for (int i = 0; i < MaxStreams; i++) begin
        for (int j = 0; j < MaxStreams; j++) begin
          low_greater_p_q10[i][j] <= masked_p[i][CompareLowW-1:0] > masked_p[j][CompareLowW-1:0];
          low_greater_p0_q10[i][j] <= masked_p0[i][CompareLowW-1:0] > masked_p0[j][CompareLowW-1:0];
        end
      end
      masked_p_q10  <= masked_p;
      masked_p0_q10 <= masked_p0;
      diag_p_q10    <= diag_p_q9;
      diag_p0_q10   <= diag_p0_q9;
    end
  end

  // Finish the compares on the high halves
  assign largest_p  = diag_max(masked_p_q10, low_greater_p_q10);
  assign largest_p0 = diag_max(masked_p0_q10, low_greater_p0_q10);

  // Replace the diagonals of unused streams
  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      for (int k = 0; k < MaxStreams; k++) begin
        if (hdr_q[8].nstreams != '0 && 3'(k) >= hdr_q[8].nstreams) begin
          diag_p_q11[k]  <= largest_p;
          diag_p0_q11[k] <= largest_p0;
        end else begin
          diag_p_q11[k]  <= diag_p_q10[k];
          diag_p0_q11[k] <= diag_p0_q10[k];
        end
      end
    end
  end

  // Gather the block sets
  always_comb begin
    set_a[0] = WideW'(diag_p_q11[0]);
    set_a[1] = WideW'(diag_p_q11[1]);
    set_a[2] = WideW'($signed(off_re_q11[0]));
    set_a[3] = WideW'($signed(off_im_q11[0]));
    set_d[0] = WideW'(diag_p_q11[2]);
    set_d[1] = WideW'(diag_p_q11[3]);
    set_d[2] = WideW'($signed(off_re_q11[5]));
    set_d[3] = WideW'($signed(off_im_q11[5]));
    for (int k = 0; k < MaxStreams; k++) set_p0[k] = WideW'(diag_p0_q11[k]);
    for (int j = 0; j < NumPairs; j++) begin
      set_p0[MaxStreams+2*j]   = WideW'($signed(off_re_q11[j]));
      set_p0[MaxStreams+2*j+1] = WideW'($signed(off_im_q11[j]));
    end
  end

  // Merge the sign changes of each set
  always_comb begin
    merged_a  = '0;
    merged_d  = '0;
    merged_p0 = '0;
    for (int m = 0; m < 4; m++) begin
      merged_a |= sign_change(set_a[m]);
      merged_d |= sign_change(set_d[m]);
    end
    for (int m = 0; m < CondValues; m++) merged_p0 |= sign_change(set_p0[m]);
  end

  always_ff @(posedge clk) begin
    if (valid_q[11]) begin
      set_a_q12  <= set_a;
      set_d_q12  <= set_d;
      set_p0_q12 <= set_p0;
      k_a_q12    <= reduce_shift(merged_a, InvW);
      k_d_q12    <= reduce_shift(merged_d, InvW);
      k_p0_q12   <= reduce_shift(merged_p0, CondW);
    end
  end

  // Round each set to its mantissa width
  always_ff @(posedge clk) begin
    if (valid_q[12]) begin
      for (int m = 0; m < 4; m++) begin
        round_a_q13[InvW*m+:InvW] <= round_right(set_a_q12[m], k_a_q12);
        round_d_q13[InvW*m+:InvW] <= round_right(set_d_q12[m], k_d_q12);
      end
      for (int m = 0; m < CondValues; m++) begin
        round_p0_q13[CondW*m+:CondW] <= CondW'(round_right(set_p0_q12[m], k_p0_q12));
      end
      k_a_q13  <= k_a_q12;
      k_d_q13  <= k_d_q12;
      k_p0_q13 <= k_p0_q12;
    end
    if (valid_q[13]) begin
      k_a_q14  <= k_a_q13;
      k_d_q14  <= k_d_q13;
      k_p0_q14 <= k_p0_q13;
    end
    if (valid_q[14]) begin
      k_a_q15  <= k_a_q14;
      k_d_q15  <= k_d_q14;
      k_p0_q15 <= k_p0_q14;
    end
  end

  // Normalize each block
  lgm_normalize #(
      .N (4),
      .W (InvW),
      .SW(NormShiftW)
  ) u_norm_a (
      .clk    (clk),
      .x_i    (round_a_q13),
      .y_o    (norm_a),
      .shift_o(norm_shift_a),
      .zero_o (norm_zero_a)
  );

  lgm_normalize #(
      .N (4),
      .W (InvW),
      .SW(NormShiftW)
  ) u_norm_d (
      .clk    (clk),
      .x_i    (round_d_q13),
      .y_o    (norm_d),
      .shift_o(norm_shift_d),
      .zero_o (norm_zero_d)
  );

  lgm_normalize #(
      .N (CondValues),
      .W (CondW),
      .SW(NormShiftW)
  ) u_norm_p0 (
      .clk    (clk),
      .x_i    (round_p0_q13),
      .y_o    (norm_p0),
      .shift_o(norm_shift_p0),
      .zero_o (norm_zero_p0)
  );

  // Assemble the blocks, E = k - n - 7 for 24 bits and k - n - 15 for 16 bits
  always_comb begin
    block_a.exponent  = ExpW'(k_a_q15) - ExpW'($signed(norm_shift_a)) - ExpW'(7);
    block_a.d11       = norm_a[0*InvW+:InvW];
    block_a.d22       = norm_a[1*InvW+:InvW];
    block_a.off12.i   = norm_a[2*InvW+:InvW];
    block_a.off12.q   = norm_a[3*InvW+:InvW];
    block_d.exponent  = ExpW'(k_d_q15) - ExpW'($signed(norm_shift_d)) - ExpW'(7);
    block_d.d11       = norm_d[0*InvW+:InvW];
    block_d.d22       = norm_d[1*InvW+:InvW];
    block_d.off12.i   = norm_d[2*InvW+:InvW];
    block_d.off12.q   = norm_d[3*InvW+:InvW];
    block_p0.exponent = ExpW'(k_p0_q15) - ExpW'($signed(norm_shift_p0)) - ExpW'(15);
    block_p0.d11      = norm_p0[0*CondW+:CondW];
    block_p0.d22      = norm_p0[1*CondW+:CondW];
    block_p0.d33      = norm_p0[2*CondW+:CondW];
    block_p0.d44      = norm_p0[3*CondW+:CondW];
    block_p0.off      = norm_p0[MaxStreams*CondW+:2*NumPairs*CondW];
  end

  always_ff @(posedge clk) begin
    if (valid_q[15]) begin
      hdr_q16      <= hdr_q[13];
      block_a_q16  <= block_a;
      block_d_q16  <= block_d;
      block_p0_q16 <= block_p0;
    end
  end

  // Form block B only when a stream above the first two is built
  if (NUM_STREAMS > 2) begin : g_block_b
    logic signed [7:0][WideW-1:0] set_b;
    logic [WideW-1:0] merged_b;
    logic signed [7:0][WideW-1:0] set_b_q12;
    logic [KW-1:0] k_b_q12;
    logic [KW-1:0] k_b_q13;
    logic [KW-1:0] k_b_q14;
    logic [KW-1:0] k_b_q15;
    logic [8*InvW-1:0] round_b_q13;
    logic [8*InvW-1:0] norm_b;
    logic signed [NormShiftW-1:0] norm_shift_b;
    logic norm_zero_b;
    blk2_t block_b;

    // Gather and merge the set
    always_comb begin
      merged_b = '0;
      for (int m = 0; m < 4; m++) begin
        set_b[2*m]   = WideW'($signed(off_re_q11[m+1]));
        set_b[2*m+1] = WideW'($signed(off_im_q11[m+1]));
      end
      for (int m = 0; m < 8; m++) merged_b |= sign_change(set_b[m]);
    end

    // Round the set to its mantissa width
    always_ff @(posedge clk) begin
      if (valid_q[11]) begin
        set_b_q12 <= set_b;
        k_b_q12   <= reduce_shift(merged_b, InvW);
      end
      if (valid_q[12]) begin
        for (int m = 0; m < 8; m++) begin
          round_b_q13[InvW*m+:InvW] <= round_right(set_b_q12[m], k_b_q12);
        end
        k_b_q13 <= k_b_q12;
      end
      if (valid_q[13]) k_b_q14 <= k_b_q13;
      if (valid_q[14]) k_b_q15 <= k_b_q14;
    end

    lgm_normalize #(
        .N (8),
        .W (InvW),
        .SW(NormShiftW)
    ) u_norm_b (
        .clk    (clk),
        .x_i    (round_b_q13),
        .y_o    (norm_b),
        .shift_o(norm_shift_b),
        .zero_o (norm_zero_b)
    );

    // Assemble the block
    always_comb begin
      block_b.exponent = ExpW'(k_b_q15) - ExpW'($signed(norm_shift_b)) - ExpW'(7);
      for (int m = 0; m < 4; m++) begin
        block_b.entry[m].i = norm_b[(2*m)*InvW+:InvW];
        block_b.entry[m].q = norm_b[(2*m+1)*InvW+:InvW];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[15]) block_b_q16 <= block_b;
    end

    // Sink the zero flag that the block path does not need
    logic unused_zero;
    assign unused_zero = norm_zero_b;
  end else begin : g_block_b_zero
    // Every pair of B holds a stream that is not built, so B is an all-zero set, whose
    // exponent is -7.
    assign block_b_q16 = '{exponent: -ExpW'(7), entry: '0};
  end

  assign gram_inv_valid_o = valid_q[16];

  always_comb begin
    gram_inv_blocks_o     = '0;
    gram_inv_blocks_o.hdr = hdr_q16;
    gram_inv_blocks_o.a   = block_a_q16;
    gram_inv_blocks_o.b   = block_b_q16;
    gram_inv_blocks_o.d   = block_d_q16;
    gram_inv_blocks_o.p0  = block_p0_q16;
  end

  // Report saturation
  always_comb begin
    gram_events_o               = '0;
    gram_events_o.sat[UnitGram] = load_sat_q2 || diag_sat_q9;
  end

  // Sink flags that the block path does not need
  logic unused_flags;
  assign unused_flags = ^{norm_zero_a, norm_zero_d, norm_zero_p0};

endmodule
