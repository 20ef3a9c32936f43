// MMSE equalizer
module lgm_eq
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_CHAINS  = 8,
    parameter int unsigned NUM_STREAMS = 4
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input cfg_t [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
    input logic seq_eq_valid_i,
    input eq_job_t seq_eq_job_i,
    output logic eq_wbuf_rd_valid_o,
    output logic [0:0] eq_wbuf_rd_bank_o,
    output logic [ToneW-1:0] eq_wbuf_rd_addr_o,
    input logic [WordW-1:0] wbuf_eq_rd_data_i,
    input logic wbuf_eq_rd_invalid_i,
    input bank_tag_t [NumBanks-1:0] wbuf_eq_tag_i,
    output logic eq_demap_valid_o,
    output lgm_back_pkg::eq_demap_t eq_demap_tone_o,
    output events_t eq_events_o
);

  import lgm_back_pkg::*;

  // Datapath widths
  localparam int unsigned RotW = 18;
  localparam int unsigned RotProdW = 2 * SampleW;
  localparam int unsigned RotCut = 14;
  localparam int unsigned RotLowW = RotCut + 2;
  localparam int unsigned RotHighW = RotProdW - RotCut + 1;
  localparam int unsigned ChainW = 18;
  localparam int unsigned ChainProdW = SampleW + RotW + 1;
  localparam int unsigned RoundW = ChainProdW - 13;
  localparam int unsigned ScaleProdW = ChainW + ScaleW + 1;
  localparam int unsigned ScaleLoW = ScaleW / 2;
  localparam int unsigned ScaleHiW = ScaleW - ScaleLoW;
  localparam int unsigned ScalePartW = ChainW + ScaleHiW + 1;
  localparam int unsigned WeightReadW = WeightW + 1;
  localparam int unsigned MacProdW = WeightReadW + ChainW + 1;
  localparam int unsigned TermW = 32;
  localparam int unsigned AccW = TermW + 3;
  localparam int unsigned TermLoW = TermW / 2;
  localparam int unsigned TermHiW = TermW - TermLoW;
  localparam int unsigned TreeLevels = $clog2(MaxChains);
  localparam int unsigned SumLoW = TermLoW + 1 + TreeLevels;
  localparam int unsigned SumHiW = TermHiW + TreeLevels;
  localparam int unsigned SymW = 24;
  localparam int unsigned GainProdW = SymW + 8;
  localparam int unsigned ExpClipW = SymW + 2;
  localparam int unsigned GainClipW = XhatW + 2;

  // Pipeline stages
  localparam int unsigned MulStages = 3;
  localparam int unsigned LastStage = EqLatency;
  localparam int unsigned RotStage = 4;
  localparam int unsigned ChainStage = RotStage + MulStages + 1;
  localparam int unsigned WhiteStage = ChainStage + 3;
  localparam int unsigned MacStage = WhiteStage + MulStages;
  localparam int unsigned TreeStage = MacStage + $clog2(NUM_CHAINS);
  localparam int unsigned SumStage = MacStage + TreeLevels + 1;
  localparam int unsigned ExpStage = SumStage + 1;
  localparam int unsigned GainStage = ExpStage + 2;

  // Exponent offsets of the symbol and gain shifts
  localparam int ExpOffset = 8;
  localparam int GainOffset = 26;

  if (NUM_CHAINS < 1 || NUM_CHAINS > MaxChains) begin : g_bad_chains
    $error("lgm_eq: NUM_CHAINS out of range");
  end
  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : g_bad_streams
    $error("lgm_eq: NUM_STREAMS out of range");
  end
  if (EqReadStage + WbufRdLat + 1 != WhiteStage) begin : g_bad_read_stage
    $error("lgm_eq: weight read does not meet the whitened samples");
  end
  if (GainStage + 2 != LastStage) begin : g_bad_latency
    $error("lgm_eq: stage count differs from EqLatency");
  end

  typedef struct packed {
    logic               sat;
    logic               last;
    logic               sinr_first;
    logic               ru_last;
    logic               pkt_last_ru;
    logic [3:0]         reason;
    logic [CtxW-1:0]    ctx;
    logic [0:0]         bank;
    logic [RuW-1:0]     ru;
    logic [2:0]         nstreams;
    logic [3:0]         bits_m1;
    logic [TagW-1:0]    tag;
    logic [SymbolW-1:0] symbol;
    logic [ToneW-1:0]   tone;
  } tone_info_t;

  typedef logic signed [ChainW-1:0] chain_val_t;

  // Halves of a stream's sums
  typedef struct packed {
    logic signed [SumHiW-1:0] hi_re;
    logic signed [SumHiW-1:0] hi_im;
    logic signed [SumLoW-1:0] lo_re;
    logic signed [SumLoW-1:0] lo_im;
  } tree_sums_t;

  // Clip a rounded value to the chain width
  function automatic chain_val_t clip_chain(input logic signed [RoundW-1:0] rounded,
                                            output logic clipped);
    chain_val_t result;
    clipped = 1'b1;
    if (rounded > RoundW'(2 ** (ChainW - 1) - 1)) begin
      result = chain_val_t'(2 ** (ChainW - 1) - 1);
    end else if (rounded < -RoundW'(2 ** (ChainW - 1))) begin
      result = chain_val_t'(-(2 ** (ChainW - 1)));
    end else begin
      result  = rounded[ChainW-1:0];
      clipped = 1'b0;
    end
    return result;
  endfunction

  // Round half up by 14 or 15 bits and clip to the chain width
  // Adding the last dropped bit to the shifted value keeps the add at RoundW bits.
  function automatic chain_val_t round_clip_chain(input logic signed [ChainProdW-1:0] value,
                                                  input int unsigned shift, output logic clipped);
    logic signed [RoundW-1:0] rounded;
    rounded = RoundW'(value >>> shift) + RoundW'($signed({1'b0, value[shift-1]}));
    return clip_chain(rounded, clipped);
  endfunction

  // Round a product split at RotCut by its halves and clip it to the chain width
  // The low half gives the carry into the high half and the rounding bit, so the add is no
  // wider than the high half.
  function automatic chain_val_t round_clip_split(input logic signed [RotHighW-1:0] high,
                                                  input logic signed [RotLowW-1:0] low,
                                                  output logic clipped);
    logic signed [2:0] carry;
    logic signed [RoundW-1:0] rounded;
    carry   = 3'(low >>> RotCut) + 3'({1'b0, low[RotCut-1]});
    rounded = RoundW'(high) + RoundW'(carry);
    return clip_chain(rounded, clipped);
  endfunction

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
      input logic signed [GainProdW-1:0] value, input logic signed [6:0] shift,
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

  // Advance the stage valids and the tone information
  logic       [LastStage:1] valid_q;
  tone_info_t [LastStage:1] info_q;
  logic       [        3:0] merged_reason_q11;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (soft_reset_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LastStage-1:1], seq_eq_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    if (seq_eq_valid_i) begin
      info_q[1] <= '{
          sat: 1'b0,
          last: seq_eq_job_i.last,
          sinr_first: seq_eq_job_i.sinr_first,
          ru_last: seq_eq_job_i.ru_last,
          pkt_last_ru: seq_eq_job_i.pkt_last_ru,
          reason: seq_eq_job_i.reason,
          ctx: seq_eq_job_i.ctx,
          bank: seq_eq_job_i.bank,
          ru: seq_eq_job_i.ru,
          nstreams: seq_eq_job_i.nstreams,
          bits_m1: seq_eq_job_i.bits_m1,
          tag: seq_eq_job_i.tag,
          symbol: seq_eq_job_i.symbol,
          tone: seq_eq_job_i.tone
      };
    end
  end

  // Carry the tone information, merging the word's reason and every clip on the way
  logic [LastStage:1] stage_clip;

  for (genvar s = 2; s <= LastStage; s++) begin : g_info
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        info_q[s]     <= info_q[s-1];
        info_q[s].sat <= info_q[s-1].sat || stage_clip[s-1];
        if (s == WhiteStage + 1) info_q[s].reason <= merged_reason_q11;
      end
    end
  end

  // Form the rotation factor, phase times correction
  cplx16_t                    phase_q1;
  cplx16_t                    corr_q1;
  logic signed [RotProdW-1:0] rot_rr_q2;
  logic signed [RotProdW-1:0] rot_ii_q2;
  logic signed [RotProdW-1:0] rot_ri_q2;
  logic signed [RotProdW-1:0] rot_ir_q2;
  logic signed [ RotLowW-1:0] rot_low_re_q3;
  logic signed [ RotLowW-1:0] rot_low_im_q3;
  logic signed [RotHighW-1:0] rot_high_re_q3;
  logic signed [RotHighW-1:0] rot_high_im_q3;
  chain_val_t                 rot_re_q4;
  chain_val_t                 rot_im_q4;
  chain_val_t                 rot_re;
  chain_val_t                 rot_im;
  logic        [         1:0] rot_clip;

  always_ff @(posedge clk) begin
    if (seq_eq_valid_i) begin
      phase_q1 <= seq_eq_job_i.phase;
      corr_q1  <= seq_eq_job_i.corr;
    end
  end

  // Form the four real products
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      rot_rr_q2 <= phase_q1.i * corr_q1.i;
      rot_ii_q2 <= phase_q1.q * corr_q1.q;
      rot_ri_q2 <= phase_q1.i * corr_q1.q;
      rot_ir_q2 <= phase_q1.q * corr_q1.i;
    end
  end

  // Add the products in halves split at the rounding point
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      rot_low_re_q3  <= RotLowW'(rot_rr_q2[RotCut-1:0]) - RotLowW'(rot_ii_q2[RotCut-1:0]);
      rot_low_im_q3  <= RotLowW'(rot_ir_q2[RotCut-1:0]) + RotLowW'(rot_ri_q2[RotCut-1:0]);
      rot_high_re_q3 <= RotHighW'(rot_rr_q2 >>> RotCut) - RotHighW'(rot_ii_q2 >>> RotCut);
      rot_high_im_q3 <= RotHighW'(rot_ir_q2 >>> RotCut) + RotHighW'(rot_ri_q2 >>> RotCut);
    end
  end

  // Round the factor to Q15
  always_comb begin
    rot_re = round_clip_split(rot_high_re_q3, rot_low_re_q3, rot_clip[0]);
    rot_im = round_clip_split(rot_high_im_q3, rot_low_im_q3, rot_clip[1]);
  end

  always_ff @(posedge clk) begin
    if (valid_q[RotStage-1]) begin
      rot_re_q4 <= rot_re;
      rot_im_q4 <= rot_im;
    end
  end

  // Pick the bank tag's scales and chain mask
  logic       [NUM_CHAINS-1:0][ScaleW-1:0] read_scale;
  logic       [NUM_CHAINS-1:0]             read_chain_mask;
  chain_val_t [NUM_CHAINS-1:0]             white_re_q11;
  chain_val_t [NUM_CHAINS-1:0]             white_im_q11;
  logic       [NUM_CHAINS-1:0][       3:0] chain_clip;

  assign read_scale      = wbuf_eq_tag_i[info_q[ChainStage-1].bank].scale[NUM_CHAINS-1:0];
  assign read_chain_mask = wbuf_eq_tag_i[info_q[ChainStage-1].bank].chain_mask[NUM_CHAINS-1:0];

  // Rotate, mask and whiten each built chain
  for (genvar r = 0; r < NUM_CHAINS; r++) begin : g_chain
    cplx16_t     [    RotStage:1] y_q;
    logic        [    ScaleW-1:0] scale_q8;
    logic signed [ChainProdW-1:0] chain_prod_re_q7;
    logic signed [ChainProdW-1:0] chain_prod_im_q7;
    chain_val_t                   rotated_re;
    chain_val_t                   rotated_im;
    chain_val_t                   rotated_re_q8;
    chain_val_t                   rotated_im_q8;
    logic signed [ScalePartW-1:0] white_hi_re_q9;
    logic signed [ScalePartW-1:0] white_hi_im_q9;
    logic signed [ScalePartW-1:0] white_lo_re_q9;
    logic signed [ScalePartW-1:0] white_lo_im_q9;
    logic signed [ScaleProdW-1:0] white_prod_re_q10;
    logic signed [ScaleProdW-1:0] white_prod_im_q10;
    logic signed [    ScaleHiW:0] scale_hi;
    logic signed [    ScaleLoW:0] scale_lo;
    chain_val_t                   white_re;
    chain_val_t                   white_im;

    // Delay the sample to meet the rotation factor
    always_ff @(posedge clk) begin
      if (seq_eq_valid_i) y_q[1] <= seq_eq_job_i.y[r];
    end

    for (genvar s = 2; s <= RotStage; s++) begin : g_y_delay
      always_ff @(posedge clk) begin
        if (valid_q[s-1]) y_q[s] <= y_q[s-1];
      end
    end

    lgm_cmul #(
        .AW    (SampleW),
        .BW    (RotW),
        .STAGES(MulStages),
        .CONJ_B(1'b0)
    ) u_chain_mul (
        .clk   (clk),
        .en_i  (1'b1),
        .a_re_i(y_q[RotStage].i),
        .a_im_i(y_q[RotStage].q),
        .b_re_i(rot_re_q4),
        .b_im_i(rot_im_q4),
        .p_re_o(chain_prod_re_q7),
        .p_im_o(chain_prod_im_q7)
    );

    // Round the rotated sample, zero a masked chain
    always_comb begin
      logic [1:0] clip;
      rotated_re = round_clip_chain(chain_prod_re_q7, 15, clip[0]);
      rotated_im = round_clip_chain(chain_prod_im_q7, 15, clip[1]);
      chain_clip[r][1:0] = (valid_q[ChainStage-1] && read_chain_mask[r]) ? clip : 2'b00;
      if (!read_chain_mask[r]) begin
        rotated_re = '0;
        rotated_im = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[ChainStage-1]) begin
        rotated_re_q8 <= rotated_re;
        rotated_im_q8 <= rotated_im;
        scale_q8      <= read_scale[r];
      end
    end

    // Multiply by the halves of the whitening scale
    assign scale_hi = {1'b0, scale_q8[ScaleW-1:ScaleLoW]};
    assign scale_lo = {1'b0, scale_q8[ScaleLoW-1:0]};

    always_ff @(posedge clk) begin
      if (valid_q[ChainStage]) begin
        white_hi_re_q9 <= ScalePartW'(rotated_re_q8 * scale_hi);
        white_hi_im_q9 <= ScalePartW'(rotated_im_q8 * scale_hi);
        white_lo_re_q9 <= ScalePartW'(rotated_re_q8 * scale_lo);
        white_lo_im_q9 <= ScalePartW'(rotated_im_q8 * scale_lo);
      end
    end

    // Merge the halves, where only the bits above ScaleLoW take a carry
    always_ff @(posedge clk) begin
      if (valid_q[ChainStage+1]) begin
        white_prod_re_q10 <= (ScaleProdW'(white_hi_re_q9) <<< ScaleLoW)
            + ScaleProdW'(white_lo_re_q9);
        white_prod_im_q10 <= (ScaleProdW'(white_hi_im_q9) <<< ScaleLoW)
            + ScaleProdW'(white_lo_im_q9);
      end
    end

    // Round the whitened sample
    always_comb begin
      logic [1:0] clip;
      white_re = round_clip_chain(white_prod_re_q10, 15, clip[0]);
      white_im = round_clip_chain(white_prod_im_q10, 15, clip[1]);
      chain_clip[r][3:2] = valid_q[WhiteStage-1] ? clip : 2'b00;
    end

    always_ff @(posedge clk) begin
      if (valid_q[WhiteStage-1]) begin
        white_re_q11[r] <= white_re;
        white_im_q11[r] <= white_im;
      end
    end
  end

  // Issue the weight read so that the word meets the whitened samples
  // A tone erased before equalization (reason 3, 4 or 5 from the sequencer) reads nothing, so
  // it takes the all-zero word and never counts as an invalid read.
  logic read_skip;

  assign read_skip = info_q[EqReadStage].reason inside {
      4'(ReasonDescError), 4'(ReasonDataIndex), 4'(ReasonEstMissing)
  };
  assign eq_wbuf_rd_valid_o = valid_q[EqReadStage] && !read_skip && !soft_reset_i;
  assign eq_wbuf_rd_bank_o  = info_q[EqReadStage].bank;
  assign eq_wbuf_rd_addr_o  = info_q[EqReadStage].tone;

  // Capture the word's header, each lane captures its own fields
  wword_t                 read_word;
  wword_t                 word_q11;
  logic                   word_valid_q11;
  logic                   word_ill_cond_q11;
  logic        [     3:0] word_reason_q11;
  logic signed [ExpW-1:0] word_exponent_q11;
  logic                   invalid_q11;

  assign read_word = wword_t'(wbuf_eq_rd_data_i);

  always_ff @(posedge clk) begin
    if (valid_q[WhiteStage-1]) begin
      word_valid_q11    <= read_word.valid;
      word_ill_cond_q11 <= read_word.ill_cond;
      word_reason_q11   <= read_word.reason;
      word_exponent_q11 <= read_word.exponent;
      invalid_q11       <= wbuf_eq_rd_invalid_i;
    end
  end

  // Show the header as a word, with zero in the fields the lanes hold
  always_comb begin
    word_q11          = '0;
    word_q11.valid    = word_valid_q11;
    word_q11.ill_cond = word_ill_cond_q11;
    word_q11.reason   = word_reason_q11;
    word_q11.exponent = word_exponent_q11;
  end

  // Merge the word's reasons into the tone's
  always_comb begin
    logic [3:0] word_reason;
    word_reason = (invalid_q11 || !word_q11.valid) ? 4'(ReasonEstMissing) : word_q11.reason;
    if (word_q11.ill_cond) word_reason = reason_merge(word_reason, 4'(ReasonIllCond));
    merged_reason_q11 = reason_merge(info_q[WhiteStage].reason, word_reason);
  end

  // Carry the exponent shift to its stage
  logic signed [ExpStage-1:WhiteStage+1][ExpW:0] exp_shift_q;

  always_ff @(posedge clk) begin
    if (valid_q[WhiteStage]) begin
      exp_shift_q[WhiteStage+1] <= (ExpW + 1)'(word_q11.exponent) - (ExpW + 1)'(ExpOffset);
    end
  end

  for (genvar s = WhiteStage + 2; s <= ExpStage - 1; s++) begin : g_exp_delay
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) exp_shift_q[s] <= exp_shift_q[s-1];
    end
  end

  // Multiply, sum, apply the exponent and the gain per built stream
  xhat_t [ MaxStreams-1:0]            x_hat_q23;
  logic  [ MaxStreams-1:0][SinrW-1:0] sinr_last;
  logic  [NUM_STREAMS-1:0][      7:0] stream_clip;
  logic  [NUM_STREAMS-1:0]            sat_terms;

  for (genvar k = 0; k < MaxStreams; k++) begin : g_stream
    if (k < NUM_STREAMS) begin : g_active
      logic        [GainStage-1:WhiteStage][GainW-1:0] gain_q;
      logic        [  LastStage:WhiteStage][SinrW-1:0] sinr_q;
      logic        [  NUM_CHAINS*TermW-1:0]            terms_re;
      logic        [  NUM_CHAINS*TermW-1:0]            terms_im;
      logic        [      2*NUM_CHAINS-1:0]            term_clip;
      logic signed [              AccW-1:0]            acc_re_q18;
      logic signed [              AccW-1:0]            acc_im_q18;
      logic signed [          ExpClipW-1:0]            exp_re;
      logic signed [          ExpClipW-1:0]            exp_im;
      logic signed [          ExpClipW-1:0]            exp_re_q19;
      logic signed [          ExpClipW-1:0]            exp_im_q19;
      logic signed [              SymW-1:0]            sym_re;
      logic signed [              SymW-1:0]            sym_im;
      logic signed [              SymW-1:0]            sym_re_q20;
      logic signed [              SymW-1:0]            sym_im_q20;
      logic signed [         GainProdW-1:0]            gain_re_q21;
      logic signed [         GainProdW-1:0]            gain_im_q21;
      logic signed [                   6:0]            gain_shift_q21;
      logic signed [         GainClipW-1:0]            gained_re;
      logic signed [         GainClipW-1:0]            gained_im;
      logic signed [         GainClipW-1:0]            gained_re_q22;
      logic signed [         GainClipW-1:0]            gained_im_q22;
      logic signed [             XhatW-1:0]            x_re;
      logic signed [             XhatW-1:0]            x_im;
      logic        [             GainW-1:0]            gain_k;

      // Carry the stream's gain and SINR to their stages
      always_ff @(posedge clk) begin
        if (valid_q[WhiteStage-1]) begin
          gain_q[WhiteStage] <= read_word.gain[k];
          sinr_q[WhiteStage] <= read_word.sinr[k];
        end
      end

      for (genvar s = WhiteStage + 1; s <= LastStage; s++) begin : g_word_delay
        always_ff @(posedge clk) begin
          if (valid_q[s-1]) sinr_q[s] <= sinr_q[s-1];
        end
        if (s <= GainStage - 1) begin : g_gain
          always_ff @(posedge clk) begin
            if (valid_q[s-1]) gain_q[s] <= gain_q[s-1];
          end
        end
      end

      assign sinr_last[k] = sinr_q[LastStage];

      for (genvar r = 0; r < NUM_CHAINS; r++) begin : g_mac
        logic signed [MacProdW-1:0] mac_re_q14;
        logic signed [MacProdW-1:0] mac_im_q14;
        cplxw_t                     weight_q11;

        always_ff @(posedge clk) begin
          if (valid_q[WhiteStage-1]) weight_q11 <= read_word.w[MaxChains*k+r];
        end

        lgm_cmul #(
            .AW    (WeightReadW),
            .BW    (ChainW),
            .STAGES(MulStages),
            .CONJ_B(1'b0)
        ) u_mac_mul (
            .clk   (clk),
            .en_i  (1'b1),
            .a_re_i({weight_q11.i[WeightW-1], weight_q11.i}),
            .a_im_i({weight_q11.q[WeightW-1], weight_q11.q}),
            .b_re_i(white_re_q11[r]),
            .b_im_i(white_im_q11[r]),
            .p_re_o(mac_re_q14),
            .p_im_o(mac_im_q14)
        );

        // Clip each product part to the tree input width
        always_comb begin
          term_clip[2*r] = 1'b0;
          term_clip[2*r+1] = 1'b0;
          terms_re[TermW*r+:TermW] = TermW'(mac_re_q14);
          terms_im[TermW*r+:TermW] = TermW'(mac_im_q14);
          if (mac_re_q14 > MacProdW'(2 ** (TermW - 1) - 1)) begin
            terms_re[TermW*r+:TermW] = TermW'(2 ** (TermW - 1) - 1);
            term_clip[2*r] = valid_q[MacStage];
          end
          if (mac_im_q14 > MacProdW'(2 ** (TermW - 1) - 1)) begin
            terms_im[TermW*r+:TermW] = TermW'(2 ** (TermW - 1) - 1);
            term_clip[2*r+1] = valid_q[MacStage];
          end
        end
      end

      // Sum the low and high halves of the products in separate trees
      // Splitting the terms keeps every tree add within 20 bits at 8 chains. The halves are
      // joined in one more stage, where only the high half takes a carry.
      logic       [NUM_CHAINS*(TermLoW+1)-1:0] terms_lo_re;
      logic       [NUM_CHAINS*(TermLoW+1)-1:0] terms_lo_im;
      logic       [    NUM_CHAINS*TermHiW-1:0] terms_hi_re;
      logic       [    NUM_CHAINS*TermHiW-1:0] terms_hi_im;
      tree_sums_t                              tree_sums;
      tree_sums_t                              sums_q17;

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
          .en_i (1'b1),
          .in_i (terms_lo_re),
          .sum_o(tree_sums.lo_re)
      );

      lgm_add_tree #(
          .N (NUM_CHAINS),
          .IW(TermLoW + 1),
          .OW(SumLoW)
      ) u_sum_lo_im (
          .clk  (clk),
          .en_i (1'b1),
          .in_i (terms_lo_im),
          .sum_o(tree_sums.lo_im)
      );

      lgm_add_tree #(
          .N (NUM_CHAINS),
          .IW(TermHiW),
          .OW(SumHiW)
      ) u_sum_hi_re (
          .clk  (clk),
          .en_i (1'b1),
          .in_i (terms_hi_re),
          .sum_o(tree_sums.hi_re)
      );

      lgm_add_tree #(
          .N (NUM_CHAINS),
          .IW(TermHiW),
          .OW(SumHiW)
      ) u_sum_hi_im (
          .clk  (clk),
          .en_i (1'b1),
          .in_i (terms_hi_im),
          .sum_o(tree_sums.hi_im)
      );

      // Delay the sums of a shallower tree to the stage of the full one
      if (TreeStage == SumStage - 1) begin : g_full_tree
        assign sums_q17 = tree_sums;
      end else begin : g_sum_delay
        tree_sums_t [SumStage-1:TreeStage+1] delay_q;

        always_ff @(posedge clk) begin
          if (valid_q[TreeStage]) delay_q[TreeStage+1] <= tree_sums;
        end

        for (genvar s = TreeStage + 2; s <= SumStage - 1; s++) begin : g_stage
          always_ff @(posedge clk) begin
            if (valid_q[s-1]) delay_q[s] <= delay_q[s-1];
          end
        end

        assign sums_q17 = delay_q[SumStage-1];
      end

      // Join the halves
      always_ff @(posedge clk) begin
        if (valid_q[SumStage-1]) begin
          acc_re_q18 <= {
            sums_q17.hi_re + SumHiW'(sums_q17.lo_re[SumLoW-1:TermLoW]), sums_q17.lo_re[TermLoW-1:0]
          };
          acc_im_q18 <= {
            sums_q17.hi_im + SumHiW'(sums_q17.lo_im[SumLoW-1:TermLoW]), sums_q17.lo_im[TermLoW-1:0]
          };
        end
      end

      // Apply the tone exponent
      always_comb begin
        logic [1:0] clip;
        exp_re = exp_prescale(acc_re_q18, exp_shift_q[ExpStage-1], clip[0]);
        exp_im = exp_prescale(acc_im_q18, exp_shift_q[ExpStage-1], clip[1]);
        stream_clip[k][1:0] = valid_q[ExpStage-1] ? clip : 2'b00;
      end

      always_ff @(posedge clk) begin
        if (valid_q[ExpStage-1]) begin
          exp_re_q19 <= exp_re;
          exp_im_q19 <= exp_im;
        end
      end

      always_comb begin
        logic [1:0] clip;
        sym_re = halve_clip_sym(exp_re_q19, clip[0]);
        sym_im = halve_clip_sym(exp_im_q19, clip[1]);
        stream_clip[k][3:2] = valid_q[ExpStage] ? clip : 2'b00;
      end

      always_ff @(posedge clk) begin
        if (valid_q[ExpStage]) begin
          sym_re_q20 <= sym_re;
          sym_im_q20 <= sym_im;
        end
      end

      // Multiply by the gain mantissa
      assign gain_k = gain_q[GainStage-1];

      always_ff @(posedge clk) begin
        if (valid_q[GainStage-1]) begin
          if (gain_k[GainW-1:7] == '0) begin
            gain_re_q21 <= '0;
            gain_im_q21 <= '0;
          end else begin
            gain_re_q21 <= GainProdW'(sym_re_q20 * $signed({2'b01, gain_k[6:0]}));
            gain_im_q21 <= GainProdW'(sym_im_q20 * $signed({2'b01, gain_k[6:0]}));
          end
          gain_shift_q21 <= 7'(gain_k[GainW-1:7]) - 7'(GainOffset);
        end
      end

      always_comb begin
        logic [1:0] clip;
        gained_re = gain_prescale(gain_re_q21, gain_shift_q21, clip[0]);
        gained_im = gain_prescale(gain_im_q21, gain_shift_q21, clip[1]);
        stream_clip[k][5:4] = valid_q[GainStage] ? clip : 2'b00;
      end

      always_ff @(posedge clk) begin
        if (valid_q[GainStage]) begin
          gained_re_q22 <= gained_re;
          gained_im_q22 <= gained_im;
        end
      end

      // Round to Q12, zero erased tones and streams outside the RU
      always_comb begin
        logic [1:0] clip;
        x_re = halve_clip_xhat(gained_re_q22, clip[0]);
        x_im = halve_clip_xhat(gained_im_q22, clip[1]);
        stream_clip[k][7:6] = valid_q[LastStage-1] ? clip : 2'b00;
      end

      always_ff @(posedge clk) begin
        if (valid_q[LastStage-1]) begin
          if (reason_is_erasure(
                  info_q[LastStage-1].reason
              ) || 3'(k) >= info_q[LastStage-1].nstreams) begin
            x_hat_q23[k] <= '0;
          end else begin
            x_hat_q23[k].i <= x_re;
            x_hat_q23[k].q <= x_im;
          end
        end
      end

      assign sat_terms[k] = |term_clip;
    end else begin : g_idle
      assign x_hat_q23[k] = '0;
      assign sinr_last[k] = '0;
    end
  end

  // Collect the clips by the stage that makes them
  always_comb begin
    stage_clip = '0;
    stage_clip[RotStage-1] = |rot_clip;
    for (int r = 0; r < NUM_CHAINS; r++) begin
      stage_clip[ChainStage-1] |= |chain_clip[r][1:0];
      stage_clip[WhiteStage-1] |= |chain_clip[r][3:2];
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      stage_clip[MacStage] |= sat_terms[k];
      stage_clip[ExpStage-1] |= |stream_clip[k][1:0];
      stage_clip[ExpStage] |= |stream_clip[k][3:2];
      stage_clip[GainStage] |= |stream_clip[k][5:4];
      stage_clip[LastStage-1] |= |stream_clip[k][7:6];
    end
  end

  // Report one saturation per tone as it leaves
  always_comb begin
    eq_events_o             = '0;
    eq_events_o.sat[UnitEq] = valid_q[LastStage] && info_q[LastStage].sat;
  end

  // Drive the equalized tone
  always_comb begin
    eq_demap_valid_o            = valid_q[LastStage];
    eq_demap_tone_o.last        = info_q[LastStage].last;
    eq_demap_tone_o.sinr_first  = info_q[LastStage].sinr_first;
    eq_demap_tone_o.ru_last     = info_q[LastStage].ru_last;
    eq_demap_tone_o.pkt_last_ru = info_q[LastStage].pkt_last_ru;
    eq_demap_tone_o.reason      = info_q[LastStage].reason;
    eq_demap_tone_o.ctx         = info_q[LastStage].ctx;
    eq_demap_tone_o.ru          = info_q[LastStage].ru;
    eq_demap_tone_o.nstreams    = info_q[LastStage].nstreams;
    eq_demap_tone_o.bits_m1     = info_q[LastStage].bits_m1;
    eq_demap_tone_o.tag         = info_q[LastStage].tag;
    eq_demap_tone_o.symbol      = info_q[LastStage].symbol;
    eq_demap_tone_o.tone        = info_q[LastStage].tone;
    eq_demap_tone_o.x_hat       = x_hat_q23;
    for (int k = 0; k < MaxStreams; k++) begin
      if (3'(k) < info_q[LastStage].nstreams && !reason_is_erasure(info_q[LastStage].reason)) begin
        eq_demap_tone_o.sinr[k] = sinr_last[k];
      end else begin
        eq_demap_tone_o.sinr[k] = '0;
      end
    end
  end

  // Tie off inputs and lanes this configuration leaves unused
  logic unused_inputs;
  assign unused_inputs = ^{
    seq_all_ctx_cfg_i,
    read_word.pad,
    read_word.det_floored,
    word_q11.pad,
    word_q11.det_floored,
    word_q11.gain,
    word_q11.sinr,
    word_q11.w,
    info_q[LastStage].bank,
    stage_clip[LastStage]
  };

endmodule
