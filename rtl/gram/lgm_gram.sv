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

  localparam int unsigned NumPairs = lgm_front_pkg::GramPairs;
  localparam int unsigned ProdW = 2 * SampleW + 1;
  localparam int unsigned SquareW = 2 * SampleW - 1;
  localparam int unsigned TreeLevels = $clog2(MaxChains);
  localparam int unsigned SumW = lgm_front_pkg::GramSumW;
  localparam int unsigned SplitW = 16;
  localparam int unsigned PartHighW = ProdW - SplitW;
  localparam int unsigned LowTreeW = SplitW + 1 + TreeLevels;
  localparam int unsigned HighTreeW = PartHighW + TreeLevels;
  localparam int unsigned SumHighW = SumW - SplitW;
  localparam int unsigned DiagW = lgm_front_pkg::GramDiagW;
  localparam int unsigned WideW = DiagW + 1;
  localparam int unsigned LoadLowW = WideW / 2;
  localparam int unsigned LoadHighW = WideW - LoadLowW;
  localparam int unsigned ShiftAmountW = 8;
  localparam int unsigned LoadShiftBase = 8;
  localparam int unsigned ShiftHeadroom = 64;
  localparam int unsigned FracBits = 2 * (SampleW - 1);
  localparam int unsigned LeadW = 6;
  localparam int unsigned CmulStages = 2;
  localparam int unsigned QStages = 6;
  localparam int unsigned Stages = 16;
  localparam logic [DiagW-1:0] DiagMax = '1;

  // Check configuration
  if (NUM_CHAINS < 1 || NUM_CHAINS > MaxChains) begin : g_bad_chains
    $error("lgm_gram: NUM_CHAINS must lie in 1..MaxChains");
  end
  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : g_bad_streams
    $error("lgm_gram: NUM_STREAMS must lie in 1..MaxStreams");
  end
  if (lgm_front_pkg::GramLatency != Stages || lgm_front_pkg::GramQLatency != QStages)
  begin : g_bad_latency
    $error("lgm_gram: stage count differs from the package latencies");
  end
  if (SumW != ProdW + TreeLevels) begin : g_bad_sum
    $error("lgm_gram: GramSumW differs from the chain sum width");
  end

  // Row and column of each off-diagonal pair
  function automatic int unsigned pair_row(input int unsigned pair);
    return (pair < 3) ? 0 : (pair < 5) ? 1 : 2;
  endfunction

  function automatic int unsigned pair_col(input int unsigned pair);
    return (pair < 3) ? pair + 1 : (pair < 5) ? pair - 1 : 3;
  endfunction

  // Check that both streams are built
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

  // Q path header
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

  // Masked lanes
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
  logic [LoadFloorW-1:0] load_floor;
  logic [LoadFloorW-1:0] floor_q3;
  logic [DiagW-1:0] used_q4;
  logic [DiagW-1:0] used_q5;
  logic [DiagW-1:0] used_q6;
  logic [DiagW-1:0] used_q7;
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

  // Diagonal sums
  logic [NUM_STREAMS-1:0][SumW-1:0] diag_sum_q7;
  lgm_front_pkg::gram_diag_t diag_q11;
  logic diag_sat_q9;

  // Off-diagonal sums
  lgm_front_pkg::gram_off_t off_q11;

  // Blocks
  gram_inv_t blocks_q16;

  // Track valid stages
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else if (soft_reset_i) valid_q <= '0;
    else valid_q <= {valid_q[Stages-1:1], ingest_gram_valid_i};
  end

  // Register the tone fields
  always_ff @(posedge clk) begin
    if (ingest_gram_valid_i) begin
      hdr_q1      <= ingest_gram_tone_i.hdr;
      tone_exp_q1 <= ingest_gram_tone_i.tone_exp;
      s_ref_q1    <= ingest_gram_tone_i.s_ref;
    end
  end

  // Carry the header
  always_ff @(posedge clk) begin
    hdr_q[0] <= hdr_q1;
    for (int s = 1; s < Stages - 2; s++) hdr_q[s] <= hdr_q[s-1];
  end

  // Build one lane per chain
  // Zero the streams outside the RU as the lane is registered, so that the multipliers see plain
  // registers. A mask after the register would drive every multiplier of the chain, and
  // synthesis by module buffers such a net in series.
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
            if (StreamCountW'(s) < ingest_gram_tone_i.hdr.nstreams) begin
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

      // Delay the lane to Q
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

  // Add the squares in 2*SampleW bits, which is enough because each square is at most 2^30.
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int r = 0; r < NUM_CHAINS; r++) begin
        square_sum_q3[k][ProdW*r+:ProdW] <= ProdW'(
            (2 * SampleW)'(square_re_q2[k][r][SquareW-1:0]) +
            (2 * SampleW)'(square_im_q2[k][r][SquareW-1:0]));
      end
    end
  end

  // Sum the cross terms, conj(h_row) * h_col
  // Pad a tree over fewer chains to the depth of the full tree, to keep the latency.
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
            .STAGES(CmulStages),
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

      // Join and carry the sums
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

      assign off_q11.re[j] = re_q11;
      assign off_q11.im[j] = im_q11;
    end else begin : g_absent
      assign off_q11.re[j] = '0;
      assign off_q11.im[j] = '0;
    end
  end

  // Scale the loading, s_ref * 2^(-2 e_t) in Q30
  // Form the loading as (load_pre + load_inc) / 2, which the next two stages add in halves.
  always_comb begin
    logic [NoiseLinW+ShiftHeadroom-1:0] widened;
    load_shift = ShiftAmountW'(LoadShiftBase) + (ShiftAmountW'(tone_exp_q1) <<< 1);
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
      widened  = (NoiseLinW + ShiftHeadroom)'(s_ref_q1) << (-load_shift);
      load_sat = widened[NoiseLinW+ShiftHeadroom-1:DiagW] != '0;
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

  // Register the saturation flag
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

  // Halve the loading
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      load_q3   <= DiagW'(load_joined >> 1);
      floor_q3  <= load_floor;
      q_meta_q3 <= q_meta_q2;
    end
  end

  // Raise the loading to the floor
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      if (load_q3[DiagW-1:LoadFloorW] != '0 || load_q3[LoadFloorW-1:0] > floor_q3) begin
        used_q4 <= load_q3;
      end else begin
        used_q4 <= DiagW'(floor_q3);
      end
      q_meta_q4 <= q_meta_q3;
    end
    if (valid_q[4]) begin
      used_q5   <= used_q4;
      lead_q5   <= lead;
      q_meta_q5 <= q_meta_q4;
    end
    if (valid_q[5]) used_q6 <= used_q5;
    if (valid_q[6]) used_q7 <= used_q6;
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
        load_float.exponent = ExpW'(lead_q5) - ExpW'(FracBits);
      end else if (load_round[InvW]) begin
        load_float.mantissa = InvW'(1) << (InvW - 1);
        load_float.exponent = ExpW'(lead_q5) - ExpW'(FracBits - 1);
      end else begin
        load_float.mantissa = load_round[InvW-1:0];
        load_float.exponent = ExpW'(lead_q5) - ExpW'(FracBits);
      end
    end
  end

  // Register the float
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      q_meta_q6 <= q_meta_q5;
      load_q6   <= load_float;
    end
  end

  // Send Q
  always_comb begin
    gram_wgen_q_o          = '0;
    gram_wgen_q_o.hdr      = q_meta_q6.hdr;
    gram_wgen_q_o.tone_exp = q_meta_q6.tone_exp;
    gram_wgen_q_o.load     = load_q6;
    gram_wgen_q_o.h        = q_h_q6;
  end

  assign gram_wgen_valid_o = valid_q[QStages];

  // Sum the diagonals
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_diag
    logic signed [LowTreeW-1:0] low_sum;
    logic signed [HighTreeW-1:0] high_sum;
    logic [SumW-1:0] sum_q7;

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

    assign diag_sum_q7[k] = sum_q7;
  end

  // Load the diagonals
  lgm_gram_diag #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_diag (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .soft_reset_i  (soft_reset_i),
      .stage_valid_i (valid_q[10:7]),
      .sum_q7_i      (diag_sum_q7),
      .used_q7_i     (used_q7),
      .nstreams_q8_i (hdr_q[6].nstreams),
      .nstreams_q10_i(hdr_q[8].nstreams),
      .diag_q11_o    (diag_q11),
      .sat_q9_o      (diag_sat_q9)
  );

  // Split the matrix into normalized blocks
  lgm_gram_block #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_block (
      .clk          (clk),
      .stage_valid_i(valid_q[15:11]),
      .diag_q11_i   (diag_q11),
      .off_q11_i    (off_q11),
      .hdr_q15_i    (hdr_q[13]),
      .blocks_q16_o (blocks_q16)
  );

  assign gram_inv_valid_o  = valid_q[16];
  assign gram_inv_blocks_o = blocks_q16;

  // Report saturation
  always_comb begin
    gram_events_o               = '0;
    gram_events_o.sat[UnitGram] = load_sat_q2 || diag_sat_q9;
  end

endmodule
