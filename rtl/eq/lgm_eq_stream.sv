// Equalizer stream lane
module lgm_eq_stream
  import lgm_pkg::*;
  import lgm_back_pkg::*;
  import lgm_eq_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8
) (
    input  logic                                   clk,
    input  logic        [LastStage-1:WhiteStage-1] stage_valid_i,
    input  cplxw_t      [          NUM_CHAINS-1:0] weight_i,
    input  gain_t                                  gain_i,
    input  logic        [               SinrW-1:0] sinr_i,
    input  derate_t                                derate_i,
    input  chain_val_t  [          NUM_CHAINS-1:0] white_re_q8_i,
    input  chain_val_t  [          NUM_CHAINS-1:0] white_im_q8_i,
    input  logic signed [                ExpW-1:0] exponent_q14_i,
    input  logic                                   zero_i,
    output xhat_t                                  x_hat_q19_o,
    output logic        [               SinrW-1:0] sinr_q19_o,
    output logic                                   term_clip_o,
    output logic        [         StreamClipW-1:0] clip_o
);

  localparam int unsigned TreeStage = MacStage + $clog2(NUM_CHAINS);
  localparam int unsigned ShiftSumW = ExpW + 2;
  localparam int unsigned DerateStage = WhiteStage + 2;
  localparam int unsigned SinrManW = SinrFracW + 1;
  localparam int unsigned DerateProdW = SinrManW + PacketDerateW - 1;
  localparam int unsigned DerateLenW = $clog2(DerateProdW + 1);

  // Halves of the sums
  typedef struct packed {
    logic signed [SumHiW-1:0] hi_re;
    logic signed [SumHiW-1:0] hi_im;
    logic signed [SumLoW-1:0] lo_re;
    logic signed [SumLoW-1:0] lo_im;
  } tree_sums_t;

  // Clip the scaled product to a width at which the rounded result still saturates
  function automatic logic signed [XhatClipW-1:0] clip_scaled(
      input logic signed [ScaledW-1:0] value, output logic clipped);
    clipped = 1'b1;
    if (value > ScaledW'(2 ** (XhatClipW - 1) - 1)) return XhatClipW'(2 ** (XhatClipW - 1) - 1);
    if (value < -ScaledW'(2 ** (XhatClipW - 1))) return XhatClipW'(-(2 ** (XhatClipW - 1)));
    clipped = 1'b0;
    return value[XhatClipW-1:0];
  endfunction

  // Round off the last fraction bit and clip to Q12
  function automatic logic signed [XhatW-1:0] round_clip_xhat(
      input logic signed [XhatClipW-1:0] value, output logic clipped);
    logic signed [XhatClipW-1:0] rounded;
    rounded = (value >>> 1) + XhatClipW'($signed({1'b0, value[0]}));
    clipped = 1'b1;
    if (rounded > XhatClipW'(2 ** (XhatW - 1) - 1)) return XhatW'(2 ** (XhatW - 1) - 1);
    if (rounded < -XhatClipW'(2 ** (XhatW - 1))) return XhatW'(-(2 ** (XhatW - 1)));
    clipped = 1'b0;
    return rounded[XhatW-1:0];
  endfunction

  gain_t        [SumStage-1:WhiteStage]            gain_q;
  logic         [ LastStage:WhiteStage][SinrW-1:0] sinr_q;
  logic         [ NUM_CHAINS*TermW-1:0]            terms_re;
  logic         [ NUM_CHAINS*TermW-1:0]            terms_im;
  logic         [     2*NUM_CHAINS-1:0]            term_clip;
  logic signed  [             AccW-1:0]            acc_re_q14;
  logic signed  [             AccW-1:0]            acc_im_q14;
  stream_clip_t                                    clip;

  // Derate the SINR code
  function automatic logic [SinrW-1:0] derate_code(input logic [SinrExpW-1:0] code_exponent,
                                                   input logic [DerateProdW-1:0] product);
    logic        [DerateLenW-1:0] length;
    logic        [ SinrFracW-1:0] fraction;
    logic signed [  SinrExpW+1:0] exponent;
    length = '0;
    for (int b = 0; b < DerateProdW; b++) begin
      if (product[b]) length = DerateLenW'(b + 1);
    end
    fraction = SinrFracW'(product >> (length - DerateLenW'(SinrManW)));
    exponent = (SinrExpW + 2)'(code_exponent) + (SinrExpW + 2)'(length)
        - (SinrExpW + 2)'(DerateProdW);
    if (product == '0 || exponent <= 0) return '0;
    return {exponent[SinrExpW-1:0], fraction};
  endfunction

  // Build M and t from the c code
  function automatic gain_scale_t gain_scale(input gain_t gain);
    logic        [  GainFracW:0] mantissa;
    logic        [GainLiftW-1:0] lifted;
    gain_scale_t                 scale;
    mantissa        = {1'b1, gain.fraction};
    lifted          = GainLiftW'(mantissa) << gain.exponent[GainTopW-1:0];
    scale.row_shift = gain.row_shift;
    scale.exponent  = '0;
    if (gain.exponent == '0) begin
      scale.factor = '0;
    end else if (gain.exponent < GainExpW'(GainTopExp)) begin
      scale.factor = {1'b1, GainFactorFracW'(lifted >> GainCut)};
    end else begin
      scale.exponent = GainTopW'(gain.exponent - GainExpW'(GainTopExp));
      scale.factor = (GainFactorW'(mantissa) << (GainFactorFracW - GainFracW - 1))
          + ((GainFactorW'(1) << GainFactorFracW) >> scale.exponent);
    end
    return scale;
  endfunction

  // Carry the gain and SINR to their stages
  derate_t                   derate_q8;
  logic    [DerateProdW-1:0] derate_prod_q9;
  logic                      derate_keep_q9;

  always_ff @(posedge clk) begin
    if (stage_valid_i[WhiteStage-1]) begin
      gain_q[WhiteStage] <= gain_i;
      sinr_q[WhiteStage] <= sinr_i;
      derate_q8          <= derate_i;
    end
  end

  // Scale the SINR mantissa by the derate
  logic [SinrExpW-1:0] sinr_exponent_q8;
  logic [SinrManW-1:0] sinr_mantissa_q8;

  assign sinr_exponent_q8 = sinr_q[WhiteStage][SinrW-1:SinrFracW];
  assign sinr_mantissa_q8 = {1'b1, sinr_q[WhiteStage][SinrFracW-1:0]};

  always_ff @(posedge clk) begin
    if (stage_valid_i[WhiteStage]) begin
      derate_keep_q9 <= derate_q8 == PacketDerateOne || sinr_exponent_q8 == '0;
      derate_prod_q9 <= DerateProdW'(sinr_mantissa_q8) * DerateProdW'(derate_q8);
    end
  end

  for (genvar s = WhiteStage + 1; s <= LastStage; s++) begin : g_word_delay
    always_ff @(posedge clk) begin
      if (stage_valid_i[s-1]) begin
        if (s == DerateStage && !derate_keep_q9)
          sinr_q[s] <= derate_code(sinr_q[s-1][SinrW-1:SinrFracW], derate_prod_q9);
        else sinr_q[s] <= sinr_q[s-1];
      end
    end
    if (s < SumStage) begin : g_gain
      always_ff @(posedge clk) begin
        if (stage_valid_i[s-1]) gain_q[s] <= gain_q[s-1];
      end
    end
  end

  assign sinr_q19_o = sinr_q[LastStage];

  // Multiply each whitened sample by its weight
  for (genvar r = 0; r < NUM_CHAINS; r++) begin : g_mac
    logic signed [MacProdW-1:0] mac_re_q10;
    logic signed [MacProdW-1:0] mac_im_q10;
    cplxw_t                     weight_q8;

    always_ff @(posedge clk) begin
      if (stage_valid_i[WhiteStage-1]) weight_q8 <= weight_i[r];
    end

    lgm_cmul #(
        .AW    (WeightReadW),
        .BW    (ChainW),
        .STAGES(MulStages),
        .CONJ_B(1'b0)
    ) u_mac_mul (
        .clk   (clk),
        .a_re_i({weight_q8.i[WeightW-1], weight_q8.i}),
        .a_im_i({weight_q8.q[WeightW-1], weight_q8.q}),
        .b_re_i(white_re_q8_i[r]),
        .b_im_i(white_im_q8_i[r]),
        .p_re_o(mac_re_q10),
        .p_im_o(mac_im_q10)
    );

    // Clip each product part to the tree input width
    always_comb begin
      term_clip[2*r] = 1'b0;
      term_clip[2*r+1] = 1'b0;
      terms_re[TermW*r+:TermW] = TermW'(mac_re_q10);
      terms_im[TermW*r+:TermW] = TermW'(mac_im_q10);
      if (mac_re_q10 > MacProdW'(2 ** (TermW - 1) - 1)) begin
        terms_re[TermW*r+:TermW] = TermW'(2 ** (TermW - 1) - 1);
        term_clip[2*r] = stage_valid_i[MacStage];
      end
      if (mac_im_q10 > MacProdW'(2 ** (TermW - 1) - 1)) begin
        terms_im[TermW*r+:TermW] = TermW'(2 ** (TermW - 1) - 1);
        term_clip[2*r+1] = stage_valid_i[MacStage];
      end
    end
  end

  assign term_clip_o = |term_clip;

  // Sum the low and high halves of the products in separate trees
  // Splitting the terms keeps every tree add within 20 bits at 8 chains. The halves are
  // joined in one more stage, where only the high half takes a carry.
  logic       [NUM_CHAINS*(TermLoW+1)-1:0] terms_lo_re;
  logic       [NUM_CHAINS*(TermLoW+1)-1:0] terms_lo_im;
  logic       [    NUM_CHAINS*TermHiW-1:0] terms_hi_re;
  logic       [    NUM_CHAINS*TermHiW-1:0] terms_hi_im;
  tree_sums_t                              tree_sums;
  tree_sums_t                              sums_q13;

  for (genvar r = 0; r < NUM_CHAINS; r++) begin : g_split
    assign terms_lo_re[(TermLoW+1)*r+:TermLoW+1] = {1'b0, terms_re[TermW*r+:TermLoW]};
    assign terms_lo_im[(TermLoW+1)*r+:TermLoW+1] = {1'b0, terms_im[TermW*r+:TermLoW]};
    assign terms_hi_re[TermHiW*r+:TermHiW] = terms_re[TermW*r+TermLoW+:TermHiW];
    assign terms_hi_im[TermHiW*r+:TermHiW] = terms_im[TermW*r+TermLoW+:TermHiW];
  end

  lgm_add_tree #(
      .N (NUM_CHAINS),
      .IW(TermLoW + 1),
      .OW(SumLoW)
  ) u_sum_lo_re (
      .clk  (clk),
      .in_i (terms_lo_re),
      .sum_o(tree_sums.lo_re)
  );

  lgm_add_tree #(
      .N (NUM_CHAINS),
      .IW(TermLoW + 1),
      .OW(SumLoW)
  ) u_sum_lo_im (
      .clk  (clk),
      .in_i (terms_lo_im),
      .sum_o(tree_sums.lo_im)
  );

  lgm_add_tree #(
      .N (NUM_CHAINS),
      .IW(TermHiW),
      .OW(SumHiW)
  ) u_sum_hi_re (
      .clk  (clk),
      .in_i (terms_hi_re),
      .sum_o(tree_sums.hi_re)
  );

  lgm_add_tree #(
      .N (NUM_CHAINS),
      .IW(TermHiW),
      .OW(SumHiW)
  ) u_sum_hi_im (
      .clk  (clk),
      .in_i (terms_hi_im),
      .sum_o(tree_sums.hi_im)
  );

  // Align the sums of a shallower tree
  if (TreeStage == SumStage - 1) begin : g_full_tree
    assign sums_q13 = tree_sums;
  end else begin : g_sum_delay
    tree_sums_t [SumStage-1:TreeStage+1] delay_q;

    always_ff @(posedge clk) begin
      if (stage_valid_i[TreeStage]) delay_q[TreeStage+1] <= tree_sums;
    end

    for (genvar s = TreeStage + 2; s <= SumStage - 1; s++) begin : g_stage
      always_ff @(posedge clk) begin
        if (stage_valid_i[s-1]) delay_q[s] <= delay_q[s-1];
      end
    end

    assign sums_q13 = delay_q[SumStage-1];
  end

  // Join the halves
  always_ff @(posedge clk) begin
    if (stage_valid_i[SumStage-1]) begin
      acc_re_q14 <= {
        sums_q13.hi_re + SumHiW'(sums_q13.lo_re[SumLoW-1:TermLoW]), sums_q13.lo_re[TermLoW-1:0]
      };
      acc_im_q14 <= {
        sums_q13.hi_im + SumHiW'(sums_q13.lo_im[SumLoW-1:TermLoW]), sums_q13.lo_im[TermLoW-1:0]
      };
    end
  end

  // Register the scaling of the stream beside its sum
  gain_scale_t scale_q14;

  always_ff @(posedge clk) begin
    if (stage_valid_i[SumStage-1]) scale_q14 <= gain_scale(gain_q[SumStage-1]);
  end

  // Multiply by M in two stages
  // The low part of acc is unsigned, so the join is one 35-bit add with a 17-bit operand.
  // A zero c exponent gives M = 0, so x = 0 without a clip.
  logic signed [  ShiftSumW-1:0] shift_sum;
  logic signed [     AccHiW-1:0] acc_hi_re;
  logic signed [     AccHiW-1:0] acc_hi_im;
  logic signed [  GainFactorW:0] gain_factor;
  logic        [GainLoProdW-1:0] gain_lo_re_q15;
  logic        [GainLoProdW-1:0] gain_lo_im_q15;
  logic signed [GainHiProdW-1:0] gain_hi_re_q15;
  logic signed [GainHiProdW-1:0] gain_hi_im_q15;
  logic        [     ShiftW-1:0] shift_q15;
  logic signed [  GainProdW-1:0] product_re_q16;
  logic signed [  GainProdW-1:0] product_im_q16;
  logic        [     ShiftW-1:0] shift_q16;
  logic signed [  XhatClipW-1:0] scaled_re;
  logic signed [  XhatClipW-1:0] scaled_im;
  logic signed [  XhatClipW-1:0] scaled_re_q17;
  logic signed [  XhatClipW-1:0] scaled_im_q17;
  logic signed [      XhatW-1:0] x_re;
  logic signed [      XhatW-1:0] x_im;
  logic signed [      XhatW-1:0] x_re_q18;
  logic signed [      XhatW-1:0] x_im_q18;

  assign gain_factor = {1'b0, scale_q14.factor};
  assign acc_hi_re = acc_re_q14[AccW-1:AccLoW];
  assign acc_hi_im = acc_im_q14[AccW-1:AccLoW];

  // Form the right shift of the product placed XhatClipW bits up, 49 - E - t + delta
  // The shift is clamped to 0 to ScaledW. A shift of 0 clips every nonzero product and a
  // shift of ScaledW leaves 0 or -1 before the rounding, so the clamp changes no result.
  assign shift_sum = ShiftSumW'(XhatClipW - 1 + ScaleOffset) - ShiftSumW'(exponent_q14_i)
      - ShiftSumW'(scale_q14.exponent) + ShiftSumW'(scale_q14.row_shift);

  always_ff @(posedge clk) begin
    if (stage_valid_i[SumStage]) begin
      gain_lo_re_q15 <= GainLoProdW'(acc_re_q14[AccLoW-1:0]) * GainLoProdW'(scale_q14.factor);
      gain_lo_im_q15 <= GainLoProdW'(acc_im_q14[AccLoW-1:0]) * GainLoProdW'(scale_q14.factor);
      gain_hi_re_q15 <= GainHiProdW'(acc_hi_re) * GainHiProdW'(gain_factor);
      gain_hi_im_q15 <= GainHiProdW'(acc_hi_im) * GainHiProdW'(gain_factor);
      if (shift_sum < 0) shift_q15 <= '0;
      else if (shift_sum > $signed(ShiftSumW'(ScaledW))) shift_q15 <= ShiftW'(ScaledW);
      else shift_q15 <= shift_sum[ShiftW-1:0];
    end
  end

  // Join the partial products
  always_ff @(posedge clk) begin
    if (stage_valid_i[GainStage]) begin
      product_re_q16 <= {
        gain_hi_re_q15 + GainHiProdW'(gain_lo_re_q15[GainLoProdW-1:AccLoW]),
        gain_lo_re_q15[AccLoW-1:0]
      };
      product_im_q16 <= {
        gain_hi_im_q15 + GainHiProdW'(gain_lo_im_q15[GainLoProdW-1:AccLoW]),
        gain_lo_im_q15[AccLoW-1:0]
      };
      shift_q16 <= shift_q15;
    end
  end

  // Scale the product, keeping one fraction bit for the rounding
  always_comb begin
    logic [1:0] clipped;
    scaled_re  = clip_scaled($signed({product_re_q16, XhatClipW'(0)}) >>> shift_q16, clipped[0]);
    scaled_im  = clip_scaled($signed({product_im_q16, XhatClipW'(0)}) >>> shift_q16, clipped[1]);
    clip.scale = stage_valid_i[ProductStage] ? clipped : 2'b00;
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[ProductStage]) begin
      scaled_re_q17 <= scaled_re;
      scaled_im_q17 <= scaled_im;
    end
  end

  // Round to Q12
  always_comb begin
    logic [1:0] clipped;
    x_re = round_clip_xhat(scaled_re_q17, clipped[0]);
    x_im = round_clip_xhat(scaled_im_q17, clipped[1]);
    clip.xhat = stage_valid_i[ScaleStage] ? clipped : 2'b00;
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[ScaleStage]) begin
      x_re_q18 <= x_re;
      x_im_q18 <= x_im;
    end
  end

  assign clip_o = clip;

  // Zero an erased tone or unused stream
  always_ff @(posedge clk) begin
    if (stage_valid_i[RoundStage]) begin
      if (zero_i) begin
        x_hat_q19_o <= '0;
      end else begin
        x_hat_q19_o.i <= x_re_q18;
        x_hat_q19_o.q <= x_im_q18;
      end
    end
  end

endmodule
