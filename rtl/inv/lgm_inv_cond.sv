// Condition estimate from the unloaded Gram matrix, on block A0 alone at NUM_STREAMS 1 and 2
module lgm_inv_cond
  import lgm_pkg::*;
  import lgm_inv_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input  logic                   clk,
    input  logic                   rst_ni,
    input  logic                   slot_en_i,
    input  cond_gram_t             p0_i,
    input  logic       [      2:0] nstreams_i,
    input  logic       [Uf16W-1:0] limit_i,
    output logic                   ill_cond_o
);

  localparam int unsigned W = CondMainW;
  localparam int unsigned ProdLat = prod_latency(W);
  localparam int unsigned ScaleLat = scale_latency(W);
  localparam int unsigned RecipLat = recip_latency(W);
  localparam int unsigned Inv2Lat = inv2_latency(W);
  localparam int unsigned SubLat = sub_latency(W);
  localparam int unsigned ProductW = 2 * W;
  localparam int unsigned TraceW = W + 1;
  localparam int unsigned ShiftW = $clog2(W + 1);

  // Stage at which each block is ready, counted from the input
  localparam int unsigned TimeIn = NormLatency;
  localparam int unsigned TimeA0i = TimeIn + Inv2Lat;
  localparam int unsigned TimeX0Adj = TimeIn + ProdLat;
  localparam int unsigned TimeRecipA0 = TimeIn + RecipLat;
  localparam int unsigned TimeX0 = TimeRecipA0 + ScaleLat;
  localparam int unsigned TimeT0 = TimeX0 + ProdLat;
  localparam int unsigned TimeS0 = TimeT0 + SubLat;
  localparam int unsigned TimeZ0Adj = TimeS0 + ProdLat;
  localparam int unsigned TimeRecipS0 = TimeS0 + RecipLat;
  localparam int unsigned TimeZ0 = TimeRecipS0 + ScaleLat;
  localparam int unsigned TimeS0i = TimeS0 + Inv2Lat;
  localparam int unsigned TimeV0 = TimeZ0 + ProdLat;
  localparam int unsigned TimeF0 = TimeV0 + SubLat;

  if (TimeF0 + CondTailLatency != CondLatency || TimeS0i > TimeF0 || TimeA0i > TimeV0)
  begin : g_bad_latency
    $error("lgm_inv_cond: stage count differs from CondLatency");
  end
  if (TimeA0i != TimeX0 || TimeS0i != TimeZ0 || TimeZ0 - TimeS0 != TimeX0 - TimeIn
      || TimeF0 - TimeZ0 != TimeS0 - TimeX0 || TimeT0 < TimeX0 || TimeV0 < TimeZ0) begin : g_bad_share
    $error("lgm_inv_cond: the shared delay RAMs do not fit the schedule");
  end
  if (TimeT0 != sub_e_time(W) || TimeV0 != sub_f_time(W)) begin : g_bad_sub_time
    $error("lgm_inv_cond: block difference stages differ from lgm_inv_pkg");
  end

  // Build the block path only where a tone can have more than two streams. With at most two
  // active streams B0 is zero, so F0 equals A0^-1 and S0^-1 is not read: the 2x2 build inverts
  // A0 alone, forms the flag from A0^-1, and delays the flag to CondLatency.
  localparam bit BlockPath = NUM_STREAMS > 2;
  localparam int unsigned TimeLast = BlockPath ? TimeF0 : TimeA0i;

  // The stage registers have no enable and run on every cycle, and only the delay RAMs step,
  // one cycle after slot_en_i. The Gram input is held while idle, so the stages settle and stop
  // toggling.

  // Positive value u / 2^W * 2^exponent with the top bit of u set
  typedef struct packed {
    logic signed [ExpIntW-1:0] exponent;
    logic [W-1:0]              mant;
  } float_t;

  // Values carried to F0: the trace of P0, the stream count and the limit
  typedef struct packed {
    logic [TraceW-1:0] trace;
    logic              diag_bad;
    logic [2:0]        active;
    logic [Uf16W-1:0]  limit;
  } tail_t;

  // Inverse of a block with its exponent and flags
  typedef struct packed {
    logic [4*W-1:0]            mant;
    logic signed [ExpIntW-1:0] exponent;
    logic                      zero;
    logic                      invalid;
  } inv_blk_t;

  logic        [    12*W-1:0] off_flat;
  logic        [     4*W-1:0] a0_blk;

  logic        [     4*W-1:0] a0n;
  logic signed [ ExpIntW-1:0] a0n_exp;

  logic        [         2:0] cfg_active_q1;
  logic        [   Uf16W-1:0] cfg_limit_q1;
  tail_t                      tail_q2;

  logic        [       W-1:0] recip_a0;
  logic signed [ ExpIntW-1:0] recip_a0_exp;
  logic        [     4*W-1:0] a0i;
  logic signed [ ExpIntW-1:0] a0i_exp;
  logic                       a0i_zero;
  logic                       a0i_invalid;

  logic        [     4*W-1:0] f0;
  logic signed [ ExpIntW-1:0] f0_exp;

  logic        [         2:0] active_in;
  logic signed [       W-1:0] diag_used           [4];
  logic                       diag_bad;
  logic signed [    TraceW:0] trace_low_q1;
  logic signed [    TraceW:0] trace_high_q1;
  logic                       diag_bad_q1;
  logic        [  TraceW-1:0] trace_out;
  logic                       diag_bad_out;
  logic        [     4*W-1:0] s0i_out;
  logic signed [ ExpIntW-1:0] s0i_out_exp;
  logic                       a0i_invalid_out;
  logic                       s0i_invalid_out;
  logic        [         2:0] active_out;
  logic        [   Uf16W-1:0] limit_out;

  logic        [       W-1:0] inv_first_sum;
  logic        [       W-1:0] inv_second_sum;
  logic signed [   ExpIntW:0] inv_exp_gap;
  logic        [       W-1:0] inv_first_q1;
  logic        [       W-1:0] inv_second_q1;
  logic signed [ ExpIntW-1:0] inv_first_exp_q1;
  logic signed [ ExpIntW-1:0] inv_second_exp_q1;
  logic                       inv_second_first_q1;
  logic        [  ShiftW-1:0] inv_shift_q1;
  float_t                     trace_q1;
  logic                       second_active_q1;
  logic                       bad_q1;
  logic                       active_q1;
  logic        [   Uf16W-1:0] limit_q1;

  logic        [       W-1:0] inv_kept;
  logic        [       W-1:0] inv_aligned;
  logic        [  TraceW-1:0] inv_trace_q2;
  logic signed [ ExpIntW-1:0] inv_trace_exp_q2;
  float_t                     trace_q2;
  logic                       bad_q2;
  logic                       active_q2;
  logic        [   Uf16W-1:0] limit_q2;

  float_t                     inv_trace_q3;
  float_t                     trace_q3;
  logic                       bad_q3;
  logic                       active_q3;
  logic        [   Uf16W-1:0] limit_q3;

  logic        [ProductW-1:0] product_q4;
  logic signed [ ExpIntW+1:0] gap_q4;
  logic        [        10:0] limit_mant_q4;
  logic                       limit_zero_q4;
  logic                       bad_q4;
  logic                       active_q4;
  logic                       ill_cond_q5;

  // Outputs the estimate does not need, and the off-diagonals of the inverse
  logic                       unused_a0n_zero;
  logic                       unused_a0i_floored;
  logic                       unused_a0i_sat;
  logic                       unused_bits;

  assign unused_bits = ^{p0_i.exponent, f0[4*W-1:2*W], s0i_out[4*W-1:2*W]};

  // Convert a positive sum of value m / 2^(W-1) * 2^exponent into a float. A sum of TraceW
  // bits drops its lowest bit.
  function automatic float_t to_float(input logic [TraceW-1:0] mant,
                                      input logic signed [ExpIntW-1:0] exponent);
    float_t      result;
    int unsigned lead_zeros;
    lead_zeros = TraceW;
    for (int b = 0; b < TraceW; b++) begin
      if (mant[b]) lead_zeros = TraceW - 1 - b;
    end
    result.mant     = W'((mant << lead_zeros) >> 1);
    result.exponent = exponent + ExpIntW'(2) - ExpIntW'(lead_zeros);
    return result;
  endfunction

  // Split P0 into its blocks, element j of off at bits [16j +: 16]
  assign off_flat = p0_i.off;
  assign a0_blk   = {off_flat[1*W+:W], off_flat[0*W+:W], p0_i.d22, p0_i.d11};

  lgm_inv_norm #(
      .N (4),
      .WI(W),
      .FI(W - 1),
      .W (W)
  ) u_norm_a0 (
      .clk   (clk),
      .x_i   (a0_blk),
      .exp_i ('0),
      .y_o   (a0n),
      .exp_o (a0n_exp),
      .zero_o(unused_a0n_zero)
  );

  // Invert A0
  lgm_inv2 #(
      .W(W)
  ) u_inv2_a0 (
      .clk        (clk),
      .herm_i     (a0n),
      .exp_i      (a0n_exp),
      .floor_i    ('0),
      .recip_o    (recip_a0),
      .recip_exp_o(recip_a0_exp),
      .herm_o     (a0i),
      .exp_o      (a0i_exp),
      .zero_o     (a0i_zero),
      .floored_o  (unused_a0i_floored),
      .invalid_o  (a0i_invalid),
      .sat_o      (unused_a0i_sat)
  );

  // Keep the streams of the tone, at most NUM_STREAMS
  assign active_in = (nstreams_i > 3'(NUM_STREAMS)) ? 3'(NUM_STREAMS) : nstreams_i;

  // Zero the diagonals of inactive streams
  always_comb begin
    diag_used[0] = p0_i.d11;
    diag_used[1] = (active_in > 1) ? p0_i.d22 : '0;
    diag_used[2] = (active_in > 2) ? p0_i.d33 : '0;
    diag_used[3] = (active_in > 3) ? p0_i.d44 : '0;
    diag_bad = p0_i.d11 <= 0 || (active_in > 1 && p0_i.d22 <= 0) ||
        (active_in > 2 && p0_i.d33 <= 0) || (active_in > 3 && p0_i.d44 <= 0);
  end

  // Add the diagonals in pairs
  always_ff @(posedge clk) begin
    trace_low_q1  <= (TraceW + 1)'(diag_used[0]) + (TraceW + 1)'(diag_used[1]);
    trace_high_q1 <= (TraceW + 1)'(diag_used[2]) + (TraceW + 1)'(diag_used[3]);
    diag_bad_q1   <= diag_bad;
    cfg_active_q1 <= active_in;
    cfg_limit_q1  <= limit_i;
  end

  // Finish the trace, which fits TraceW bits unsigned unless the tone is bad
  always_ff @(posedge clk) begin
    tail_q2 <= '{
        trace: TraceW'(trace_low_q1 + trace_high_q1),
        diag_bad: diag_bad_q1,
        active: cfg_active_q1,
        limit: cfg_limit_q1
    };
  end

  if (BlockPath) begin : g_block
    // Delay line segments, named by the stage at which they enter their RAM
    typedef struct packed {
      logic [8*W-1:0]            b;
      logic signed [ExpIntW-1:0] b_exp;
      logic [4*W-1:0]            d;
      logic signed [ExpIntW-1:0] d_exp;
      logic                      d_zero;
      tail_t                     tail;
    } seg_in_t;

    typedef struct packed {
      logic [8*W-1:0]            x;
      logic signed [ExpIntW-1:0] x_exp;
      inv_blk_t                  a0i;
      tail_t                     tail;
    } seg_x_t;

    typedef struct packed {
      logic [4*W-1:0]            s0i;
      logic signed [ExpIntW-1:0] s0i_exp;
      logic                      s0i_invalid;
      logic                      a0i_invalid;
      tail_t                     tail;
    } seg_z_t;

    logic        [    8*W-1:0] b0_blk;
    logic        [    4*W-1:0] d0_blk;
    logic        [    8*W-1:0] b0n;
    logic signed [ExpIntW-1:0] b0n_exp;
    logic        [    4*W-1:0] d0n;
    logic signed [ExpIntW-1:0] d0n_exp;
    logic                      d0n_zero;

    seg_in_t                   seg_in_wr;
    seg_in_t                   seg_in_rd;
    seg_x_t                    seg_x_wr;
    seg_x_t                    seg_x_rd;
    seg_x_t                    seg_s_wr;
    seg_x_t                    seg_s_rd;
    seg_z_t                    seg_z_wr;
    seg_z_t                    seg_z_rd;
    logic        [    4*W-1:0] d0n_mid;
    logic signed [ExpIntW-1:0] d0n_mid_exp;
    logic                      d0n_mid_zero;
    inv_blk_t                  a0i_mid;

    logic        [    4*W-1:0] a0i_sub;
    logic signed [ExpIntW-1:0] a0i_sub_exp;
    logic                      a0i_sub_zero;

    logic        [    8*W-1:0] x0_adj;
    logic signed [ExpIntW-1:0] x0_adj_exp;
    logic        [    8*W-1:0] x0_adj_scale;
    logic signed [ExpIntW-1:0] x0_adj_scale_exp;
    logic        [    8*W-1:0] x0;
    logic signed [ExpIntW-1:0] x0_exp;
    logic        [    8*W-1:0] x0_kg;
    logic signed [ExpIntW-1:0] x0_kg_exp;
    logic        [    8*W-1:0] x0_hp;
    logic signed [ExpIntW-1:0] x0_hp_exp;
    logic        [    8*W-1:0] b0n_hp;
    logic signed [ExpIntW-1:0] b0n_hp_exp;
    logic        [    4*W-1:0] d0n_sub;
    logic signed [ExpIntW-1:0] d0n_sub_exp;
    logic                      d0n_sub_zero;

    logic        [    4*W-1:0] t0;
    logic signed [ExpIntW-1:0] t0_exp;
    logic                      t0_zero;
    logic        [    4*W-1:0] s0;
    logic signed [ExpIntW-1:0] s0_exp;
    logic        [      W-1:0] recip_s0;
    logic signed [ExpIntW-1:0] recip_s0_exp;
    logic        [    4*W-1:0] s0i;
    logic signed [ExpIntW-1:0] s0i_exp;
    logic                      s0i_invalid;
    logic        [    8*W-1:0] z0_adj;
    logic signed [ExpIntW-1:0] z0_adj_exp;
    logic        [    8*W-1:0] z0_adj_scale;
    logic signed [ExpIntW-1:0] z0_adj_scale_exp;
    logic        [    8*W-1:0] z0;
    logic signed [ExpIntW-1:0] z0_exp;
    logic        [    4*W-1:0] v0;
    logic signed [ExpIntW-1:0] v0_exp;
    logic                      v0_zero;

    // Outputs the estimate does not need
    logic                      unused_b0n_zero;
    logic                      unused_x0_adj_zero;
    logic                      unused_x0_zero;
    logic                      unused_s0_zero;
    logic                      unused_s0i_zero;
    logic                      unused_s0i_floored;
    logic                      unused_s0i_sat;
    logic                      unused_z0_adj_zero;
    logic                      unused_z0_zero;
    logic                      unused_f0_zero;

    assign b0_blk = off_flat[2*W+:8*W];
    assign d0_blk = {off_flat[11*W+:W], off_flat[10*W+:W], p0_i.d44, p0_i.d33};

    lgm_inv_norm #(
        .N (8),
        .WI(W),
        .FI(W - 1),
        .W (W)
    ) u_norm_b0 (
        .clk   (clk),
        .x_i   (b0_blk),
        .exp_i ('0),
        .y_o   (b0n),
        .exp_o (b0n_exp),
        .zero_o(unused_b0n_zero)
    );

    lgm_inv_norm #(
        .N (4),
        .WI(W),
        .FI(W - 1),
        .W (W)
    ) u_norm_d0 (
        .clk   (clk),
        .x_i   (d0_blk),
        .exp_i ('0),
        .y_o   (d0n),
        .exp_o (d0n_exp),
        .zero_o(d0n_zero)
    );

    // Form X0 = C0 adj(A0) / det(A0)
    lgm_inv_kg #(
        .W     (W),
        .NEGATE(1'b0)
    ) u_kg_x0 (
        .clk    (clk),
        .k_i    (b0n),
        .k_exp_i(b0n_exp),
        .g_i    (a0n),
        .g_exp_i(a0n_exp),
        .m_o    (x0_adj),
        .exp_o  (x0_adj_exp),
        .zero_o (unused_x0_adj_zero)
    );

    lgm_inv_delay #(
        .WIDTH(8 * W + ExpIntW),
        .DEPTH(TimeRecipA0 - TimeX0Adj)
    ) u_delay_x0_adj (
        .clk(clk),
        .d_i({x0_adj, x0_adj_exp}),
        .q_o({x0_adj_scale, x0_adj_scale_exp})
    );

    lgm_inv_scale #(
        .W(W)
    ) u_scale_x0 (
        .clk        (clk),
        .k_i        (x0_adj_scale),
        .k_exp_i    (x0_adj_scale_exp),
        .recip_i    (recip_a0),
        .recip_exp_i(recip_a0_exp),
        .m_o        (x0),
        .exp_o      (x0_exp),
        .zero_o     (unused_x0_zero)
    );

    // Form the Schur complement S0 = D0 - X0 B0
    lgm_inv_hp #(
        .W(W)
    ) u_hp_t0 (
        .clk    (clk),
        .u_i    (x0),
        .u_exp_i(x0_exp),
        .v_i    (b0n_hp),
        .v_exp_i(b0n_hp_exp),
        .h_o    (t0),
        .exp_o  (t0_exp),
        .zero_o (t0_zero)
    );

    lgm_inv_sub #(
        .W(W)
    ) u_sub_s0 (
        .clk     (clk),
        .p_i     (d0n_sub),
        .p_exp_i (d0n_sub_exp),
        .p_zero_i(d0n_sub_zero),
        .q_i     (t0),
        .q_exp_i (t0_exp),
        .q_zero_i(t0_zero),
        .d_o     (s0),
        .exp_o   (s0_exp),
        .zero_o  (unused_s0_zero)
    );

    // Invert S0
    lgm_inv2 #(
        .W(W)
    ) u_inv2_s0 (
        .clk        (clk),
        .herm_i     (s0),
        .exp_i      (s0_exp),
        .floor_i    ('0),
        .recip_o    (recip_s0),
        .recip_exp_o(recip_s0_exp),
        .herm_o     (s0i),
        .exp_o      (s0i_exp),
        .zero_o     (unused_s0i_zero),
        .floored_o  (unused_s0i_floored),
        .invalid_o  (s0i_invalid),
        .sat_o      (unused_s0i_sat)
    );

    // Form Z0 = -X0^H adj(S0) / det(S0)
    lgm_inv_kg #(
        .W     (W),
        .NEGATE(1'b1)
    ) u_kg_z0 (
        .clk    (clk),
        .k_i    (x0_kg),
        .k_exp_i(x0_kg_exp),
        .g_i    (s0),
        .g_exp_i(s0_exp),
        .m_o    (z0_adj),
        .exp_o  (z0_adj_exp),
        .zero_o (unused_z0_adj_zero)
    );

    lgm_inv_delay #(
        .WIDTH(8 * W + ExpIntW),
        .DEPTH(TimeRecipS0 - TimeZ0Adj)
    ) u_delay_z0_adj (
        .clk(clk),
        .d_i({z0_adj, z0_adj_exp}),
        .q_o({z0_adj_scale, z0_adj_scale_exp})
    );

    lgm_inv_scale #(
        .W(W)
    ) u_scale_z0 (
        .clk        (clk),
        .k_i        (z0_adj_scale),
        .k_exp_i    (z0_adj_scale_exp),
        .recip_i    (recip_s0),
        .recip_exp_i(recip_s0_exp),
        .m_o        (z0),
        .exp_o      (z0_exp),
        .zero_o     (unused_z0_zero)
    );

    // Form F0 = A0^-1 - Z0 X0, the leading block of the inverse
    lgm_inv_hp #(
        .W(W)
    ) u_hp_v0 (
        .clk    (clk),
        .u_i    (z0),
        .u_exp_i(z0_exp),
        .v_i    (x0_hp),
        .v_exp_i(x0_hp_exp),
        .h_o    (v0),
        .exp_o  (v0_exp),
        .zero_o (v0_zero)
    );

    lgm_inv_sub #(
        .W(W)
    ) u_sub_f0 (
        .clk     (clk),
        .p_i     (a0i_sub),
        .p_exp_i (a0i_sub_exp),
        .p_zero_i(a0i_sub_zero),
        .q_i     (v0),
        .q_exp_i (v0_exp),
        .q_zero_i(v0_zero),
        .d_o     (f0),
        .exp_o   (f0_exp),
        .zero_o  (unused_f0_zero)
    );

    // Share two RAMs between the delay lines, one for the lines that run from TimeIn to TimeX0
    // and from TimeS0 to TimeZ0, one for those from TimeX0 to TimeS0 and from TimeZ0 to TimeF0
    assign seg_in_wr = '{
            b: b0n,
            b_exp: b0n_exp,
            d: d0n,
            d_exp: d0n_exp,
            d_zero: d0n_zero,
            tail: tail_q2
        };
    assign seg_x_wr = '{
            x: x0,
            x_exp: x0_exp,
            a0i: '{mant: a0i, exponent: a0i_exp, zero: a0i_zero, invalid: a0i_invalid},
            tail: seg_in_rd.tail
        };
    assign seg_s_wr = '{
            x: seg_x_rd.x,
            x_exp: seg_x_rd.x_exp,
            a0i: seg_x_rd.a0i,
            tail: seg_x_rd.tail
        };
    assign seg_z_wr = '{
            s0i: s0i,
            s0i_exp: s0i_exp,
            s0i_invalid: s0i_invalid,
            a0i_invalid: a0i_mid.invalid,
            tail: seg_s_rd.tail
        };

    lgm_inv_delay_ram #(
        .WIDTH($bits(seg_in_t) + $bits(seg_x_t)),
        .DEPTH(TimeX0 - TimeIn)
    ) u_delay_ram_long (
        .clk   (clk),
        .rst_ni(rst_ni),
        .en_i  (slot_en_i),
        .d_i   ({seg_in_wr, seg_s_wr}),
        .q_o   ({seg_in_rd, seg_s_rd})
    );

    lgm_inv_delay_ram #(
        .WIDTH($bits(seg_x_t) + $bits(seg_z_t)),
        .DEPTH(TimeS0 - TimeX0)
    ) u_delay_ram_short (
        .clk   (clk),
        .rst_ni(rst_ni),
        .en_i  (slot_en_i),
        .d_i   ({seg_x_wr, seg_z_wr}),
        .q_o   ({seg_x_rd, seg_z_rd})
    );

    assign {b0n_hp, b0n_hp_exp} = {seg_in_rd.b, seg_in_rd.b_exp};
    assign {d0n_mid, d0n_mid_exp, d0n_mid_zero} = {seg_in_rd.d, seg_in_rd.d_exp, seg_in_rd.d_zero};
    assign {x0_kg, x0_kg_exp} = {seg_x_rd.x, seg_x_rd.x_exp};
    assign {x0_hp, x0_hp_exp} = {seg_s_rd.x, seg_s_rd.x_exp};
    assign a0i_mid = seg_s_rd.a0i;
    assign {s0i_out, s0i_out_exp, s0i_invalid_out} = {
      seg_z_rd.s0i, seg_z_rd.s0i_exp, seg_z_rd.s0i_invalid
    };
    assign a0i_invalid_out = seg_z_rd.a0i_invalid;
    assign {trace_out, diag_bad_out} = {seg_z_rd.tail.trace, seg_z_rd.tail.diag_bad};
    assign {active_out, limit_out} = {seg_z_rd.tail.active, seg_z_rd.tail.limit};

    // Finish the lines that outlast their RAM segment
    lgm_inv_delay #(
        .WIDTH(4 * W + ExpIntW + 1),
        .DEPTH(TimeT0 - TimeX0)
    ) u_delay_d0 (
        .clk(clk),
        .d_i({d0n_mid, d0n_mid_exp, d0n_mid_zero}),
        .q_o({d0n_sub, d0n_sub_exp, d0n_sub_zero})
    );

    lgm_inv_delay #(
        .WIDTH(4 * W + ExpIntW + 1),
        .DEPTH(TimeV0 - TimeZ0)
    ) u_delay_a0i (
        .clk(clk),
        .d_i({a0i_mid.mant, a0i_mid.exponent, a0i_mid.zero}),
        .q_o({a0i_sub, a0i_sub_exp, a0i_sub_zero})
    );
  end else begin : g_2x2
    tail_t tail_ai;

    // Blocks B0 and D0, which are zero and unread at two active streams, the reciprocal of
    // det(A0), which only X0 needs, and the slot enable, which only the RAMs need
    logic  unused_blocks;

    assign unused_blocks = ^{off_flat[12*W-1:2*W], p0_i.d33, p0_i.d44, recip_a0, recip_a0_exp,
                             a0i_zero, slot_en_i, rst_ni};

    // Bring the trace and the configuration to A0^-1
    lgm_inv_delay #(
        .WIDTH($bits(tail_t)),
        .DEPTH(TimeA0i - TimeIn)
    ) u_delay_tail (
        .clk(clk),
        .d_i(tail_q2),
        .q_o(tail_ai)
    );

    // F0 = A0^-1, and S0^-1 is read only with a third active stream
    assign f0                        = a0i;
    assign f0_exp                    = a0i_exp;
    assign s0i_out                   = '0;
    assign s0i_out_exp               = '0;
    assign s0i_invalid_out           = 1'b0;
    assign a0i_invalid_out           = a0i_invalid;
    assign {trace_out, diag_bad_out} = {tail_ai.trace, tail_ai.diag_bad};
    assign {active_out, limit_out}   = {tail_ai.active, tail_ai.limit};
  end

  // Add the active diagonals of each inverse block
  assign inv_first_sum = f0[0+:W] + ((active_out > 1) ? f0[W+:W] : '0);
  assign inv_second_sum = s0i_out[0+:W] + ((active_out > 3) ? s0i_out[W+:W] : '0);
  assign inv_exp_gap = (ExpIntW + 1)'(f0_exp) - (ExpIntW + 1)'(s0i_out_exp);

  always_ff @(posedge clk) begin
    inv_first_q1 <= inv_first_sum;
    inv_second_q1 <= inv_second_sum;
    inv_first_exp_q1 <= f0_exp;
    inv_second_exp_q1 <= s0i_out_exp;
    inv_second_first_q1 <= inv_exp_gap < 0;
    if (inv_exp_gap > $signed((ExpIntW + 1)'(W))) inv_shift_q1 <= ShiftW'(W);
    else if (inv_exp_gap < -$signed((ExpIntW + 1)'(W))) inv_shift_q1 <= ShiftW'(W);
    else if (inv_exp_gap < 0) inv_shift_q1 <= ShiftW'(-inv_exp_gap);
    else inv_shift_q1 <= ShiftW'(inv_exp_gap);
    trace_q1 <= to_float(trace_out, '0);
    second_active_q1 <= active_out > 2;
    bad_q1 <= diag_bad_out || a0i_invalid_out || $signed(
        f0[0+:W]
    ) <= 0 || (active_out > 1 && $signed(
        f0[W+:W]
    ) <= 0) || (active_out > 2 && (s0i_invalid_out || $signed(
        s0i_out[0+:W]
    ) <= 0)) || (active_out > 3 && $signed(
        s0i_out[W+:W]
    ) <= 0);
    active_q1 <= active_out != '0;
    limit_q1 <= limit_out;
  end

  // Align the smaller block sum to the larger exponent
  assign inv_kept    = inv_second_first_q1 ? inv_second_q1 : inv_first_q1;
  assign inv_aligned = (inv_second_first_q1 ? inv_first_q1 : inv_second_q1) >> inv_shift_q1;

  // Add the block sums into the trace of the inverse
  always_ff @(posedge clk) begin
    if (!second_active_q1) begin
      inv_trace_q2     <= TraceW'(inv_first_q1);
      inv_trace_exp_q2 <= inv_first_exp_q1;
    end else begin
      inv_trace_q2     <= TraceW'(inv_kept) + TraceW'(inv_aligned);
      inv_trace_exp_q2 <= inv_second_first_q1 ? inv_second_exp_q1 : inv_first_exp_q1;
    end
    trace_q2  <= trace_q1;
    bad_q2    <= bad_q1;
    active_q2 <= active_q1;
    limit_q2  <= limit_q1;
  end

  // Convert the trace of the inverse into a float
  always_ff @(posedge clk) begin
    inv_trace_q3 <= to_float(inv_trace_q2, inv_trace_exp_q2);
    trace_q3     <= trace_q2;
    bad_q3       <= bad_q2;
    active_q3    <= active_q2;
    limit_q3     <= limit_q2;
  end

  // Multiply the two traces and line the limit up with the product
  always_ff @(posedge clk) begin
    product_q4 <= ProductW'(trace_q3.mant) * ProductW'(inv_trace_q3.mant);
    gap_q4        <= (ExpIntW + 2)'(limit_q3[15:10]) - (ExpIntW + 2)'(10)
        - (ExpIntW + 2)'(trace_q3.exponent) - (ExpIntW + 2)'(inv_trace_q3.exponent);
    limit_mant_q4 <= {1'b1, limit_q3[9:0]};
    limit_zero_q4 <= limit_q3[15:10] == '0;
    bad_q4 <= bad_q3;
    active_q4 <= active_q3;
  end

  // Compare the product with the limit exactly
  always_ff @(posedge clk) begin
    if (!active_q4) ill_cond_q5 <= 1'b0;
    else if (bad_q4 || limit_zero_q4) ill_cond_q5 <= 1'b1;
    else if (gap_q4 > 21) ill_cond_q5 <= 1'b0;
    else if (gap_q4 < 20) ill_cond_q5 <= 1'b1;
    else ill_cond_q5 <= product_q4 >= (ProductW'(limit_mant_q4) << gap_q4);
  end

  // Bring the flag to CondLatency
  if (CondLatency > TimeLast + CondTailLatency) begin : g_delay_ill_cond
    lgm_inv_delay #(
        .WIDTH(1),
        .DEPTH(CondLatency - TimeLast - CondTailLatency)
    ) u_delay_ill_cond (
        .clk(clk),
        .d_i(ill_cond_q5),
        .q_o(ill_cond_o)
    );
  end else begin : g_ill_cond_on_time
    assign ill_cond_o = ill_cond_q5;
  end

endmodule
