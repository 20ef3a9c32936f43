// Gram block split
module lgm_gram_block
  import lgm_pkg::*;
  import lgm_front_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input  logic               clk,
    input  logic       [15:11] stage_valid_i,
    input  gram_diag_t         diag_q11_i,
    input  gram_off_t          off_q11_i,
    input  tone_hdr_t          hdr_q15_i,
    output gram_inv_t          blocks_q16_o
);

  localparam int unsigned DiagW = GramDiagW;
  localparam int unsigned WideW = DiagW + 1;
  localparam int unsigned KW = 6;
  localparam int unsigned NormShiftW = 6;
  localparam int unsigned HermValues = 4;
  localparam int unsigned BlkValues = 8;
  localparam int unsigned CondValues = 16;
  localparam int unsigned PairA = 0;
  localparam int unsigned PairD = GramPairs - 1;
  localparam int unsigned FracBits = 2 * (SampleW - 1);
  localparam int unsigned InvExpOffset = FracBits - (InvW - 1);
  localparam int unsigned CondExpOffset = FracBits - (CondW - 1);

  // Shift that leaves one guard bit
  function automatic logic [KW-1:0] reduce_shift(input logic [WideW-1:0] merged,
                                                 input int unsigned width);
    logic [KW-1:0] shift;
    shift = '0;
    for (int b = 0; b < WideW - 1; b++) begin
      if (merged[b] && b + 3 > int'(width)) shift = KW'(b + 3 - int'(width));
    end
    return shift;
  endfunction

  // Mark the sign changes
  function automatic logic [WideW-1:0] sign_change(input logic signed [WideW-1:0] x);
    return x ^ (x >>> 1);
  endfunction

  // Round right by k, half up
  // Keep only the low bits of the sum, so that the add is InvW + 1 bits wide.
  function automatic logic [InvW-1:0] round_right(input logic signed [WideW-1:0] x,
                                                  input logic [KW-1:0] k);
    logic [InvW:0] half;
    logic [InvW:0] half_up;
    half    = (InvW + 1)'(x >>> (k - KW'(1)));
    half_up = half + (InvW + 1)'(1);
    return (k == '0) ? InvW'(x) : InvW'(half_up >> 1);
  endfunction

  // Block sets A, D and P0, wide
  logic signed [HermValues-1:0][WideW-1:0] set_a;
  logic signed [HermValues-1:0][WideW-1:0] set_d;
  logic signed [CondValues-1:0][WideW-1:0] set_p0;
  logic [WideW-1:0] merged_a;
  logic [WideW-1:0] merged_d;
  logic [WideW-1:0] merged_p0;
  logic signed [HermValues-1:0][WideW-1:0] set_a_q12;
  logic signed [HermValues-1:0][WideW-1:0] set_d_q12;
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
  logic [HermValues*InvW-1:0] round_a_q13;
  logic [HermValues*InvW-1:0] round_d_q13;
  logic [CondValues*CondW-1:0] round_p0_q13;
  logic [HermValues*InvW-1:0] norm_a;
  logic [HermValues*InvW-1:0] norm_d;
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

  // Gather the block sets
  always_comb begin
    set_a[0] = WideW'(diag_q11_i.p[0]);
    set_a[1] = WideW'(diag_q11_i.p[1]);
    set_a[2] = WideW'($signed(off_q11_i.re[PairA]));
    set_a[3] = WideW'($signed(off_q11_i.im[PairA]));
    set_d[0] = WideW'(diag_q11_i.p[2]);
    set_d[1] = WideW'(diag_q11_i.p[3]);
    set_d[2] = WideW'($signed(off_q11_i.re[PairD]));
    set_d[3] = WideW'($signed(off_q11_i.im[PairD]));
    for (int k = 0; k < MaxStreams; k++) set_p0[k] = WideW'(diag_q11_i.p0[k]);
    for (int j = 0; j < GramPairs; j++) begin
      set_p0[MaxStreams+2*j]   = WideW'($signed(off_q11_i.re[j]));
      set_p0[MaxStreams+2*j+1] = WideW'($signed(off_q11_i.im[j]));
    end
  end

  // Merge the sign changes of each set
  always_comb begin
    merged_a  = '0;
    merged_d  = '0;
    merged_p0 = '0;
    for (int m = 0; m < HermValues; m++) begin
      merged_a |= sign_change(set_a[m]);
      merged_d |= sign_change(set_d[m]);
    end
    for (int m = 0; m < CondValues; m++) merged_p0 |= sign_change(set_p0[m]);
  end

  // Register the sets and shifts
  always_ff @(posedge clk) begin
    if (stage_valid_i[11]) begin
      set_a_q12  <= set_a;
      set_d_q12  <= set_d;
      set_p0_q12 <= set_p0;
      k_a_q12    <= reduce_shift(merged_a, InvW);
      k_d_q12    <= reduce_shift(merged_d, InvW);
      k_p0_q12   <= reduce_shift(merged_p0, CondW);
    end
  end

  // Round the sets
  always_ff @(posedge clk) begin
    if (stage_valid_i[12]) begin
      for (int m = 0; m < HermValues; m++) begin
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
    if (stage_valid_i[13]) begin
      k_a_q14  <= k_a_q13;
      k_d_q14  <= k_d_q13;
      k_p0_q14 <= k_p0_q13;
    end
    if (stage_valid_i[14]) begin
      k_a_q15  <= k_a_q14;
      k_d_q15  <= k_d_q14;
      k_p0_q15 <= k_p0_q14;
    end
  end

  // Normalize each block
  lgm_normalize #(
      .N (HermValues),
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
      .N (HermValues),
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

  // Assemble the blocks
  always_comb begin
    block_a.exponent  = ExpW'(k_a_q15) - ExpW'($signed(norm_shift_a)) - ExpW'(InvExpOffset);
    block_a.d11       = norm_a[0*InvW+:InvW];
    block_a.d22       = norm_a[1*InvW+:InvW];
    block_a.off12.i   = norm_a[2*InvW+:InvW];
    block_a.off12.q   = norm_a[3*InvW+:InvW];
    block_d.exponent  = ExpW'(k_d_q15) - ExpW'($signed(norm_shift_d)) - ExpW'(InvExpOffset);
    block_d.d11       = norm_d[0*InvW+:InvW];
    block_d.d22       = norm_d[1*InvW+:InvW];
    block_d.off12.i   = norm_d[2*InvW+:InvW];
    block_d.off12.q   = norm_d[3*InvW+:InvW];
    block_p0.exponent = ExpW'(k_p0_q15) - ExpW'($signed(norm_shift_p0)) - ExpW'(CondExpOffset);
    block_p0.d11      = norm_p0[0*CondW+:CondW];
    block_p0.d22      = norm_p0[1*CondW+:CondW];
    block_p0.d33      = norm_p0[2*CondW+:CondW];
    block_p0.d44      = norm_p0[3*CondW+:CondW];
    block_p0.off      = norm_p0[MaxStreams*CondW+:2*GramPairs*CondW];
  end

  // Register the blocks
  always_ff @(posedge clk) begin
    if (stage_valid_i[15]) begin
      hdr_q16      <= hdr_q15_i;
      block_a_q16  <= block_a;
      block_d_q16  <= block_d;
      block_p0_q16 <= block_p0;
    end
  end

  // Form B for three or more streams
  if (NUM_STREAMS > 2) begin : g_block_b
    logic signed [BlkValues-1:0][WideW-1:0] set_b;
    logic [WideW-1:0] merged_b;
    logic signed [BlkValues-1:0][WideW-1:0] set_b_q12;
    logic [KW-1:0] k_b_q12;
    logic [KW-1:0] k_b_q13;
    logic [KW-1:0] k_b_q14;
    logic [KW-1:0] k_b_q15;
    logic [BlkValues*InvW-1:0] round_b_q13;
    logic [BlkValues*InvW-1:0] norm_b;
    logic signed [NormShiftW-1:0] norm_shift_b;
    logic norm_zero_b;
    blk2_t block_b;

    // Gather and merge the set
    always_comb begin
      merged_b = '0;
      for (int m = 0; m < BlkValues / 2; m++) begin
        set_b[2*m]   = WideW'($signed(off_q11_i.re[PairA+1+m]));
        set_b[2*m+1] = WideW'($signed(off_q11_i.im[PairA+1+m]));
      end
      for (int m = 0; m < BlkValues; m++) merged_b |= sign_change(set_b[m]);
    end

    // Round the set
    always_ff @(posedge clk) begin
      if (stage_valid_i[11]) begin
        set_b_q12 <= set_b;
        k_b_q12   <= reduce_shift(merged_b, InvW);
      end
      if (stage_valid_i[12]) begin
        for (int m = 0; m < BlkValues; m++) begin
          round_b_q13[InvW*m+:InvW] <= round_right(set_b_q12[m], k_b_q12);
        end
        k_b_q13 <= k_b_q12;
      end
      if (stage_valid_i[13]) k_b_q14 <= k_b_q13;
      if (stage_valid_i[14]) k_b_q15 <= k_b_q14;
    end

    lgm_normalize #(
        .N (BlkValues),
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
      block_b.exponent = ExpW'(k_b_q15) - ExpW'($signed(norm_shift_b)) - ExpW'(InvExpOffset);
      for (int m = 0; m < BlkValues / 2; m++) begin
        block_b.entry[m].i = norm_b[(2*m)*InvW+:InvW];
        block_b.entry[m].q = norm_b[(2*m+1)*InvW+:InvW];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid_i[15]) block_b_q16 <= block_b;
    end

    // Sink the unused zero flag
    logic unused_zero;
    assign unused_zero = norm_zero_b;
  end else begin : g_block_b_zero
    // Tie B to an all-zero set, because every pair of B holds a stream that is not built.
    assign block_b_q16 = '{exponent: -ExpW'(InvExpOffset), entry: '0};
  end

  // Send the blocks
  always_comb begin
    blocks_q16_o     = '0;
    blocks_q16_o.hdr = hdr_q16;
    blocks_q16_o.a   = block_a_q16;
    blocks_q16_o.b   = block_b_q16;
    blocks_q16_o.d   = block_d_q16;
    blocks_q16_o.p0  = block_p0_q16;
  end

  // Sink the unused zero flags
  logic unused_flags;
  assign unused_flags = ^{norm_zero_a, norm_zero_d, norm_zero_p0};

endmodule
