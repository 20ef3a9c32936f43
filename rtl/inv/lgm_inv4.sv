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

  localparam int unsigned W = MainW;
  localparam int unsigned ProdLat = prod_latency(W);
  localparam int unsigned ScaleLat = scale_latency(W);
  localparam int unsigned RecipLat = recip_latency(W);
  localparam int unsigned Inv2Lat = inv2_latency(W);
  localparam int unsigned SubLat = sub_latency(W);

  // Stage at which each block is ready, counted from the input
  localparam int unsigned TimeIn = NormLatency;
  localparam int unsigned TimeXAdj = TimeIn + ProdLat;
  localparam int unsigned TimeRecipA = TimeIn + RecipLat;
  localparam int unsigned TimeX = TimeRecipA + ScaleLat;
  localparam int unsigned TimeAi = TimeIn + Inv2Lat;
  localparam int unsigned TimeT = TimeX + ProdLat;
  localparam int unsigned TimeE = TimeT + SubLat;
  localparam int unsigned TimeZAdj = TimeE + ProdLat;
  localparam int unsigned TimeRecipE = TimeE + RecipLat;
  localparam int unsigned TimeZ = TimeRecipE + ScaleLat;
  localparam int unsigned TimeEi = TimeE + Inv2Lat;
  localparam int unsigned TimeV = TimeZ + ProdLat;
  localparam int unsigned TimeF = TimeV + SubLat;

  // Total latency from gram_inv_valid_i to inv_wgen_valid_o
  localparam int unsigned InvLatency = TimeF + 2;

  // Check the latency that sizes the Q delay line in lgm_wgen
  if (InvLatency != lgm_wgen_pkg::InvLatency) begin : g_bad_wgen_latency
    $error("lgm_inv4: InvLatency differs from lgm_wgen_pkg::InvLatency");
  end

  localparam int unsigned HermW = 4 * W + ExpIntW + 1;
  localparam int unsigned BlockW = 8 * W + ExpIntW + 1;
  localparam int unsigned FlagW = 3;
  localparam int unsigned ShiftW = $clog2(W + 1);
  localparam int signed ExpOutMax = 2 ** (ExpW - 1) - 1;
  localparam int signed ExpOutMin = -(2 ** (ExpW - 1));

  if (RecipLat < ProdLat || TimeEi > TimeF || TimeAi > TimeV) begin : g_bad_order
    $error("lgm_inv4: stage order differs from the schedule");
  end
  if (Inv2Lat < CancelLatency) begin : g_bad_cancel
    $error("lgm_inv4: the cancelled pivot test is slower than the inverse of E");
  end
  if (TimeAi != TimeX || TimeEi != TimeZ || TimeZ - TimeE != TimeX - TimeIn
      || TimeF - TimeZ != TimeE - TimeX || TimeT < TimeX || TimeV < TimeZ) begin : g_bad_share
    $error("lgm_inv4: the shared delay RAMs do not fit the schedule");
  end
  if (CondLatency > TimeF) begin : g_bad_cond_latency
    $error("lgm_inv4: condition estimate is slower than the inversion path");
  end
  if (TimeT != sub_e_time(W) || TimeV != sub_f_time(W)) begin : g_bad_sub_time
    $error("lgm_inv4: block difference stages differ from lgm_inv_pkg");
  end
  if (NUM_STREAMS < 1 || NUM_STREAMS > 4) begin : g_bad_streams
    $error("lgm_inv4: NUM_STREAMS must lie in 1 to 4");
  end

  // Build the block path only where a tone can have more than two streams. With at most two
  // streams lgm_gram sends B = 0, so X and Z are zero and F equals A^-1: the 2x2 build inverts
  // A alone and carries A^-1 to the output stage in a delay RAM.
  localparam bit BlockPath = NUM_STREAMS > 2;

  // Block with its exponent and zero flag
  typedef struct packed {
    logic [4*W-1:0]            mant;
    logic signed [ExpIntW-1:0] exponent;
    logic                      zero;
  } herm_blk_t;

  typedef struct packed {
    logic [8*W-1:0]            mant;
    logic signed [ExpIntW-1:0] exponent;
    logic                      zero;
  } gen_blk_t;

  localparam herm_blk_t HermZero = '{mant: '0, exponent: '0, zero: 1'b1};
  localparam gen_blk_t GenZero = '{mant: '0, exponent: '0, zero: 1'b1};

  logic        [InvLatency-1:0] valid_q;
  logic                         pipe_en;

  tone_hdr_t                    hdr_in;
  tone_hdr_t                    hdr_ai;
  tone_hdr_t                    hdr_f;
  logic        [     Uf16W-1:0] floor_a;
  logic        [     Uf16W-1:0] limit_in;

  herm_blk_t                    a_n;
  herm_blk_t                    a_inv;
  logic        [         W-1:0] recip_a;
  logic signed [   ExpIntW-1:0] recip_a_exp;
  herm_blk_t                    f_blk;
  herm_blk_t                    e_inv_out;
  gen_blk_t                     z_out;

  logic        [     FlagW-1:0] flags_a;
  logic        [     FlagW-1:0] flags_a_out;
  logic        [     FlagW-1:0] flags_e_out;
  logic                         ill_cond;
  logic                         ill_cond_out;

  logic signed [   ExpIntW-1:0] exp_common;
  logic signed [     ExpIntW:0] gap_f;
  logic signed [     ExpIntW:0] gap_z;
  logic signed [     ExpIntW:0] gap_e;

  herm_blk_t                    f_q1;
  gen_blk_t                     z_q1;
  herm_blk_t                    e_inv_q1;
  logic        [    ShiftW-1:0] shift_f_q1;
  logic        [    ShiftW-1:0] shift_z_q1;
  logic        [    ShiftW-1:0] shift_e_q1;
  logic signed [   ExpIntW-1:0] exp_common_q1;
  logic                         floored_q1;
  logic                         invalid_q1;
  logic                         sat_q1;
  logic                         ill_cond_q1;
  tone_hdr_t                    hdr_q1;

  logic                         exp_high;
  logic                         exp_low;
  logic                         invalid_out;
  logic                         real_tone;
  logic        [       4*W-1:0] f_aligned;
  logic        [       8*W-1:0] z_aligned;
  logic        [       4*W-1:0] e_aligned;
  logic        [       4*W-1:0] diag_flat;
  logic                         sat_q2;

  // Zero flags that no later stage reads, and exponents already applied
  logic                         unused_bits;

  assign unused_bits = ^{
    a_n.zero,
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

  function automatic int unsigned ctx_slot(input logic [CtxW-1:0] ctx);
    return (int'(ctx) < NumCtxSlots) ? int'(ctx) : 0;
  endfunction

  // Normalize block A
  lgm_inv_norm #(
      .N (4),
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
      .y_o(a_n.mant),
      .exp_o(a_n.exponent),
      .zero_o(a_n.zero)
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
      .herm_i     (a_n.mant),
      .exp_i      (a_n.exponent),
      .floor_i    (floor_a),
      .recip_o    (recip_a),
      .recip_exp_o(recip_a_exp),
      .herm_o     (a_inv.mant),
      .exp_o      (a_inv.exponent),
      .zero_o     (a_inv.zero),
      .floored_o  (flags_a[2]),
      .invalid_o  (flags_a[1]),
      .sat_o      (flags_a[0])
  );

  if (BlockPath) begin : g_block
    // Delay line segments, named by the stage at which they enter their RAM
    typedef struct packed {
      gen_blk_t  b;
      herm_blk_t d;
      tone_hdr_t hdr;
    } seg_in_t;

    typedef struct packed {
      gen_blk_t         x;
      herm_blk_t        a_inv;
      logic [FlagW-1:0] flags_a;
      tone_hdr_t        hdr;
    } seg_x_t;

    typedef struct packed {
      gen_blk_t         z;
      herm_blk_t        e_inv;
      logic [FlagW-1:0] flags_e;
      logic [FlagW-1:0] flags_a;
      tone_hdr_t        hdr;
    } seg_z_t;

    seg_in_t                   seg_in_wr;
    seg_in_t                   seg_in_rd;
    seg_x_t                    seg_x_wr;
    seg_x_t                    seg_x_rd;
    seg_x_t                    seg_e_wr;
    seg_x_t                    seg_e_rd;
    seg_z_t                    seg_z_wr;
    seg_z_t                    seg_z_rd;
    herm_blk_t                 d_mid;
    herm_blk_t                 a_inv_mid;

    logic        [   CtxW-1:0] ctx_e;
    logic        [  Uf16W-1:0] floor_e;
    gen_blk_t                  b_n;
    herm_blk_t                 d_n;
    gen_blk_t                  b_hp;
    gen_blk_t                  x_adj;
    gen_blk_t                  x_adj_scale;
    gen_blk_t                  z_adj;
    gen_blk_t                  z_adj_scale;
    logic        [      W-1:0] recip_e;
    logic signed [ExpIntW-1:0] recip_e_exp;
    herm_blk_t                 d_sub;
    gen_blk_t                  x_blk;
    herm_blk_t                 t_blk;
    herm_blk_t                 e_blk;
    herm_blk_t                 e_inv;
    gen_blk_t                  x_kg;
    gen_blk_t                  x_hp;
    gen_blk_t                  z_blk;
    herm_blk_t                 v_blk;
    herm_blk_t                 a_inv_sub;
    logic        [  FlagW-1:0] flags_e;
    logic        [  FlagW-1:0] flags_e_cut;
    logic        [    2*W-1:0] d_diag_e;
    logic signed [ExpIntW-1:0] d_exp_e;
    logic                      cancel;
    logic                      cancel_ei;

    // Zero flags that no later stage reads
    logic                      unused_zero;

    assign unused_zero = ^{b_hp.zero, x_adj_scale.zero, z_adj_scale.zero, e_blk.zero, x_kg.zero,
                           x_hp.zero};

    // Normalize blocks B and D
    lgm_inv_norm #(
        .N (8),
        .WI(W),
        .FI(W - 1),
        .W (W)
    ) u_norm_b (
        .clk   (clk),
        .x_i   (gram_inv_blocks_i.b.entry),
        .exp_i (ExpIntW'(gram_inv_blocks_i.b.exponent)),
        .y_o   (b_n.mant),
        .exp_o (b_n.exponent),
        .zero_o(b_n.zero)
    );

    lgm_inv_norm #(
        .N (4),
        .WI(W),
        .FI(W - 1),
        .W (W)
    ) u_norm_d (
        .clk(clk),
        .x_i({
          gram_inv_blocks_i.d.off12.q,
          gram_inv_blocks_i.d.off12.i,
          gram_inv_blocks_i.d.d22,
          gram_inv_blocks_i.d.d11
        }),
        .exp_i(ExpIntW'(gram_inv_blocks_i.d.exponent)),
        .y_o(d_n.mant),
        .exp_o(d_n.exponent),
        .zero_o(d_n.zero)
    );

    assign floor_e = seq_all_ctx_cfg_i[ctx_slot(ctx_e)].det_floor;

    // Form X = C adj(A) / det(A), so the cancellation in C adj(A) is exact
    lgm_inv_kg #(
        .W     (W),
        .NEGATE(1'b0)
    ) u_kg_x (
        .clk    (clk),
        .k_i    (b_n.mant),
        .k_exp_i(b_n.exponent),
        .g_i    (a_n.mant),
        .g_exp_i(a_n.exponent),
        .m_o    (x_adj.mant),
        .exp_o  (x_adj.exponent),
        .zero_o (x_adj.zero)
    );

    lgm_inv_delay #(
        .WIDTH(BlockW),
        .DEPTH(TimeRecipA - TimeXAdj)
    ) u_delay_x_adj (
        .clk(clk),
        .d_i(x_adj),
        .q_o(x_adj_scale)
    );

    lgm_inv_scale #(
        .W(W)
    ) u_scale_x (
        .clk        (clk),
        .k_i        (x_adj_scale.mant),
        .k_exp_i    (x_adj_scale.exponent),
        .recip_i    (recip_a),
        .recip_exp_i(recip_a_exp),
        .m_o        (x_blk.mant),
        .exp_o      (x_blk.exponent),
        .zero_o     (x_blk.zero)
    );

    // Form E = D - X B
    lgm_inv_hp #(
        .W(W)
    ) u_hp_t (
        .clk    (clk),
        .u_i    (x_blk.mant),
        .u_exp_i(x_blk.exponent),
        .v_i    (b_hp.mant),
        .v_exp_i(b_hp.exponent),
        .h_o    (t_blk.mant),
        .exp_o  (t_blk.exponent),
        .zero_o (t_blk.zero)
    );

    lgm_inv_sub #(
        .W(W)
    ) u_sub_e (
        .clk     (clk),
        .p_i     (d_sub.mant),
        .p_exp_i (d_sub.exponent),
        .p_zero_i(d_sub.zero),
        .q_i     (t_blk.mant),
        .q_exp_i (t_blk.exponent),
        .q_zero_i(t_blk.zero),
        .d_o     (e_blk.mant),
        .exp_o   (e_blk.exponent),
        .zero_o  (e_blk.zero)
    );

    // Test the diagonal of E against that of D, because D - X B can cancel a pivot to the
    // rounding level while det(E) stays above the floor
    lgm_inv_delay #(
        .WIDTH(2 * W + ExpIntW),
        .DEPTH(TimeE - TimeT)
    ) u_delay_d_diag (
        .clk(clk),
        .d_i({d_sub.mant[2*W-1:0], d_sub.exponent}),
        .q_o({d_diag_e, d_exp_e})
    );

    lgm_inv_cancel #(
        .W(W)
    ) u_cancel (
        .clk     (clk),
        .e_diag_i(e_blk.mant[2*W-1:0]),
        .e_exp_i (e_blk.exponent),
        .d_diag_i(d_diag_e),
        .d_exp_i (d_exp_e),
        .cancel_o(cancel)
    );

    lgm_inv_delay #(
        .WIDTH(1),
        .DEPTH(Inv2Lat - CancelLatency)
    ) u_delay_cancel (
        .clk(clk),
        .d_i(cancel),
        .q_o(cancel_ei)
    );

    // Mark a cancelled E floored
    assign flags_e_cut = {flags_e[2] || cancel_ei, flags_e[1:0]};

    // Invert E
    lgm_inv2 #(
        .W(W)
    ) u_inv2_e (
        .clk        (clk),
        .herm_i     (e_blk.mant),
        .exp_i      (e_blk.exponent),
        .floor_i    (floor_e),
        .recip_o    (recip_e),
        .recip_exp_o(recip_e_exp),
        .herm_o     (e_inv.mant),
        .exp_o      (e_inv.exponent),
        .zero_o     (e_inv.zero),
        .floored_o  (flags_e[2]),
        .invalid_o  (flags_e[1]),
        .sat_o      (flags_e[0])
    );

    // Form Z = -X^H adj(E) / det(E), the upper right block of R
    lgm_inv_kg #(
        .W     (W),
        .NEGATE(1'b1)
    ) u_kg_z (
        .clk    (clk),
        .k_i    (x_kg.mant),
        .k_exp_i(x_kg.exponent),
        .g_i    (e_blk.mant),
        .g_exp_i(e_blk.exponent),
        .m_o    (z_adj.mant),
        .exp_o  (z_adj.exponent),
        .zero_o (z_adj.zero)
    );

    lgm_inv_delay #(
        .WIDTH(BlockW),
        .DEPTH(TimeRecipE - TimeZAdj)
    ) u_delay_z_adj (
        .clk(clk),
        .d_i(z_adj),
        .q_o(z_adj_scale)
    );

    lgm_inv_scale #(
        .W(W)
    ) u_scale_z (
        .clk        (clk),
        .k_i        (z_adj_scale.mant),
        .k_exp_i    (z_adj_scale.exponent),
        .recip_i    (recip_e),
        .recip_exp_i(recip_e_exp),
        .m_o        (z_blk.mant),
        .exp_o      (z_blk.exponent),
        .zero_o     (z_blk.zero)
    );

    // Form F = A^-1 - Z X
    lgm_inv_hp #(
        .W(W)
    ) u_hp_v (
        .clk    (clk),
        .u_i    (z_blk.mant),
        .u_exp_i(z_blk.exponent),
        .v_i    (x_hp.mant),
        .v_exp_i(x_hp.exponent),
        .h_o    (v_blk.mant),
        .exp_o  (v_blk.exponent),
        .zero_o (v_blk.zero)
    );

    lgm_inv_sub #(
        .W(W)
    ) u_sub_f (
        .clk     (clk),
        .p_i     (a_inv_sub.mant),
        .p_exp_i (a_inv_sub.exponent),
        .p_zero_i(a_inv_sub.zero),
        .q_i     (v_blk.mant),
        .q_exp_i (v_blk.exponent),
        .q_zero_i(v_blk.zero),
        .d_o     (f_blk.mant),
        .exp_o   (f_blk.exponent),
        .zero_o  (f_blk.zero)
    );

    // Share two RAMs between the delay lines, one for the lines that run from TimeIn to TimeX
    // and from TimeE to TimeZ, one for those from TimeX to TimeE and from TimeZ to TimeF
    assign seg_in_wr = '{b: b_n, d: d_n, hdr: hdr_ai};
    assign seg_x_wr = '{x: x_blk, a_inv: a_inv, flags_a: flags_a, hdr: seg_in_rd.hdr};
    assign seg_e_wr = '{
            x: seg_x_rd.x,
            a_inv: seg_x_rd.a_inv,
            flags_a: seg_x_rd.flags_a,
            hdr: seg_x_rd.hdr
        };
    assign seg_z_wr = '{
            z: z_blk,
            e_inv: e_inv,
            flags_e: flags_e_cut,
            flags_a: seg_e_rd.flags_a,
            hdr: seg_e_rd.hdr
        };

    lgm_inv_delay_ram #(
        .WIDTH($bits(seg_in_t) + $bits(seg_x_t)),
        .DEPTH(TimeX - TimeIn)
    ) u_delay_ram_long (
        .clk   (clk),
        .rst_ni(rst_ni),
        .en_i  (pipe_en),
        .d_i   ({seg_in_wr, seg_e_wr}),
        .q_o   ({seg_in_rd, seg_e_rd})
    );

    lgm_inv_delay_ram #(
        .WIDTH($bits(seg_x_t) + $bits(seg_z_t)),
        .DEPTH(TimeE - TimeX)
    ) u_delay_ram_short (
        .clk   (clk),
        .rst_ni(rst_ni),
        .en_i  (pipe_en),
        .d_i   ({seg_x_wr, seg_z_wr}),
        .q_o   ({seg_x_rd, seg_z_rd})
    );

    assign b_hp        = seg_in_rd.b;
    assign ctx_e       = seg_x_rd.hdr.ctx;
    assign x_kg        = seg_x_rd.x;
    assign x_hp        = seg_e_rd.x;
    assign a_inv_mid   = seg_e_rd.a_inv;
    assign d_mid       = seg_in_rd.d;
    assign z_out       = seg_z_rd.z;
    assign e_inv_out   = seg_z_rd.e_inv;
    assign flags_e_out = seg_z_rd.flags_e;
    assign flags_a_out = seg_z_rd.flags_a;
    assign hdr_f       = seg_z_rd.hdr;

    // Finish the lines that outlast their RAM segment
    lgm_inv_delay #(
        .WIDTH(HermW),
        .DEPTH(TimeT - TimeX)
    ) u_delay_d (
        .clk(clk),
        .d_i(d_mid),
        .q_o(d_sub)
    );

    lgm_inv_delay #(
        .WIDTH(HermW),
        .DEPTH(TimeV - TimeZ)
    ) u_delay_a_inv (
        .clk(clk),
        .d_i(a_inv_mid),
        .q_o(a_inv_sub)
    );
  end else begin : g_2x2
    // A^-1 with its flags and header, carried from TimeAi to TimeF in one RAM
    typedef struct packed {
      herm_blk_t        a_inv;
      logic [FlagW-1:0] flags_a;
      tone_hdr_t        hdr;
    } seg_ai_t;

    tone_hdr_t hdr_mid;
    seg_ai_t   seg_ai_wr;
    seg_ai_t   seg_ai_rd;

    // Blocks B and D, which are zero and decoupled at two streams, and the reciprocal of det(A),
    // which only X needs
    logic      unused_blocks;

    assign unused_blocks = ^{gram_inv_blocks_i.b, gram_inv_blocks_i.d, recip_a, recip_a_exp};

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
    floored_q1    <= flags_a_out[2] || flags_e_out[2];
    invalid_q1    <= flags_a_out[1] || flags_e_out[1];
    sat_q1        <= flags_a_out[0] || flags_e_out[0];
    ill_cond_q1   <= ill_cond_out;
    hdr_q1        <= hdr_f;
  end

  // Align every block to the common exponent
  always_comb begin
    for (int n = 0; n < 4; n++) begin
      f_aligned[n*W+:W] = W'($signed(f_q1.mant[n*W+:W]) >>> shift_f_q1);
      e_aligned[n*W+:W] = W'($signed(e_inv_q1.mant[n*W+:W]) >>> shift_e_q1);
    end
    for (int n = 0; n < 8; n++) begin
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
