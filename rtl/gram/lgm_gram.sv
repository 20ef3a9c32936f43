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
  localparam int unsigned SumW = ProdW + $clog2(MaxChains);
  localparam int unsigned DiagW = 42;
  localparam int unsigned WideW = DiagW + 1;
  localparam int unsigned ShiftAmountW = 8;
  localparam int unsigned LeadW = 6;
  localparam int unsigned KW = 6;
  localparam int unsigned NormShiftW = 6;
  localparam int unsigned CondValues = 16;
  localparam logic [DiagW-1:0] DiagMax = '1;

  // Check configuration
  if (NUM_CHAINS < 1 || NUM_CHAINS > MaxChains) begin : g_bad_chains
    $error("lgm_gram: NUM_CHAINS must lie in 1..MaxChains");
  end
  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : g_bad_streams
    $error("lgm_gram: NUM_STREAMS must lie in 1..MaxStreams");
  end
  if (lgm_front_pkg::GramLatency != 14 || lgm_front_pkg::GramQLatency != 5) begin : g_bad_latency
    $error("lgm_gram: stage count differs from the package latencies");
  end

  // Row and column of each off-diagonal pair
  function automatic int unsigned pair_row(input int unsigned pair);
    return (pair < 3) ? 0 : (pair < 5) ? 1 : 2;
  endfunction

  function automatic int unsigned pair_col(input int unsigned pair);
    return (pair < 3) ? pair + 1 : (pair < 5) ? pair - 1 : 3;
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

  // Round x right by k, half up
  function automatic logic signed [WideW-1:0] round_right(input logic signed [WideW-1:0] x,
                                                          input logic [KW-1:0] k);
    logic signed [WideW-1:0] half;
    half = x >>> (k - KW'(1));
    return (k == '0) ? x : ((half + WideW'(1)) >>> 1);
  endfunction

  function automatic logic [DiagW-1:0] diag_max(input logic [DiagW-1:0] left,
                                                input logic [DiagW-1:0] right);
    return (right > left) ? right : left;
  endfunction

  // Stage valids
  logic valid_q1;
  logic valid_q2;
  logic valid_q3;
  logic valid_q4;
  logic valid_q5;
  logic valid_q6;
  logic valid_q7;
  logic valid_q8;
  logic valid_q9;
  logic valid_q10;
  logic valid_q11;
  logic valid_q12;
  logic valid_q13;
  logic valid_q14;
  tone_hdr_t [12:0] hdr_q;

  // Registered input
  lgm_front_pkg::ingest_gram_t input_q1;

  // Input masking
  hmat_t h_masked;

  // Products and sums
  logic signed [MaxStreams-1:0][MaxChains-1:0][2*SampleW-1:0] square_re_q2;
  logic signed [MaxStreams-1:0][MaxChains-1:0][2*SampleW-1:0] square_im_q2;
  logic [MaxStreams-1:0][MaxChains*ProdW-1:0] square_sum_q3;
  logic [NumPairs-1:0][MaxChains*ProdW-1:0] cross_re;
  logic [NumPairs-1:0][MaxChains*ProdW-1:0] cross_im;
  logic signed [MaxStreams-1:0][SumW-1:0] diag_sum;
  logic signed [NumPairs-1:0][SumW-1:0] off_re_sum;
  logic signed [NumPairs-1:0][SumW-1:0] off_im_sum;

  // Loading
  logic signed [ShiftAmountW-1:0] load_shift;
  logic [DiagW-1:0] load_scaled;
  logic load_sat;
  logic [DiagW-1:0] load_q2;
  logic load_sat_q2;
  logic [31:0] load_floor;
  logic [DiagW-1:0] used_q3;
  logic [DiagW-1:0] used_q4;
  logic [DiagW-1:0] used_q5;
  logic [DiagW-1:0] used_q6;
  logic [31:0] floor_q3;
  logic [31:0] floor_q4;
  logic [31:0] floor_q5;
  logic [31:0] floor_q6;
  logic [LeadW-1:0] lead;
  logic [LeadW-1:0] lead_q4;
  logic [InvW:0] load_round;
  ufloat24_t load_float;

  // Q output
  lgm_front_pkg::ingest_gram_t tone_q2;
  lgm_front_pkg::ingest_gram_t tone_q3;
  lgm_front_pkg::ingest_gram_t tone_q4;
  gram_q_t q_out_q5;

  // Loaded diagonals and replacement
  logic [MaxStreams-1:0][DiagW-1:0] diag_p;
  logic [MaxStreams-1:0] diag_sat;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p_q7;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p0_q7;
  logic signed [NumPairs-1:0][SumW-1:0] off_re_q7;
  logic signed [NumPairs-1:0][SumW-1:0] off_im_q7;
  logic diag_sat_q7;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p_q8;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p0_q8;
  logic [1:0][DiagW-1:0] pair_max_p_q8;
  logic [1:0][DiagW-1:0] pair_max_p0_q8;
  logic signed [NumPairs-1:0][SumW-1:0] off_re_q8;
  logic signed [NumPairs-1:0][SumW-1:0] off_im_q8;
  logic [MaxStreams-1:0] active_q7;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p_q9;
  logic [MaxStreams-1:0][DiagW-1:0] diag_p0_q9;
  logic signed [NumPairs-1:0][SumW-1:0] off_re_q9;
  logic signed [NumPairs-1:0][SumW-1:0] off_im_q9;

  // Block sets, wide
  logic signed [3:0][WideW-1:0] set_a;
  logic signed [7:0][WideW-1:0] set_b;
  logic signed [3:0][WideW-1:0] set_d;
  logic signed [CondValues-1:0][WideW-1:0] set_p0;
  logic [WideW-1:0] merged_a;
  logic [WideW-1:0] merged_b;
  logic [WideW-1:0] merged_d;
  logic [WideW-1:0] merged_p0;
  logic signed [3:0][WideW-1:0] set_a_q10;
  logic signed [7:0][WideW-1:0] set_b_q10;
  logic signed [3:0][WideW-1:0] set_d_q10;
  logic signed [CondValues-1:0][WideW-1:0] set_p0_q10;
  logic [3:0][KW-1:0] k_q10;
  logic [3:0][KW-1:0] k_q11;
  logic [3:0][KW-1:0] k_q12;
  logic [3:0][KW-1:0] k_q13;

  // Rounded sets into the normalizers
  logic [4*InvW-1:0] round_a_q11;
  logic [8*InvW-1:0] round_b_q11;
  logic [4*InvW-1:0] round_d_q11;
  logic [CondValues*CondW-1:0] round_p0_q11;
  logic [4*InvW-1:0] norm_a;
  logic [8*InvW-1:0] norm_b;
  logic [4*InvW-1:0] norm_d;
  logic [CondValues*CondW-1:0] norm_p0;
  logic signed [3:0][NormShiftW-1:0] norm_shift;
  logic [3:0] norm_zero;

  // Block outputs
  gram_inv_t blocks;
  gram_inv_t blocks_q14;

  // Track valid stages
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1  <= 1'b0;
      valid_q2  <= 1'b0;
      valid_q3  <= 1'b0;
      valid_q4  <= 1'b0;
      valid_q5  <= 1'b0;
      valid_q6  <= 1'b0;
      valid_q7  <= 1'b0;
      valid_q8  <= 1'b0;
      valid_q9  <= 1'b0;
      valid_q10 <= 1'b0;
      valid_q11 <= 1'b0;
      valid_q12 <= 1'b0;
      valid_q13 <= 1'b0;
      valid_q14 <= 1'b0;
    end else if (soft_reset_i) begin
      valid_q1  <= 1'b0;
      valid_q2  <= 1'b0;
      valid_q3  <= 1'b0;
      valid_q4  <= 1'b0;
      valid_q5  <= 1'b0;
      valid_q6  <= 1'b0;
      valid_q7  <= 1'b0;
      valid_q8  <= 1'b0;
      valid_q9  <= 1'b0;
      valid_q10 <= 1'b0;
      valid_q11 <= 1'b0;
      valid_q12 <= 1'b0;
      valid_q13 <= 1'b0;
      valid_q14 <= 1'b0;
    end else begin
      valid_q1  <= ingest_gram_valid_i;
      valid_q2  <= valid_q1;
      valid_q3  <= valid_q2;
      valid_q4  <= valid_q3;
      valid_q5  <= valid_q4;
      valid_q6  <= valid_q5;
      valid_q7  <= valid_q6;
      valid_q8  <= valid_q7;
      valid_q9  <= valid_q8;
      valid_q10 <= valid_q9;
      valid_q11 <= valid_q10;
      valid_q12 <= valid_q11;
      valid_q13 <= valid_q12;
      valid_q14 <= valid_q13;
    end
  end

  // Register the tone at the unit boundary
  always_ff @(posedge clk) begin
    if (ingest_gram_valid_i) input_q1 <= ingest_gram_tone_i;
  end

  // Carry the header along the block path
  always_ff @(posedge clk) begin
    hdr_q[0] <= input_q1.hdr;
    for (int s = 1; s < 13; s++) hdr_q[s] <= hdr_q[s-1];
  end

  // Zero absent chains and the streams outside the RU
  always_comb begin
    for (int r = 0; r < MaxChains; r++) begin
      for (int s = 0; s < MaxStreams; s++) begin
        if (r < NUM_CHAINS && s < NUM_STREAMS && 3'(s) < input_q1.hdr.nstreams) begin
          h_masked[MaxStreams*r+s] = input_q1.h[MaxStreams*r+s];
        end else begin
          h_masked[MaxStreams*r+s] = '0;
        end
      end
    end
  end

  // Square the diagonal terms
  always_ff @(posedge clk) begin
    for (int k = 0; k < MaxStreams; k++) begin
      for (int r = 0; r < MaxChains; r++) begin
        square_re_q2[k][r] <= h_masked[MaxStreams*r+k].i * h_masked[MaxStreams*r+k].i;
        square_im_q2[k][r] <= h_masked[MaxStreams*r+k].q * h_masked[MaxStreams*r+k].q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < MaxStreams; k++) begin
      for (int r = 0; r < MaxChains; r++) begin
        square_sum_q3[k][ProdW*r+:ProdW] <= ProdW'(square_re_q2[k][r]) + ProdW'(square_im_q2[k][r]);
      end
    end
  end

  // Multiply the cross terms, conj(h_row) * h_col
  for (genvar j = 0; j < NumPairs; j++) begin : g_pair
    for (genvar r = 0; r < MaxChains; r++) begin : g_chain
      lgm_cmul #(
          .AW    (SampleW),
          .BW    (SampleW),
          .STAGES(2),
          .CONJ_B(1'b1)
      ) u_cmul (
          .clk   (clk),
          .en_i  (1'b1),
          .a_re_i(h_masked[MaxStreams*r+pair_col(j)].i),
          .a_im_i(h_masked[MaxStreams*r+pair_col(j)].q),
          .b_re_i(h_masked[MaxStreams*r+pair_row(j)].i),
          .b_im_i(h_masked[MaxStreams*r+pair_row(j)].q),
          .p_re_o(cross_re[j][ProdW*r+:ProdW]),
          .p_im_o(cross_im[j][ProdW*r+:ProdW])
      );
    end

    lgm_add_tree #(
        .N (MaxChains),
        .IW(ProdW),
        .OW(SumW)
    ) u_sum_re (
        .clk  (clk),
        .en_i (1'b1),
        .in_i (cross_re[j]),
        .sum_o(off_re_sum[j])
    );

    lgm_add_tree #(
        .N (MaxChains),
        .IW(ProdW),
        .OW(SumW)
    ) u_sum_im (
        .clk  (clk),
        .en_i (1'b1),
        .in_i (cross_im[j]),
        .sum_o(off_im_sum[j])
    );
  end

  // Sum the diagonal terms
  for (genvar k = 0; k < MaxStreams; k++) begin : g_diag
    lgm_add_tree #(
        .N (MaxChains),
        .IW(ProdW),
        .OW(SumW)
    ) u_sum_diag (
        .clk  (clk),
        .en_i (1'b1),
        .in_i (square_sum_q3[k]),
        .sum_o(diag_sum[k])
    );
  end

  // Scale the loading to the tone, s_ref * 2^(-2 e_t) in Q30
  always_comb begin
    logic [NoiseLinW+64-1:0] widened;
    logic [NoiseLinW-1:0] half;
    logic [NoiseLinW:0] half_up;
    load_shift  = ShiftAmountW'(8) + (ShiftAmountW'(input_q1.tone_exp) <<< 1);
    load_sat    = 1'b0;
    load_scaled = '0;
    widened     = '0;
    half        = '0;
    half_up     = '0;
    if (load_shift == '0) begin
      load_scaled = DiagW'(input_q1.s_ref);
    end else if (load_shift > 0) begin
      half = input_q1.s_ref >> (load_shift - ShiftAmountW'(1));
      half_up = (NoiseLinW + 1)'(half) + (NoiseLinW + 1)'(1);
      load_scaled = DiagW'(half_up >> 1);
    end else begin
      widened = (NoiseLinW + 64)'(input_q1.s_ref) << (-load_shift);
      load_sat = widened[NoiseLinW+64-1:DiagW] != '0;
      load_scaled = load_sat ? DiagMax : widened[DiagW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      load_q2 <= load_scaled;
      tone_q2 <= '{
          hdr: input_q1.hdr,
          tone_exp: input_q1.tone_exp,
          s_ref: input_q1.s_ref,
          h: h_masked
      };
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) load_sat_q2 <= 1'b0;
    else if (soft_reset_i) load_sat_q2 <= 1'b0;
    else load_sat_q2 <= valid_q1 && load_sat;
  end

  // Raise the loading to the floor of the context
  always_comb begin
    load_floor = '0;
    for (int slot = 0; slot < NumCtxSlots; slot++) begin
      if (tone_q2.hdr.ctx == CtxW'(slot)) load_floor = seq_all_ctx_cfg_i[slot].load_floor;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      used_q3  <= (load_q2 > DiagW'(load_floor)) ? load_q2 : DiagW'(load_floor);
      floor_q3 <= load_floor;
      tone_q3  <= tone_q2;
    end
    if (valid_q3) begin
      used_q4  <= used_q3;
      floor_q4 <= floor_q3;
      lead_q4  <= lead;
      tone_q4  <= tone_q3;
    end
    if (valid_q4) begin
      used_q5  <= used_q4;
      floor_q5 <= floor_q4;
    end
    if (valid_q5) begin
      used_q6  <= used_q5;
      floor_q6 <= floor_q5;
    end
  end

  // Find the leading one of the loading
  always_comb begin
    lead = '0;
    for (int b = 0; b < DiagW; b++) begin
      if (used_q3[b]) lead = LeadW'(b);
    end
  end

  // Convert the loading to a float
  always_comb begin
    load_float = '0;
    load_round = '0;
    if (used_q4 != '0) begin
      if (lead_q4 <= LeadW'(InvW - 1)) begin
        load_float.mantissa = InvW'(used_q4 << (LeadW'(InvW - 1) - lead_q4));
        load_float.exponent = ExpW'(lead_q4) - ExpW'(30);
      end else begin
        load_round = (InvW + 1)'(((used_q4 >> (lead_q4 - LeadW'(InvW))) + DiagW'(1)) >> 1);
        if (load_round[InvW]) begin
          load_float.mantissa = InvW'(1) << (InvW - 1);
          load_float.exponent = ExpW'(lead_q4) - ExpW'(29);
        end else begin
          load_float.mantissa = load_round[InvW-1:0];
          load_float.exponent = ExpW'(lead_q4) - ExpW'(30);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q4) begin
      q_out_q5.hdr      <= tone_q4.hdr;
      q_out_q5.tone_exp <= tone_q4.tone_exp;
      q_out_q5.load     <= load_float;
      q_out_q5.h        <= tone_q4.h;
    end
  end

  assign gram_wgen_valid_o = valid_q5;
  assign gram_wgen_q_o     = q_out_q5;

  // Load the diagonals
  always_comb begin
    for (int k = 0; k < MaxStreams; k++) begin
      logic [DiagW:0] sum;
      sum         = (DiagW + 1)'(unsigned'(diag_sum[k])) + (DiagW + 1)'(used_q6);
      diag_sat[k] = sum[DiagW];
      diag_p[k]   = sum[DiagW] ? DiagMax : sum[DiagW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q6) begin
      for (int k = 0; k < MaxStreams; k++) begin
        diag_p_q7[k]  <= diag_p[k];
        diag_p0_q7[k] <= DiagW'(unsigned'(diag_sum[k])) + DiagW'(floor_q6);
        active_q7[k]  <= 3'(k) < hdr_q[4].nstreams;
      end
      off_re_q7 <= off_re_sum;
      off_im_q7 <= off_im_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) diag_sat_q7 <= 1'b0;
    else if (soft_reset_i) diag_sat_q7 <= 1'b0;
    else diag_sat_q7 <= valid_q6 && (diag_sat != '0);
  end

  // Find the largest active diagonal, in two steps
  always_ff @(posedge clk) begin
    if (valid_q7) begin
      for (int j = 0; j < 2; j++) begin
        pair_max_p_q8[j] <= diag_max(
            active_q7[2*j] ? diag_p_q7[2*j] : '0, active_q7[2*j+1] ? diag_p_q7[2*j+1] : '0
        );
        pair_max_p0_q8[j] <= diag_max(
            active_q7[2*j] ? diag_p0_q7[2*j] : '0, active_q7[2*j+1] ? diag_p0_q7[2*j+1] : '0
        );
      end
      diag_p_q8  <= diag_p_q7;
      diag_p0_q8 <= diag_p0_q7;
      off_re_q8  <= off_re_q7;
      off_im_q8  <= off_im_q7;
    end
  end

  // Replace the diagonals of unused streams
  always_ff @(posedge clk) begin
    if (valid_q8) begin
      for (int k = 0; k < MaxStreams; k++) begin
        if (hdr_q[6].nstreams != '0 && 3'(k) >= hdr_q[6].nstreams) begin
          diag_p_q9[k]  <= diag_max(pair_max_p_q8[0], pair_max_p_q8[1]);
          diag_p0_q9[k] <= diag_max(pair_max_p0_q8[0], pair_max_p0_q8[1]);
        end else begin
          diag_p_q9[k]  <= diag_p_q8[k];
          diag_p0_q9[k] <= diag_p0_q8[k];
        end
      end
      off_re_q9 <= off_re_q8;
      off_im_q9 <= off_im_q8;
    end
  end

  // Gather the block sets
  always_comb begin
    set_a[0] = WideW'(diag_p_q9[0]);
    set_a[1] = WideW'(diag_p_q9[1]);
    set_a[2] = WideW'($signed(off_re_q9[0]));
    set_a[3] = WideW'($signed(off_im_q9[0]));
    for (int m = 0; m < 4; m++) begin
      set_b[2*m]   = WideW'($signed(off_re_q9[m+1]));
      set_b[2*m+1] = WideW'($signed(off_im_q9[m+1]));
    end
    set_d[0] = WideW'(diag_p_q9[2]);
    set_d[1] = WideW'(diag_p_q9[3]);
    set_d[2] = WideW'($signed(off_re_q9[5]));
    set_d[3] = WideW'($signed(off_im_q9[5]));
    for (int k = 0; k < MaxStreams; k++) set_p0[k] = WideW'(diag_p0_q9[k]);
    for (int j = 0; j < NumPairs; j++) begin
      set_p0[MaxStreams+2*j]   = WideW'($signed(off_re_q9[j]));
      set_p0[MaxStreams+2*j+1] = WideW'($signed(off_im_q9[j]));
    end
  end

  // Merge the sign changes of each set
  always_comb begin
    merged_a  = '0;
    merged_b  = '0;
    merged_d  = '0;
    merged_p0 = '0;
    for (int m = 0; m < 4; m++) begin
      merged_a |= sign_change(set_a[m]);
      merged_d |= sign_change(set_d[m]);
    end
    for (int m = 0; m < 8; m++) merged_b |= sign_change(set_b[m]);
    for (int m = 0; m < CondValues; m++) merged_p0 |= sign_change(set_p0[m]);
  end

  always_ff @(posedge clk) begin
    if (valid_q9) begin
      set_a_q10  <= set_a;
      set_b_q10  <= set_b;
      set_d_q10  <= set_d;
      set_p0_q10 <= set_p0;
      k_q10[0]   <= reduce_shift(merged_a, InvW);
      k_q10[1]   <= reduce_shift(merged_b, InvW);
      k_q10[2]   <= reduce_shift(merged_d, InvW);
      k_q10[3]   <= reduce_shift(merged_p0, CondW);
    end
  end

  // Round each set to its mantissa width
  always_ff @(posedge clk) begin
    if (valid_q10) begin
      for (int m = 0; m < 4; m++) begin
        round_a_q11[InvW*m+:InvW] <= InvW'(round_right(set_a_q10[m], k_q10[0]));
        round_d_q11[InvW*m+:InvW] <= InvW'(round_right(set_d_q10[m], k_q10[2]));
      end
      for (int m = 0; m < 8; m++) begin
        round_b_q11[InvW*m+:InvW] <= InvW'(round_right(set_b_q10[m], k_q10[1]));
      end
      for (int m = 0; m < CondValues; m++) begin
        round_p0_q11[CondW*m+:CondW] <= CondW'(round_right(set_p0_q10[m], k_q10[3]));
      end
      k_q11 <= k_q10;
    end
    if (valid_q11) k_q12 <= k_q11;
    if (valid_q12) k_q13 <= k_q12;
  end

  // Normalize each block
  lgm_normalize #(
      .N (4),
      .W (InvW),
      .SW(NormShiftW)
  ) u_norm_a (
      .clk    (clk),
      .en_i   (1'b1),
      .x_i    (round_a_q11),
      .y_o    (norm_a),
      .shift_o(norm_shift[0]),
      .zero_o (norm_zero[0])
  );

  lgm_normalize #(
      .N (8),
      .W (InvW),
      .SW(NormShiftW)
  ) u_norm_b (
      .clk    (clk),
      .en_i   (1'b1),
      .x_i    (round_b_q11),
      .y_o    (norm_b),
      .shift_o(norm_shift[1]),
      .zero_o (norm_zero[1])
  );

  lgm_normalize #(
      .N (4),
      .W (InvW),
      .SW(NormShiftW)
  ) u_norm_d (
      .clk    (clk),
      .en_i   (1'b1),
      .x_i    (round_d_q11),
      .y_o    (norm_d),
      .shift_o(norm_shift[2]),
      .zero_o (norm_zero[2])
  );

  lgm_normalize #(
      .N (CondValues),
      .W (CondW),
      .SW(NormShiftW)
  ) u_norm_p0 (
      .clk    (clk),
      .en_i   (1'b1),
      .x_i    (round_p0_q11),
      .y_o    (norm_p0),
      .shift_o(norm_shift[3]),
      .zero_o (norm_zero[3])
  );

  // Assemble the blocks, E = k - n - 7 for 24 bits and k - n - 15 for 16 bits
  always_comb begin
    blocks            = '0;
    blocks.hdr        = hdr_q[11];
    blocks.a.exponent = ExpW'(k_q13[0]) - ExpW'($signed(norm_shift[0])) - ExpW'(7);
    blocks.a.d11      = norm_a[0*InvW+:InvW];
    blocks.a.d22      = norm_a[1*InvW+:InvW];
    blocks.a.off12.i  = norm_a[2*InvW+:InvW];
    blocks.a.off12.q  = norm_a[3*InvW+:InvW];
    blocks.b.exponent = ExpW'(k_q13[1]) - ExpW'($signed(norm_shift[1])) - ExpW'(7);
    for (int m = 0; m < 4; m++) begin
      blocks.b.entry[m].i = norm_b[(2*m)*InvW+:InvW];
      blocks.b.entry[m].q = norm_b[(2*m+1)*InvW+:InvW];
    end
    blocks.d.exponent  = ExpW'(k_q13[2]) - ExpW'($signed(norm_shift[2])) - ExpW'(7);
    blocks.d.d11       = norm_d[0*InvW+:InvW];
    blocks.d.d22       = norm_d[1*InvW+:InvW];
    blocks.d.off12.i   = norm_d[2*InvW+:InvW];
    blocks.d.off12.q   = norm_d[3*InvW+:InvW];
    blocks.p0.exponent = ExpW'(k_q13[3]) - ExpW'($signed(norm_shift[3])) - ExpW'(15);
    blocks.p0.d11      = norm_p0[0*CondW+:CondW];
    blocks.p0.d22      = norm_p0[1*CondW+:CondW];
    blocks.p0.d33      = norm_p0[2*CondW+:CondW];
    blocks.p0.d44      = norm_p0[3*CondW+:CondW];
    blocks.p0.off      = norm_p0[MaxStreams*CondW+:2*NumPairs*CondW];
  end

  always_ff @(posedge clk) begin
    if (valid_q13) blocks_q14 <= blocks;
  end

  assign gram_inv_valid_o  = valid_q14;
  assign gram_inv_blocks_o = blocks_q14;

  // Report saturation
  always_comb begin
    gram_events_o               = '0;
    gram_events_o.sat[UnitGram] = load_sat_q2 || diag_sat_q7;
  end

  // Sink flags that the block path does not need
  logic unused_flags;
  assign unused_flags = ^{norm_zero, tone_q4.s_ref};

endmodule
