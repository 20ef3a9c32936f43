// Block path of the 4x4 inversion
module lgm_inv_block
  import lgm_pkg::*;
  import lgm_inv_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_ni,
    input  logic                          pipe_en_i,
    input  cfg_t        [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
    input  blk2_t                         b_i,
    input  herm2_t                        d_i,
    input  herm_blk_t                     a_norm_q2_i,
    input  tone_hdr_t                     hdr_q2_i,
    input  recip_blk_t                    recip_a_q13_i,
    input  herm_blk_t                     a_inv_q18_i,
    input  inv2_flags_t                   flags_a_q18_i,
    output herm_blk_t                     f_q60_o,
    output gen_blk_t                      z_q60_o,
    output herm_blk_t                     e_inv_q60_o,
    output inv2_flags_t                   flags_e_q60_o,
    output inv2_flags_t                   flags_a_q60_o,
    output tone_hdr_t                     hdr_q60_o
);

  localparam int unsigned W = MainW;
  localparam int unsigned ProdLat = prod_latency(W);
  localparam int unsigned ScaleLat = scale_latency(W);
  localparam int unsigned RecipLat = recip_latency(W);
  localparam int unsigned Inv2Lat = inv2_latency(W);
  localparam int unsigned SubLat = sub_latency(W);

  // Stage at which each block is ready, counted from the input of lgm_inv4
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

  localparam int unsigned HermW = 4 * W + ExpIntW + 1;
  localparam int unsigned BlockW = 8 * W + ExpIntW + 1;

  // Check the stages that the port names give
  if (TimeIn != 2 || TimeRecipA != 13 || TimeAi != 18 || TimeF != 60) begin : g_bad_ports
    $error("lgm_inv_block: port stages differ from the schedule");
  end
  if (RecipLat < ProdLat || TimeEi > TimeF || TimeAi > TimeV) begin : g_bad_order
    $error("lgm_inv_block: stage order differs from the schedule");
  end
  if (Inv2Lat < CancelLatency) begin : g_bad_cancel
    $error("lgm_inv_block: the cancelled pivot test is slower than the inverse of E");
  end
  if (TimeAi != TimeX || TimeEi != TimeZ || TimeZ - TimeE != TimeX - TimeIn
      || TimeF - TimeZ != TimeE - TimeX || TimeT < TimeX || TimeV < TimeZ) begin : g_bad_share
    $error("lgm_inv_block: the shared delay RAMs do not fit the schedule");
  end
  if (TimeT != sub_e_time(W) || TimeV != sub_f_time(W)) begin : g_bad_sub_time
    $error("lgm_inv_block: block difference stages differ from lgm_inv_pkg");
  end

  // Delay line segments, named by the stage at which they enter their RAM
  typedef struct packed {
    gen_blk_t  b;
    herm_blk_t d;
    tone_hdr_t hdr;
  } seg_in_t;

  typedef struct packed {
    gen_blk_t    x;
    herm_blk_t   a_inv;
    inv2_flags_t flags_a;
    tone_hdr_t   hdr;
  } seg_x_t;

  typedef struct packed {
    gen_blk_t    z;
    herm_blk_t   e_inv;
    inv2_flags_t flags_e;
    inv2_flags_t flags_a;
    tone_hdr_t   hdr;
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
  inv2_flags_t               flags_e;
  inv2_flags_t               flags_e_cut;
  logic        [    2*W-1:0] d_diag_e;
  logic signed [ExpIntW-1:0] d_exp_e;
  logic                      cancel;
  logic                      cancel_ei;

  // Zero flags that no later stage reads
  logic                      unused_zero;

  assign unused_zero = ^{a_norm_q2_i.zero, b_hp.zero, x_adj_scale.zero, z_adj_scale.zero,
                         e_blk.zero, x_kg.zero, x_hp.zero};

  // Normalize blocks B and D
  lgm_inv_norm #(
      .N (8),
      .WI(W),
      .FI(W - 1),
      .W (W)
  ) u_norm_b (
      .clk   (clk),
      .x_i   (b_i.entry),
      .exp_i (ExpIntW'(b_i.exponent)),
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
      .x_i({d_i.off12.q, d_i.off12.i, d_i.d22, d_i.d11}),
      .exp_i(ExpIntW'(d_i.exponent)),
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
      .g_i    (a_norm_q2_i.mant),
      .g_exp_i(a_norm_q2_i.exponent),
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
      .recip_i    (recip_a_q13_i.mant),
      .recip_exp_i(recip_a_q13_i.exponent),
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
  assign flags_e_cut = '{
          floored: flags_e.floored || cancel_ei,
          invalid: flags_e.invalid,
          sat: flags_e.sat
      };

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
      .floored_o  (flags_e.floored),
      .invalid_o  (flags_e.invalid),
      .sat_o      (flags_e.sat)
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
      .d_o     (f_q60_o.mant),
      .exp_o   (f_q60_o.exponent),
      .zero_o  (f_q60_o.zero)
  );

  // Share two RAMs between the delay lines, one for the lines that run from TimeIn to TimeX
  // and from TimeE to TimeZ, one for those from TimeX to TimeE and from TimeZ to TimeF
  assign seg_in_wr = '{b: b_n, d: d_n, hdr: hdr_q2_i};
  assign seg_x_wr = '{x: x_blk, a_inv: a_inv_q18_i, flags_a: flags_a_q18_i, hdr: seg_in_rd.hdr};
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
      .en_i  (pipe_en_i),
      .d_i   ({seg_in_wr, seg_e_wr}),
      .q_o   ({seg_in_rd, seg_e_rd})
  );

  lgm_inv_delay_ram #(
      .WIDTH($bits(seg_x_t) + $bits(seg_z_t)),
      .DEPTH(TimeE - TimeX)
  ) u_delay_ram_short (
      .clk   (clk),
      .rst_ni(rst_ni),
      .en_i  (pipe_en_i),
      .d_i   ({seg_x_wr, seg_z_wr}),
      .q_o   ({seg_x_rd, seg_z_rd})
  );

  assign b_hp          = seg_in_rd.b;
  assign ctx_e         = seg_x_rd.hdr.ctx;
  assign x_kg          = seg_x_rd.x;
  assign x_hp          = seg_e_rd.x;
  assign a_inv_mid     = seg_e_rd.a_inv;
  assign d_mid         = seg_in_rd.d;
  assign z_q60_o       = seg_z_rd.z;
  assign e_inv_q60_o   = seg_z_rd.e_inv;
  assign flags_e_q60_o = seg_z_rd.flags_e;
  assign flags_a_q60_o = seg_z_rd.flags_a;
  assign hdr_q60_o     = seg_z_rd.hdr;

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

endmodule
