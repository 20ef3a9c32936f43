// 4x4 Hermitian block inversion, or the 2x2 inversion of block A at NUM_STREAMS 1 and 2
module lgm_inv4
  import lgm_pkg::*;
  import lgm_inv_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input  logic                        clk,
    input  logic                        rst_ni,
    input  logic                        soft_reset_i,
    input  cfg_t      [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
    input  logic                        gram_inv_valid_i,
    input  gram_inv_t                   gram_inv_blocks_i,
    output logic                        inv_wgen_valid_o,
    output inv_out_t                    inv_wgen_r_o,
    output events_t                     inv_events_o
);

  localparam int unsigned W = InvW;

  // Stage at which each block is ready, counted from the input
  localparam int unsigned TimeIn = NormLatency;
  localparam int unsigned TimeAi = TimeIn + inv2_latency(W);
  localparam int unsigned TimeF = block_path_latency(W);

  // Total latency from gram_inv_valid_i to inv_wgen_valid_o, with the alignment and output
  // registers after F
  localparam int unsigned OutStages = 2;
  localparam int unsigned InvLatency = TimeF + OutStages;

  // Check the latency that sizes the Q delay line in lgm_wgen
  if (InvLatency != lgm_wgen_pkg::InvLatency) begin : g_bad_wgen_latency
    $error("lgm_inv4: InvLatency differs from lgm_wgen_pkg::InvLatency");
  end

  localparam int unsigned ShiftW = $clog2(W + 1);
  localparam int signed ExpOutMax = 2 ** (ExpW - 1) - 1;
  localparam int signed ExpOutMin = -(2 ** (ExpW - 1));

  if (CondLatency > TimeF) begin : g_bad_cond_latency
    $error("lgm_inv4: condition estimate is slower than the inversion path");
  end
  if (NUM_STREAMS < 1 || NUM_STREAMS > 4) begin : g_bad_streams
    $error("lgm_inv4: NUM_STREAMS must lie in 1 to 4");
  end

  // Build the block path only where a tone can have more than two streams. With at most two
  // streams lgm_gram sends B = 0, so X and Z are zero and F equals A^-1: the 2x2 build inverts
  // A alone and carries A^-1 to the output stage in a delay RAM.
  localparam bit BlockPath = NUM_STREAMS > 2;

  localparam herm_blk_t HermZero = '{mant: '0, exponent: '0, zero: 1'b1};
  localparam gen_blk_t GenZero = '{mant: '0, exponent: '0, zero: 1'b1};

  logic        [ InvLatency-1:0] valid_q;
  logic                          pipe_en;

  tone_hdr_t                     hdr_in;
  tone_hdr_t                     hdr_ai;
  tone_hdr_t                     hdr_f;
  logic        [      Uf16W-1:0] floor_a;
  logic        [      Uf16W-1:0] limit_in;

  herm_blk_t                     a_norm;
  herm_blk_t                     a_inv;
  recip_blk_t                    recip_a;
  herm_blk_t                     f_blk;
  herm_blk_t                     e_inv_out;
  gen_blk_t                      z_out;

  inv2_flags_t                   flags_a;
  inv2_flags_t                   flags_a_out;
  inv2_flags_t                   flags_e_out;
  logic                          ill_cond;
  logic                          ill_cond_out;

  logic signed [    ExpIntW-1:0] exp_common;
  logic signed [      ExpIntW:0] gap_f;
  logic signed [      ExpIntW:0] gap_z;
  logic signed [      ExpIntW:0] gap_e;

  herm_blk_t                     f_q1;
  gen_blk_t                      z_q1;
  herm_blk_t                     e_inv_q1;
  logic        [     ShiftW-1:0] shift_f_q1;
  logic        [     ShiftW-1:0] shift_z_q1;
  logic        [     ShiftW-1:0] shift_e_q1;
  logic signed [    ExpIntW-1:0] exp_common_q1;
  logic                          floored_q1;
  logic                          invalid_q1;
  logic                          sat_q1;
  logic                          ill_cond_q1;
  tone_hdr_t                     hdr_q1;

  logic                          exp_high;
  logic                          exp_low;
  logic                          invalid_out;
  logic                          real_tone;
  logic        [HermWords*W-1:0] f_aligned;
  logic        [ GenWords*W-1:0] z_aligned;
  logic        [HermWords*W-1:0] e_aligned;
  logic        [HermWords*W-1:0] diag_flat;
  logic                          sat_q2;

  // Zero flags that no later stage reads, and exponents already applied
  logic                          unused_bits;

  assign unused_bits = ^{
    a_norm.zero,
    f_q1.exponent,
    f_q1.zero,
    z_q1.exponent,
    z_q1.zero,
    e_inv_q1.exponent,
    e_inv_q1.zero
  };

  // Track slot valids
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (soft_reset_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[InvLatency-2:0], gram_inv_valid_i};
    end
  end

  // The stage registers have no enable and run on every cycle. The input from lgm_gram is held
  // while idle, so the free-running pipe drains to constant values and stops toggling.

  // Step the delay RAMs only while a slot is in flight, so an idle cycle costs no RAM access.
  // Between slots the free-running stages behind a RAM work on its held read data, which may
  // be an entry never written since reset; nothing reads them without a slot valid.
  // Every RAM registers its own copies of pipe_en beside its macros and steps one cycle later.
  // Each RAM sits at least one stage past the input, so a slot is still enabled on each cycle
  // it spends there, and no port-driven net reaches the macro enables.
  assign pipe_en  = gram_inv_valid_i || (valid_q != '0);

  assign hdr_in   = gram_inv_blocks_i.hdr;
  assign limit_in = seq_all_ctx_cfg_i[ctx_slot(hdr_in.ctx)].pivot_limit;

  // Normalize block A
  lgm_inv_norm #(
      .N (HermWords),
      .WI(W),
      .FI(W - 1),
      .W (W)
  ) u_norm_a (
      .clk(clk),
      .x_i({
        gram_inv_blocks_i.a.off12.q,
        gram_inv_blocks_i.a.off12.i,
        gram_inv_blocks_i.a.d22,
        gram_inv_blocks_i.a.d11
      }),
      .exp_i(ExpIntW'(gram_inv_blocks_i.a.exponent)),
      .y_o(a_norm.mant),
      .exp_o(a_norm.exponent),
      .zero_o(a_norm.zero)
  );

  // Carry the header
  lgm_inv_delay #(
      .WIDTH($bits(tone_hdr_t)),
      .DEPTH(TimeIn)
  ) u_delay_hdr_ai (
      .clk(clk),
      .d_i(hdr_in),
      .q_o(hdr_ai)
  );

  assign floor_a = seq_all_ctx_cfg_i[ctx_slot(hdr_ai.ctx)].det_floor;

  // Invert A
  lgm_inv2 #(
      .W(W)
  ) u_inv2_a (
      .clk        (clk),
      .herm_i     (a_norm.mant),
      .exp_i      (a_norm.exponent),
      .floor_i    (floor_a),
      .recip_o    (recip_a.mant),
      .recip_exp_o(recip_a.exponent),
      .herm_o     (a_inv.mant),
      .exp_o      (a_inv.exponent),
      .zero_o     (a_inv.zero),
      .floored_o  (flags_a.floored),
      .invalid_o  (flags_a.invalid),
      .sat_o      (flags_a.sat)
  );

  if (BlockPath) begin : g_block
    // Form X, E, Z and F from blocks B and D
    tone_hdr_t             hdr_e;
    logic      [Uf16W-1:0] floor_e;

    lgm_inv_block #(
        .W        (W),
        .SIDE_W   ($bits(tone_hdr_t)),
        .INVERSION(1'b1)
    ) u_block (
        .clk(clk),
        .rst_ni(rst_ni),
        .pipe_en_i(pipe_en),
        .b_i(gram_inv_blocks_i.b.entry),
        .b_exp_i(ExpIntW'(gram_inv_blocks_i.b.exponent)),
        .d_i({
          gram_inv_blocks_i.d.off12.q,
          gram_inv_blocks_i.d.off12.i,
          gram_inv_blocks_i.d.d22,
          gram_inv_blocks_i.d.d11
        }),
        .d_exp_i(ExpIntW'(gram_inv_blocks_i.d.exponent)),
        .a_norm_q2_i(a_norm.mant),
        .a_norm_exp_q2_i(a_norm.exponent),
        .side_q2_i(hdr_ai),
        .recip_a_i(recip_a.mant),
        .recip_a_exp_i(recip_a.exponent),
        .a_inv_i(a_inv.mant),
        .a_inv_exp_i(a_inv.exponent),
        .a_inv_zero_i(a_inv.zero),
        .flags_a_i(flags_a),
        .side_e_o(hdr_e),
        .floor_e_i(floor_e),
        .f_o(f_blk.mant),
        .f_exp_o(f_blk.exponent),
        .f_zero_o(f_blk.zero),
        .z_o(z_out.mant),
        .z_exp_o(z_out.exponent),
        .z_zero_o(z_out.zero),
        .e_inv_o(e_inv_out.mant),
        .e_inv_exp_o(e_inv_out.exponent),
        .e_inv_zero_o(e_inv_out.zero),
        .flags_e_o(flags_e_out),
        .flags_a_o(flags_a_out),
        .side_o(hdr_f)
    );

    // Header fields other than the context
    logic unused_hdr_e;

    assign unused_hdr_e = ^hdr_e;

    // Look up the determinant floor of E in the tone's context
    assign floor_e = seq_all_ctx_cfg_i[ctx_slot(hdr_e.ctx)].det_floor;
  end else begin : g_2x2
    // A^-1 with its flags and header, carried from TimeAi to TimeF in one RAM
    typedef struct packed {
      herm_blk_t   a_inv;
      inv2_flags_t flags_a;
      tone_hdr_t   hdr;
    } seg_ai_t;

    tone_hdr_t hdr_mid;
    seg_ai_t   seg_ai_wr;
    seg_ai_t   seg_ai_rd;

    // Blocks B and D, which are zero and decoupled at two streams, and the reciprocal of det(A),
    // which only X needs
    logic      unused_blocks;

    assign unused_blocks = ^{gram_inv_blocks_i.b, gram_inv_blocks_i.d, recip_a};

    lgm_inv_delay #(
        .WIDTH($bits(tone_hdr_t)),
        .DEPTH(TimeAi - TimeIn)
    ) u_delay_hdr_mid (
        .clk(clk),
        .d_i(hdr_ai),
        .q_o(hdr_mid)
    );

    assign seg_ai_wr = '{a_inv: a_inv, flags_a: flags_a, hdr: hdr_mid};

    lgm_inv_delay_ram #(
        .WIDTH($bits(seg_ai_t)),
        .DEPTH(TimeF - TimeAi)
    ) u_delay_ram_ai (
        .clk   (clk),
        .rst_ni(rst_ni),
        .en_i  (pipe_en),
        .d_i   (seg_ai_wr),
        .q_o   (seg_ai_rd)
    );

    // R = [A^-1, 0; 0, 0], the zero blocks flagged zero so that they take no part in eR
    assign f_blk       = seg_ai_rd.a_inv;
    assign z_out       = GenZero;
    assign e_inv_out   = HermZero;
    assign flags_e_out = '0;
    assign flags_a_out = seg_ai_rd.flags_a;
    assign hdr_f       = seg_ai_rd.hdr;
  end

  // Estimate the condition from P0
  lgm_inv_cond #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_cond (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .slot_en_i (pipe_en),
      .p0_i      (gram_inv_blocks_i.p0),
      .nstreams_i(hdr_in.nstreams),
      .limit_i   (limit_in),
      .ill_cond_o(ill_cond)
  );

  // Bring the flag to the last sub stage
  if (TimeF > CondLatency) begin : g_delay_ill_cond
    lgm_inv_delay #(
        .WIDTH(1),
        .DEPTH(TimeF - CondLatency)
    ) u_delay_ill_cond (
        .clk(clk),
        .d_i(ill_cond),
        .q_o(ill_cond_out)
    );
  end else begin : g_ill_cond_on_time
    assign ill_cond_out = ill_cond;
  end

  // Pick the common exponent of R over the nonzero blocks
  always_comb begin
    exp_common = '0;
    if (!f_blk.zero) exp_common = f_blk.exponent;
    if (!z_out.zero && (exp_common < z_out.exponent || f_blk.zero)) exp_common = z_out.exponent;
    if (!e_inv_out.zero && (exp_common < e_inv_out.exponent || (f_blk.zero && z_out.zero))) begin
      exp_common = e_inv_out.exponent;
    end
  end

  assign gap_f = (ExpIntW + 1)'(exp_common) - (ExpIntW + 1)'(f_blk.exponent);
  assign gap_z = (ExpIntW + 1)'(exp_common) - (ExpIntW + 1)'(z_out.exponent);
  assign gap_e = (ExpIntW + 1)'(exp_common) - (ExpIntW + 1)'(e_inv_out.exponent);

  // Register the alignment shifts
  always_ff @(posedge clk) begin
    f_q1          <= f_blk;
    z_q1          <= z_out;
    e_inv_q1      <= e_inv_out;
    shift_f_q1    <= (f_blk.zero || gap_f > (ExpIntW + 1)'(W)) ? ShiftW'(W) : ShiftW'(gap_f);
    shift_z_q1    <= (z_out.zero || gap_z > (ExpIntW + 1)'(W)) ? ShiftW'(W) : ShiftW'(gap_z);
    shift_e_q1    <= (e_inv_out.zero || gap_e > (ExpIntW + 1)'(W)) ? ShiftW'(W) : ShiftW'(gap_e);
    exp_common_q1 <= exp_common;
    floored_q1    <= flags_a_out.floored || flags_e_out.floored;
    invalid_q1    <= flags_a_out.invalid || flags_e_out.invalid;
    sat_q1        <= flags_a_out.sat || flags_e_out.sat;
    ill_cond_q1   <= ill_cond_out;
    hdr_q1        <= hdr_f;
  end

  // Align every block to the common exponent
  always_comb begin
    for (int n = 0; n < HermWords; n++) begin
      f_aligned[n*W+:W] = W'($signed(f_q1.mant[n*W+:W]) >>> shift_f_q1);
      e_aligned[n*W+:W] = W'($signed(e_inv_q1.mant[n*W+:W]) >>> shift_e_q1);
    end
    for (int n = 0; n < GenWords; n++) begin
      z_aligned[n*W+:W] = W'($signed(z_q1.mant[n*W+:W]) >>> shift_z_q1);
    end
  end

  assign exp_high    = exp_common_q1 > ExpIntW'(ExpOutMax);
  assign exp_low     = exp_common_q1 < ExpIntW'(ExpOutMin);
  assign invalid_out = invalid_q1 || exp_high || exp_low;
  assign real_tone   = !hdr_q1.dummy;
  assign diag_flat   = {e_aligned[1*W+:W], e_aligned[0*W+:W], f_aligned[1*W+:W], f_aligned[0*W+:W]};

  // Assemble R and the flags
  always_ff @(posedge clk) begin
    inv_wgen_r_o.hdr         <= hdr_q1;
    inv_wgen_r_o.ill_cond    <= real_tone && ill_cond_q1;
    inv_wgen_r_o.det_floored <= real_tone && floored_q1;
    inv_wgen_r_o.invalid     <= real_tone && invalid_out;
    sat_q2                   <= real_tone && (sat_q1 || exp_high || exp_low);
    if (!real_tone || invalid_out) begin
      inv_wgen_r_o.exponent <= '0;
      inv_wgen_r_o.diag     <= '0;
      inv_wgen_r_o.off      <= '0;
    end else begin
      inv_wgen_r_o.exponent <= ExpW'(exp_common_q1);
      inv_wgen_r_o.diag <= diag_flat;
      inv_wgen_r_o.off <= {
        e_aligned[3*W+:W], e_aligned[2*W+:W], z_aligned, f_aligned[3*W+:W], f_aligned[2*W+:W]
      };
    end
    if (real_tone && invalid_out) begin
      inv_wgen_r_o.hdr.reason <= reason_merge(hdr_q1.reason, ReasonInvInvalid);
    end
  end

  assign inv_wgen_valid_o = valid_q[InvLatency-1];

  // Report events of real tones only
  always_comb begin
    inv_events_o              = '0;
    inv_events_o.ill_cond     = inv_wgen_valid_o && inv_wgen_r_o.ill_cond;
    inv_events_o.inv_invalid  = inv_wgen_valid_o && inv_wgen_r_o.invalid;
    inv_events_o.sat[UnitInv] = inv_wgen_valid_o && sat_q2;
  end

endmodule
