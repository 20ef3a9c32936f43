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
    input  logic        [               GainW-1:0] gain_i,
    input  logic        [               SinrW-1:0] sinr_i,
    input  derate_t                                derate_i,
    input  chain_val_t  [          NUM_CHAINS-1:0] white_re_q8_i,
    input  chain_val_t  [          NUM_CHAINS-1:0] white_im_q8_i,
    input  logic signed [                  ExpW:0] exp_shift_q14_i,
    input  logic                                   zero_i,
    output xhat_t                                  x_hat_q19_o,
    output logic        [               SinrW-1:0] sinr_q19_o,
    output logic                                   term_clip_o,
    output logic        [         StreamClipW-1:0] clip_o
);

  localparam int unsigned TreeStage = MacStage + $clog2(NUM_CHAINS);
  localparam int unsigned GainShiftW = 7;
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

  // Clip a prescaled value to W bits and report the clip
  function automatic logic signed [63:0] clip_wide(input logic signed [63:0] value,
                                                   input int unsigned width, output logic clipped);
    logic signed [63:0] limit;
    logic signed [63:0] result;
    limit   = 64'sd1 <<< (width - 1);
    clipped = 1'b1;
    if (value > limit - 1) begin
      result = limit - 1;
    end else if (value < -limit) begin
      result = -limit;
    end else begin
      result  = value;
      clipped = 1'b0;
    end
    return result;
  endfunction

  // Scale by 2^(shift + 1), clipped to a width at which the halved result still saturates
  function automatic logic signed [ExpClipW-1:0] exp_prescale(
      input logic signed [AccW-1:0] value, input logic signed [ExpW:0] shift, output logic clipped);
    logic signed [63:0] wide;
    int amount;
    amount = int'(shift);
    if (amount >= int'(ExpClipW)) wide = 64'(value) <<< ExpClipW;
    else if (amount >= 0) wide = 64'(value) <<< (amount + 1);
    else if (amount < -int'(AccW + 1)) wide = 64'(value) >>> AccW;
    else wide = 64'(value) >>> (-amount - 1);
    return ExpClipW'(clip_wide(wide, ExpClipW, clipped));
  endfunction

  function automatic logic signed [GainClipW-1:0] gain_prescale(
      input logic signed [GainProdW-1:0] value, input logic signed [GainShiftW-1:0] shift,
      output logic clipped);
    logic signed [63:0] wide;
    int amount;
    amount = int'(shift);
    if (amount >= 0) wide = 64'(value) <<< (amount + 1);
    else wide = 64'(value) >>> (-amount - 1);
    return GainClipW'(clip_wide(wide, GainClipW, clipped));
  endfunction

  // Halve with rounding and clip
  function automatic logic signed [SymW-1:0] halve_clip_sym(input logic signed [ExpClipW-1:0] value,
                                                            output logic clipped);
    logic signed [ExpClipW-1:0] rounded;
    rounded = (value >>> 1) + ExpClipW'($signed({1'b0, value[0]}));
    return SymW'(clip_wide(64'(rounded), SymW, clipped));
  endfunction

  function automatic logic signed [XhatW-1:0] halve_clip_xhat(
      input logic signed [GainClipW-1:0] value, output logic clipped);
    logic signed [GainClipW-1:0] rounded;
    rounded = (value >>> 1) + GainClipW'($signed({1'b0, value[0]}));
    return XhatW'(clip_wide(64'(rounded), XhatW, clipped));
  endfunction

  logic         [GainStage-1:WhiteStage][GainW-1:0] gain_q;
  logic         [  LastStage:WhiteStage][SinrW-1:0] sinr_q;
  logic         [  NUM_CHAINS*TermW-1:0]            terms_re;
  logic         [  NUM_CHAINS*TermW-1:0]            terms_im;
  logic         [      2*NUM_CHAINS-1:0]            term_clip;
  logic signed  [              AccW-1:0]            acc_re_q14;
  logic signed  [              AccW-1:0]            acc_im_q14;
  logic signed  [          ExpClipW-1:0]            exp_re;
  logic signed  [          ExpClipW-1:0]            exp_im;
  logic signed  [          ExpClipW-1:0]            exp_re_q15;
  logic signed  [          ExpClipW-1:0]            exp_im_q15;
  logic signed  [              SymW-1:0]            sym_re;
  logic signed  [              SymW-1:0]            sym_im;
  logic signed  [              SymW-1:0]            sym_re_q16;
  logic signed  [              SymW-1:0]            sym_im_q16;
  logic signed  [         GainProdW-1:0]            gain_re_q17;
  logic signed  [         GainProdW-1:0]            gain_im_q17;
  logic signed  [        GainShiftW-1:0]            gain_shift_q17;
  logic signed  [         GainClipW-1:0]            gained_re;
  logic signed  [         GainClipW-1:0]            gained_im;
  logic signed  [         GainClipW-1:0]            gained_re_q18;
  logic signed  [         GainClipW-1:0]            gained_im_q18;
  logic signed  [             XhatW-1:0]            x_re;
  logic signed  [             XhatW-1:0]            x_im;
  logic         [             GainW-1:0]            gain;
  stream_clip_t                                     clip;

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
    if (s <= GainStage - 1) begin : g_gain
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

  // Apply the tone exponent
  always_comb begin
    logic [1:0] clipped;
    exp_re = exp_prescale(acc_re_q14, exp_shift_q14_i, clipped[0]);
    exp_im = exp_prescale(acc_im_q14, exp_shift_q14_i, clipped[1]);
    clip.exponent = stage_valid_i[ExpStage-1] ? clipped : 2'b00;
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[ExpStage-1]) begin
      exp_re_q15 <= exp_re;
      exp_im_q15 <= exp_im;
    end
  end

  // Halve the symbol
  always_comb begin
    logic [1:0] clipped;
    sym_re = halve_clip_sym(exp_re_q15, clipped[0]);
    sym_im = halve_clip_sym(exp_im_q15, clipped[1]);
    clip.halve = stage_valid_i[ExpStage] ? clipped : 2'b00;
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[ExpStage]) begin
      sym_re_q16 <= sym_re;
      sym_im_q16 <= sym_im;
    end
  end

  // Multiply by the gain mantissa
  assign gain = gain_q[GainStage-1];

  always_ff @(posedge clk) begin
    if (stage_valid_i[GainStage-1]) begin
      if (gain[GainW-1:GainFracW] == '0) begin
        gain_re_q17 <= '0;
        gain_im_q17 <= '0;
      end else begin
        gain_re_q17 <= GainProdW'(sym_re_q16 * $signed({2'b01, gain[GainFracW-1:0]}));
        gain_im_q17 <= GainProdW'(sym_im_q16 * $signed({2'b01, gain[GainFracW-1:0]}));
      end
      gain_shift_q17 <= GainShiftW'(gain[GainW-1:GainFracW]) - GainShiftW'(GainOffset);
    end
  end

  // Apply the gain exponent
  always_comb begin
    logic [1:0] clipped;
    gained_re = gain_prescale(gain_re_q17, gain_shift_q17, clipped[0]);
    gained_im = gain_prescale(gain_im_q17, gain_shift_q17, clipped[1]);
    clip.gain = stage_valid_i[GainStage] ? clipped : 2'b00;
  end

  always_ff @(posedge clk) begin
    if (stage_valid_i[GainStage]) begin
      gained_re_q18 <= gained_re;
      gained_im_q18 <= gained_im;
    end
  end

  // Round to Q12
  always_comb begin
    logic [1:0] clipped;
    x_re = halve_clip_xhat(gained_re_q18, clipped[0]);
    x_im = halve_clip_xhat(gained_im_q18, clipped[1]);
    clip.xhat = stage_valid_i[LastStage-1] ? clipped : 2'b00;
  end

  assign clip_o = clip;

  // Zero an erased tone or unused stream
  always_ff @(posedge clk) begin
    if (stage_valid_i[LastStage-1]) begin
      if (zero_i) begin
        x_hat_q19_o <= '0;
      end else begin
        x_hat_q19_o.i <= x_re;
        x_hat_q19_o.q <= x_im;
      end
    end
  end

endmodule
