// Block path of the condition estimate
module lgm_inv_cond_block
  import lgm_pkg::*;
  import lgm_inv_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_ni,
    input  logic                          slot_en_i,
    input  logic        [8*CondMainW-1:0] b0_i,
    input  logic        [4*CondMainW-1:0] d0_i,
    input  cond_blk_t                     a0_norm_q2_i,
    input  cond_tail_t                    tail_q2_i,
    input  cond_recip_t                   recip_a0_q12_i,
    input  cond_inv_t                     a0i_q16_i,
    output cond_diag_t                    diag_q50_o
);

  localparam int unsigned W = CondMainW;
  localparam int unsigned ProdLat = prod_latency(W);
  localparam int unsigned ScaleLat = scale_latency(W);
  localparam int unsigned RecipLat = recip_latency(W);
  localparam int unsigned Inv2Lat = inv2_latency(W);
  localparam int unsigned SubLat = sub_latency(W);

  // Stage at which each block is ready, counted from the input of lgm_inv_cond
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

  // Check the stages that the port names give
  if (TimeIn != 2 || TimeRecipA0 != 12 || TimeA0i != 16 || TimeF0 != 50) begin : g_bad_ports
    $error("lgm_inv_cond_block: port stages differ from the schedule");
  end
  if (TimeS0i > TimeF0 || TimeA0i > TimeV0) begin : g_bad_order
    $error("lgm_inv_cond_block: stage order differs from the schedule");
  end
  if (TimeA0i != TimeX0 || TimeS0i != TimeZ0 || TimeZ0 - TimeS0 != TimeX0 - TimeIn
      || TimeF0 - TimeZ0 != TimeS0 - TimeX0 || TimeT0 < TimeX0 || TimeV0 < TimeZ0) begin : g_bad_share
    $error("lgm_inv_cond_block: the shared delay RAMs do not fit the schedule");
  end
  if (TimeT0 != sub_e_time(W) || TimeV0 != sub_f_time(W)) begin : g_bad_sub_time
    $error("lgm_inv_cond_block: block difference stages differ from lgm_inv_pkg");
  end

  // Delay line segments, named by the stage at which they enter their RAM
  typedef struct packed {
    logic [8*W-1:0]            b;
    logic signed [ExpIntW-1:0] b_exp;
    logic [4*W-1:0]            d;
    logic signed [ExpIntW-1:0] d_exp;
    logic                      d_zero;
    cond_tail_t                tail;
  } seg_in_t;

  typedef struct packed {
    logic [8*W-1:0]            x;
    logic signed [ExpIntW-1:0] x_exp;
    cond_inv_t                 a0i;
    cond_tail_t                tail;
  } seg_x_t;

  typedef struct packed {
    logic [4*W-1:0]            s0i;
    logic signed [ExpIntW-1:0] s0i_exp;
    logic                      s0i_invalid;
    logic                      a0i_invalid;
    cond_tail_t                tail;
  } seg_z_t;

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
  cond_inv_t                 a0i_mid;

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
  logic        [    4*W-1:0] f0;
  logic signed [ExpIntW-1:0] f0_exp;

  // Outputs the estimate does not need, and the off-diagonals of the inverse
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
  logic                      unused_bits;

  assign unused_bits = ^{f0[4*W-1:2*W], seg_z_rd.s0i[4*W-1:2*W]};

  lgm_inv_norm #(
      .N (8),
      .WI(W),
      .FI(W - 1),
      .W (W)
  ) u_norm_b0 (
      .clk   (clk),
      .x_i   (b0_i),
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
      .x_i   (d0_i),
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
      .g_i    (a0_norm_q2_i.mant),
      .g_exp_i(a0_norm_q2_i.exponent),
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
      .recip_i    (recip_a0_q12_i.mant),
      .recip_exp_i(recip_a0_q12_i.exponent),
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
          tail: tail_q2_i
      };
  assign seg_x_wr = '{x: x0, x_exp: x0_exp, a0i: a0i_q16_i, tail: seg_in_rd.tail};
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
  assign diag_q50_o = '{
          f0: f0[2*W-1:0],
          f0_exp: f0_exp,
          s0i: seg_z_rd.s0i[2*W-1:0],
          s0i_exp: seg_z_rd.s0i_exp,
          s0i_invalid: seg_z_rd.s0i_invalid,
          a0i_invalid: seg_z_rd.a0i_invalid,
          tail: seg_z_rd.tail
      };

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

endmodule
