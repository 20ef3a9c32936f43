// Block path of a 4x4 inversion
module lgm_inv_block
  import lgm_pkg::*;
  import lgm_inv_pkg::*;
#(
    // Mantissa width and the width of the data carried beside the blocks
    parameter int unsigned W = InvW,
    parameter int unsigned SIDE_W = $bits(tone_hdr_t),
    // Set for the inversion path: the determinant floor, the cancelled-pivot test and the Z
    // block are built, and every block leaves whole. Clear for the condition estimate, whose
    // RAMs hold only the words it reads.
    parameter bit INVERSION = 1'b1
) (
    input  logic                          clk,
    input  logic                          rst_ni,
    input  logic                          pipe_en_i,
    input  logic        [ GenWords*W-1:0] b_i,
    input  logic signed [    ExpIntW-1:0] b_exp_i,
    input  logic        [HermWords*W-1:0] d_i,
    input  logic signed [    ExpIntW-1:0] d_exp_i,
    input  logic        [HermWords*W-1:0] a_norm_q2_i,
    input  logic signed [    ExpIntW-1:0] a_norm_exp_q2_i,
    input  logic        [     SIDE_W-1:0] side_q2_i,
    input  logic        [          W-1:0] recip_a_i,
    input  logic signed [    ExpIntW-1:0] recip_a_exp_i,
    input  logic        [HermWords*W-1:0] a_inv_i,
    input  logic signed [    ExpIntW-1:0] a_inv_exp_i,
    input  logic                          a_inv_zero_i,
    input  inv2_flags_t                   flags_a_i,
    output logic        [     SIDE_W-1:0] side_e_o,
    input  logic        [      Uf16W-1:0] floor_e_i,
    output logic        [HermWords*W-1:0] f_o,
    output logic signed [    ExpIntW-1:0] f_exp_o,
    output logic                          f_zero_o,
    output logic        [ GenWords*W-1:0] z_o,
    output logic signed [    ExpIntW-1:0] z_exp_o,
    output logic                          z_zero_o,
    output logic        [HermWords*W-1:0] e_inv_o,
    output logic signed [    ExpIntW-1:0] e_inv_exp_o,
    output logic                          e_inv_zero_o,
    output inv2_flags_t                   flags_e_o,
    output inv2_flags_t                   flags_a_o,
    output logic        [     SIDE_W-1:0] side_o
);

  localparam int unsigned ProdLat = prod_latency(W);
  localparam int unsigned ScaleLat = scale_latency(W);
  localparam int unsigned RecipLat = recip_latency(W);
  localparam int unsigned Inv2Lat = inv2_latency(W);
  localparam int unsigned SubLat = sub_latency(W);

  // Stage at which each block is ready, counted from the input of the unit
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

  // Blocks with their exponent and zero flag
  typedef struct packed {
    logic [HermWords*W-1:0]    mant;
    logic signed [ExpIntW-1:0] exponent;
    logic                      zero;
  } herm_t;

  typedef struct packed {
    logic [GenWords*W-1:0]     mant;
    logic signed [ExpIntW-1:0] exponent;
    logic                      zero;
  } gen_t;

  localparam int unsigned HermW = $bits(herm_t);
  localparam int unsigned GenW = $bits(gen_t);
  localparam int unsigned FlagsW = $bits(inv2_flags_t);

  // Widths of the delay line segments, named by the stage at which they enter their RAM. The
  // estimate leaves out the zero flags of B and X and the Z block, and keeps one flag of each
  // inverse.
  localparam int unsigned SegInW = INVERSION ? GenW + HermW + SIDE_W : GenW - 1 + HermW + SIDE_W;
  localparam int unsigned SegXW = INVERSION ? GenW + HermW + FlagsW + SIDE_W :
      GenW - 1 + HermW + 1 + SIDE_W;
  localparam int unsigned SegZW = INVERSION ? GenW + HermW + 2 * FlagsW + SIDE_W :
      HermWords * W + ExpIntW + 2 + SIDE_W;

  // Check the schedule
  if (RecipLat < ProdLat || TimeEi > TimeF || TimeAi > TimeV) begin : g_bad_order
    $error("lgm_inv_block: stage order differs from the schedule");
  end
  if (INVERSION && Inv2Lat < CancelLatency) begin : g_bad_cancel
    $error("lgm_inv_block: the cancelled pivot test is slower than the inverse of E");
  end
  if (TimeAi != TimeX || TimeEi != TimeZ || TimeZ - TimeE != TimeX - TimeIn
      || TimeF - TimeZ != TimeE - TimeX || TimeT < TimeX || TimeV < TimeZ) begin : g_bad_share
    $error("lgm_inv_block: the shared delay RAMs do not fit the schedule");
  end
  if (TimeT != sub_e_time(W) || TimeV != sub_f_time(W)) begin : g_bad_sub_time
    $error("lgm_inv_block: block difference stages differ from lgm_inv_pkg");
  end

  logic        [ SegInW-1:0] seg_in_wr;
  logic        [ SegInW-1:0] seg_in_rd;
  logic        [  SegXW-1:0] seg_x_wr;
  logic        [  SegXW-1:0] seg_x_rd;
  logic        [  SegXW-1:0] seg_e_rd;
  logic        [  SegZW-1:0] seg_z_wr;
  logic        [  SegZW-1:0] seg_z_rd;

  gen_t                      b_norm;
  herm_t                     d_norm;
  gen_t                      b_hp;
  herm_t                     d_mid;
  herm_t                     d_sub;
  logic        [ SIDE_W-1:0] side_x;
  gen_t                      x_adj;
  gen_t                      x_adj_scale;
  gen_t                      x_blk;
  gen_t                      x_kg;
  gen_t                      x_hp;
  herm_t                     a_inv_mid;
  herm_t                     a_inv_sub;
  inv2_flags_t               flags_a_z;
  logic        [ SIDE_W-1:0] side_z;
  herm_t                     t_blk;
  herm_t                     e_blk;
  logic        [  Uf16W-1:0] floor_e;
  logic        [      W-1:0] recip_e;
  logic signed [ExpIntW-1:0] recip_e_exp;
  herm_t                     e_inv;
  inv2_flags_t               flags_e;
  inv2_flags_t               flags_e_cut;
  logic                      cancel_ei;
  gen_t                      z_adj;
  gen_t                      z_adj_scale;
  gen_t                      z_blk;
  herm_t                     v_blk;

  // Zero flags that no later stage reads
  logic                      unused_zero;

  assign unused_zero = ^{b_hp.zero, x_adj_scale.zero, z_adj_scale.zero, e_blk.zero, x_kg.zero,
                         x_hp.zero};

  // Normalize blocks B and D
  lgm_inv_norm #(
      .N (GenWords),
      .WI(W),
      .FI(W - 1),
      .W (W)
  ) u_norm_b (
      .clk   (clk),
      .x_i   (b_i),
      .exp_i (b_exp_i),
      .y_o   (b_norm.mant),
      .exp_o (b_norm.exponent),
      .zero_o(b_norm.zero)
  );

  lgm_inv_norm #(
      .N (HermWords),
      .WI(W),
      .FI(W - 1),
      .W (W)
  ) u_norm_d (
      .clk   (clk),
      .x_i   (d_i),
      .exp_i (d_exp_i),
      .y_o   (d_norm.mant),
      .exp_o (d_norm.exponent),
      .zero_o(d_norm.zero)
  );

  // Form X = C adj(A) / det(A), so the cancellation in C adj(A) is exact
  lgm_inv_kg #(
      .W     (W),
      .NEGATE(1'b0)
  ) u_kg_x (
      .clk    (clk),
      .k_i    (b_norm.mant),
      .k_exp_i(b_norm.exponent),
      .g_i    (a_norm_q2_i),
      .g_exp_i(a_norm_exp_q2_i),
      .m_o    (x_adj.mant),
      .exp_o  (x_adj.exponent),
      .zero_o (x_adj.zero)
  );

  lgm_inv_delay #(
      .WIDTH(GenW),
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
      .recip_i    (recip_a_i),
      .recip_exp_i(recip_a_exp_i),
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

  if (INVERSION) begin : g_cancel
    logic        [DiagWords*W-1:0] d_diag_e;
    logic signed [    ExpIntW-1:0] d_exp_e;
    logic                          cancel;

    // Test the diagonal of E against that of D, because D - X B can cancel a pivot to the
    // rounding level while det(E) stays above the floor
    lgm_inv_delay #(
        .WIDTH(DiagWords * W + ExpIntW),
        .DEPTH(TimeE - TimeT)
    ) u_delay_d_diag (
        .clk(clk),
        .d_i({d_sub.mant[DiagWords*W-1:0], d_sub.exponent}),
        .q_o({d_diag_e, d_exp_e})
    );

    lgm_inv_cancel #(
        .W(W)
    ) u_cancel (
        .clk     (clk),
        .e_diag_i(e_blk.mant[DiagWords*W-1:0]),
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

    assign floor_e = floor_e_i;
  end else begin : g_no_cancel
    logic unused_floor;

    assign unused_floor = ^floor_e_i;
    assign cancel_ei = 1'b0;
    assign floor_e = '0;
  end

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
      .WIDTH(GenW),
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
      .d_o     (f_o),
      .exp_o   (f_exp_o),
      .zero_o  (f_zero_o)
  );

  // Pack the segments. The segment of X also carries A^-1 from TimeX to TimeE, and is written
  // again unchanged at TimeE to carry X and A^-1 on to TimeZ.
  if (INVERSION) begin : g_seg_full
    typedef struct packed {
      gen_t              b;
      herm_t             d;
      logic [SIDE_W-1:0] side;
    } seg_in_t;

    typedef struct packed {
      gen_t              x;
      herm_t             a_inv;
      inv2_flags_t       flags_a;
      logic [SIDE_W-1:0] side;
    } seg_x_t;

    typedef struct packed {
      gen_t              z;
      herm_t             e_inv;
      inv2_flags_t       flags_e;
      inv2_flags_t       flags_a;
      logic [SIDE_W-1:0] side;
    } seg_z_t;

    seg_in_t seg_in;
    seg_x_t  seg_x;
    seg_x_t  seg_e;
    seg_z_t  seg_z;

    // A^-1 and its flags, which the RAM carries on unchanged
    logic    unused_seg_x;

    assign unused_seg_x = ^{seg_x.a_inv, seg_x.flags_a};

    assign seg_in_wr = seg_in_t'{b: b_norm, d: d_norm, side: side_q2_i};
    assign seg_x_wr = seg_x_t'{
            x: x_blk,
            a_inv: '{mant: a_inv_i, exponent: a_inv_exp_i, zero: a_inv_zero_i},
            flags_a: flags_a_i,
            side: side_x
        };
    assign seg_z_wr = seg_z_t'{
            z: z_blk,
            e_inv: e_inv,
            flags_e: flags_e_cut,
            flags_a: flags_a_z,
            side: side_z
        };

    assign seg_in = seg_in_rd;
    assign seg_x = seg_x_rd;
    assign seg_e = seg_e_rd;
    assign seg_z = seg_z_rd;

    assign b_hp = seg_in.b;
    assign d_mid = seg_in.d;
    assign side_x = seg_in.side;
    assign x_kg = seg_x.x;
    assign side_e_o = seg_x.side;
    assign x_hp = seg_e.x;
    assign a_inv_mid = seg_e.a_inv;
    assign flags_a_z = seg_e.flags_a;
    assign side_z = seg_e.side;
    assign {z_o, z_exp_o, z_zero_o} = seg_z.z;
    assign {e_inv_o, e_inv_exp_o, e_inv_zero_o} = seg_z.e_inv;
    assign flags_e_o = seg_z.flags_e;
    assign flags_a_o = seg_z.flags_a;
    assign side_o = seg_z.side;
  end else begin : g_seg_diag
    typedef struct packed {
      logic [GenWords*W-1:0]     b;
      logic signed [ExpIntW-1:0] b_exp;
      herm_t                     d;
      logic [SIDE_W-1:0]         side;
    } seg_in_t;

    typedef struct packed {
      logic [GenWords*W-1:0]     x;
      logic signed [ExpIntW-1:0] x_exp;
      herm_t                     a_inv;
      logic                      a_invalid;
      logic [SIDE_W-1:0]         side;
    } seg_x_t;

    // Only the diagonal of E^-1 and the invalid flags are read
    typedef struct packed {
      logic [HermWords*W-1:0]    e_inv;
      logic signed [ExpIntW-1:0] e_inv_exp;
      logic                      e_invalid;
      logic                      a_invalid;
      logic [SIDE_W-1:0]         side;
    } seg_z_t;

    seg_in_t seg_in;
    seg_x_t  seg_x;
    seg_x_t  seg_e;
    seg_z_t  seg_z;

    // Flags and zero flags of the blocks the estimate does not read
    logic    unused_diag;

    assign unused_diag = ^{
      b_norm.zero,
      x_blk.zero,
      z_blk.zero,
      e_inv.zero,
      flags_a_i.floored,
      flags_a_i.sat,
      flags_e_cut.floored,
      flags_e_cut.sat,
      flags_a_z.floored,
      flags_a_z.sat,
      seg_x.a_inv,
      seg_x.a_invalid
    };

    assign seg_in_wr = seg_in_t'{
            b: b_norm.mant,
            b_exp: b_norm.exponent,
            d: d_norm,
            side: side_q2_i
        };
    assign seg_x_wr = seg_x_t'{
            x: x_blk.mant,
            x_exp: x_blk.exponent,
            a_inv: '{mant: a_inv_i, exponent: a_inv_exp_i, zero: a_inv_zero_i},
            a_invalid: flags_a_i.invalid,
            side: side_x
        };
    assign seg_z_wr = seg_z_t'{
            e_inv: e_inv.mant,
            e_inv_exp: e_inv.exponent,
            e_invalid: flags_e_cut.invalid,
            a_invalid: flags_a_z.invalid,
            side: side_z
        };

    assign seg_in = seg_in_rd;
    assign seg_x = seg_x_rd;
    assign seg_e = seg_e_rd;
    assign seg_z = seg_z_rd;

    assign b_hp = '{mant: seg_in.b, exponent: seg_in.b_exp, zero: 1'b0};
    assign d_mid = seg_in.d;
    assign side_x = seg_in.side;
    assign x_kg = '{mant: seg_x.x, exponent: seg_x.x_exp, zero: 1'b0};
    assign side_e_o = seg_x.side;
    assign x_hp = '{mant: seg_e.x, exponent: seg_e.x_exp, zero: 1'b0};
    assign a_inv_mid = seg_e.a_inv;
    assign flags_a_z = '{floored: 1'b0, invalid: seg_e.a_invalid, sat: 1'b0};
    assign side_z = seg_e.side;
    assign z_o = '0;
    assign z_exp_o = '0;
    assign z_zero_o = 1'b1;
    assign e_inv_o = seg_z.e_inv;
    assign e_inv_exp_o = seg_z.e_inv_exp;
    assign e_inv_zero_o = 1'b0;
    assign flags_e_o = '{floored: 1'b0, invalid: seg_z.e_invalid, sat: 1'b0};
    assign flags_a_o = '{floored: 1'b0, invalid: seg_z.a_invalid, sat: 1'b0};
    assign side_o = seg_z.side;
  end

  // Share two RAMs between the delay lines, one for the lines that run from TimeIn to TimeX
  // and from TimeE to TimeZ, one for those from TimeX to TimeE and from TimeZ to TimeF
  lgm_inv_delay_ram #(
      .WIDTH(SegInW + SegXW),
      .DEPTH(TimeX - TimeIn)
  ) u_delay_ram_long (
      .clk   (clk),
      .rst_ni(rst_ni),
      .en_i  (pipe_en_i),
      .d_i   ({seg_in_wr, seg_x_rd}),
      .q_o   ({seg_in_rd, seg_e_rd})
  );

  lgm_inv_delay_ram #(
      .WIDTH(SegXW + SegZW),
      .DEPTH(TimeE - TimeX)
  ) u_delay_ram_short (
      .clk   (clk),
      .rst_ni(rst_ni),
      .en_i  (pipe_en_i),
      .d_i   ({seg_x_wr, seg_z_wr}),
      .q_o   ({seg_x_rd, seg_z_rd})
  );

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
