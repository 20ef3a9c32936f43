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
    output logic [BankW-1:0] eq_wbuf_rd_bank_o,
    output logic [ToneW-1:0] eq_wbuf_rd_addr_o,
    input logic [WordW-1:0] wbuf_eq_rd_data_i,
    input logic wbuf_eq_rd_invalid_i,
    input bank_tag_t [NumBanks-1:0] wbuf_eq_tag_i,
    output logic eq_demap_valid_o,
    output lgm_back_pkg::eq_demap_t eq_demap_tone_o,
    output events_t eq_events_o
);

  import lgm_back_pkg::*;
  import lgm_eq_pkg::*;

  if (NUM_CHAINS < 1 || NUM_CHAINS > MaxChains) begin : g_bad_chains
    $error("lgm_eq: NUM_CHAINS out of range");
  end
  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : g_bad_streams
    $error("lgm_eq: NUM_STREAMS out of range");
  end
  if (EqReadStage + WbufRdLat + 1 != WhiteStage) begin : g_bad_read_stage
    $error("lgm_eq: weight read does not meet the whitened samples");
  end
  if (RoundStage + 1 != LastStage) begin : g_bad_latency
    $error("lgm_eq: stage count differs from EqLatency");
  end

  typedef struct packed {
    logic                    sat;
    logic                    last;
    logic                    sinr_first;
    logic                    ru_last;
    logic                    pkt_last_ru;
    logic [ReasonCodeW-1:0]  reason;
    logic [CtxW-1:0]         ctx;
    logic [BankW-1:0]        bank;
    logic [RuW-1:0]          ru;
    logic [StreamCountW-1:0] nstreams;
    logic [BitsW-1:0]        bits_m1;
    logic [TagW-1:0]         tag;
    logic [SymbolW-1:0]      symbol;
    logic [ToneW-1:0]        tone;
  } tone_info_t;

  // Round and clip the rotation factor
  // The rounding bit is a third operand with one bit set, so the sum stays one carry chain.
  function automatic chain_val_t round_clip_rot(input logic signed [RotProdW-1:0] first,
                                                input logic signed [RotProdW-1:0] second,
                                                input logic subtract, output logic clipped);
    logic signed [RotSumW-1:0] sum;
    if (subtract) sum = RotSumW'(first) - RotSumW'(second) + RotSumW'(2 ** (RotCut - 1));
    else sum = RotSumW'(first) + RotSumW'(second) + RotSumW'(2 ** (RotCut - 1));
    return clip_chain(RoundW'(sum >>> RotCut), clipped);
  endfunction

  // Advance the stage valids and the tone information
  logic       [    LastStage:1] valid_q;
  tone_info_t [    LastStage:1] info_q;
  logic       [ReasonCodeW-1:0] merged_reason_q8;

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

  // Carry the tone information
  logic [LastStage:1] stage_clip;

  for (genvar s = 2; s <= LastStage; s++) begin : g_info
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        info_q[s]     <= info_q[s-1];
        info_q[s].sat <= info_q[s-1].sat || stage_clip[s-1];
        if (s == WhiteStage + 1) info_q[s].reason <= merged_reason_q8;
      end
    end
  end

  // Form the rotation factor, phase times correction
  cplx16_t                      phase_q1;
  cplx16_t                      corr_q1;
  derate_t     [WhiteStage-1:1] derate_q;
  logic signed [  RotProdW-1:0] rot_rr_q2;
  logic signed [  RotProdW-1:0] rot_ii_q2;
  logic signed [  RotProdW-1:0] rot_ri_q2;
  logic signed [  RotProdW-1:0] rot_ir_q2;
  chain_val_t                   rot_re_q3;
  chain_val_t                   rot_im_q3;
  chain_val_t                   rot_re;
  chain_val_t                   rot_im;
  logic        [           1:0] rot_clip;

  always_ff @(posedge clk) begin
    if (seq_eq_valid_i) begin
      phase_q1    <= seq_eq_job_i.phase;
      corr_q1     <= seq_eq_job_i.corr;
      derate_q[1] <= seq_eq_job_i.derate;
    end
  end

  // Carry the derate to the SINR codes
  for (genvar s = 2; s <= WhiteStage - 1; s++) begin : g_derate_delay
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) derate_q[s] <= derate_q[s-1];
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

  // Round the factor to Q15
  always_comb begin
    rot_re = round_clip_rot(rot_rr_q2, rot_ii_q2, 1'b1, rot_clip[0]);
    rot_im = round_clip_rot(rot_ir_q2, rot_ri_q2, 1'b0, rot_clip[1]);
  end

  always_ff @(posedge clk) begin
    if (valid_q[RotStage-1]) begin
      rot_re_q3 <= rot_re;
      rot_im_q3 <= rot_im;
    end
  end

  // Read the bank tag
  logic        [NUM_CHAINS-1:0][ScaleW-1:0] read_scale;
  logic        [NUM_CHAINS-1:0]             read_chain_mask;
  logic        [WhiteStage-1:0]             chain_valid;
  chain_val_t  [NUM_CHAINS-1:0]             chain_stream_white_re_q8;
  chain_val_t  [NUM_CHAINS-1:0]             chain_stream_white_im_q8;
  chain_clip_t [NUM_CHAINS-1:0]             chain_clip;

  assign read_scale      = wbuf_eq_tag_i[info_q[ChainStage-1].bank].scale[NUM_CHAINS-1:0];
  assign read_chain_mask = wbuf_eq_tag_i[info_q[ChainStage-1].bank].chain_mask[NUM_CHAINS-1:0];
  assign chain_valid     = {valid_q[WhiteStage-1:1], seq_eq_valid_i};

  // Rotate, mask and whiten each built chain
  for (genvar r = 0; r < NUM_CHAINS; r++) begin : g_chain
    lgm_eq_chain u_chain (
        .clk          (clk),
        .stage_valid_i(chain_valid),
        .y_i          (seq_eq_job_i.y[r]),
        .rot_re_q3_i  (rot_re_q3),
        .rot_im_q3_i  (rot_im_q3),
        .scale_i      (read_scale[r]),
        .chain_mask_i (read_chain_mask[r]),
        .white_re_q8_o(chain_stream_white_re_q8[r]),
        .white_im_q8_o(chain_stream_white_im_q8[r]),
        .clip_o       (chain_clip[r])
    );
  end

  // Issue the weight read
  // A tone erased before equalization (reason 3, 4 or 5 from the sequencer) reads nothing, so
  // it takes the all-zero word and never counts as an invalid read.
  logic read_skip;

  assign read_skip = info_q[EqReadStage].reason inside {
      ReasonCodeW'(ReasonDescError), ReasonCodeW'(ReasonDataIndex), ReasonCodeW'(ReasonEstMissing)
  };
  assign eq_wbuf_rd_valid_o = valid_q[EqReadStage] && !read_skip && !soft_reset_i;
  assign eq_wbuf_rd_bank_o = info_q[EqReadStage].bank;
  assign eq_wbuf_rd_addr_o = info_q[EqReadStage].tone;

  // Capture the word header
  wword_t                        read_word;
  wword_t                        word_q8;
  logic                          word_valid_q8;
  logic                          word_ill_cond_q8;
  logic        [ReasonCodeW-1:0] word_reason_q8;
  logic signed [       ExpW-1:0] word_exponent_q8;
  logic                          invalid_q8;

  assign read_word = wword_t'(wbuf_eq_rd_data_i);

  always_ff @(posedge clk) begin
    if (valid_q[WhiteStage-1]) begin
      word_valid_q8    <= read_word.valid;
      word_ill_cond_q8 <= read_word.ill_cond;
      word_reason_q8   <= read_word.reason;
      word_exponent_q8 <= read_word.exponent;
      invalid_q8       <= wbuf_eq_rd_invalid_i;
    end
  end

  // Rebuild the header as a word
  always_comb begin
    word_q8          = '0;
    word_q8.valid    = word_valid_q8;
    word_q8.ill_cond = word_ill_cond_q8;
    word_q8.reason   = word_reason_q8;
    word_q8.exponent = word_exponent_q8;
  end

  // Merge the word's reasons into the tone's
  always_comb begin
    logic [ReasonCodeW-1:0] word_reason;
    word_reason = (invalid_q8 || !word_q8.valid) ? ReasonCodeW'(ReasonEstMissing) : word_q8.reason;
    if (word_q8.ill_cond) word_reason = reason_merge(word_reason, ReasonCodeW'(ReasonIllCond));
    merged_reason_q8 = reason_merge(info_q[WhiteStage].reason, word_reason);
  end

  // Carry the tone exponent to the gain stage
  logic signed [SumStage:WhiteStage+1][ExpW-1:0] exponent_q;

  always_ff @(posedge clk) begin
    if (valid_q[WhiteStage]) exponent_q[WhiteStage+1] <= word_q8.exponent;
  end

  for (genvar s = WhiteStage + 2; s <= SumStage; s++) begin : g_exp_delay
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) exponent_q[s] <= exponent_q[s-1];
    end
  end

  // Equalize each built stream
  xhat_t        [ MaxStreams-1:0]            x_hat_q19;
  logic         [ MaxStreams-1:0][SinrW-1:0] sinr_q19;
  stream_clip_t [NUM_STREAMS-1:0]            stream_clip;
  logic         [NUM_STREAMS-1:0]            sat_terms;
  logic                                      erased_q18;

  assign erased_q18 = reason_is_erasure(info_q[LastStage-1].reason);

  for (genvar k = 0; k < MaxStreams; k++) begin : g_stream
    if (k < NUM_STREAMS) begin : g_active
      cplxw_t [NUM_CHAINS-1:0] weights;
      logic                    zero;

      for (genvar r = 0; r < NUM_CHAINS; r++) begin : g_weight
        assign weights[r] = read_word.w[MaxChains*k+r];
      end

      // Zero an erased tone and a stream outside the RU
      assign zero = erased_q18 || StreamCountW'(k) >= info_q[LastStage-1].nstreams;

      lgm_eq_stream #(
          .NUM_CHAINS(NUM_CHAINS)
      ) u_stream (
          .clk           (clk),
          .stage_valid_i (valid_q[LastStage-1:WhiteStage-1]),
          .weight_i      (weights),
          .gain_i        (read_word.gain[k]),
          .sinr_i        (read_word.sinr[k]),
          .derate_i      (derate_q[WhiteStage-1]),
          .white_re_q8_i (chain_stream_white_re_q8),
          .white_im_q8_i (chain_stream_white_im_q8),
          .exponent_q14_i(exponent_q[SumStage]),
          .zero_i        (zero),
          .x_hat_q19_o   (x_hat_q19[k]),
          .sinr_q19_o    (sinr_q19[k]),
          .term_clip_o   (sat_terms[k]),
          .clip_o        (stream_clip[k])
      );
    end else begin : g_idle
      assign x_hat_q19[k] = '0;
      assign sinr_q19[k]  = '0;
    end
  end

  // Collect the clips by stage
  always_comb begin
    stage_clip = '0;
    stage_clip[RotStage-1] = |rot_clip;
    for (int r = 0; r < NUM_CHAINS; r++) begin
      stage_clip[ChainStage-1] |= |chain_clip[r].rotate;
      stage_clip[WhiteStage-1] |= |chain_clip[r].white;
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      stage_clip[MacStage] |= sat_terms[k];
      stage_clip[ProductStage] |= |stream_clip[k].scale;
      stage_clip[ScaleStage] |= |stream_clip[k].xhat;
    end
  end

  // Report saturation per tone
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
    eq_demap_tone_o.x_hat       = x_hat_q19;
    for (int k = 0; k < MaxStreams; k++) begin
      logic in_ru;
      in_ru = StreamCountW'(k) < info_q[LastStage].nstreams;
      if (in_ru && !reason_is_erasure(info_q[LastStage].reason)) begin
        eq_demap_tone_o.sinr[k] = sinr_q19[k];
      end else begin
        eq_demap_tone_o.sinr[k] = '0;
      end
    end
  end

  // Tie off unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{
    seq_all_ctx_cfg_i,
    read_word.pad,
    read_word.det_floored,
    word_q8.pad,
    word_q8.det_floored,
    word_q8.gain,
    word_q8.sinr,
    word_q8.w,
    info_q[LastStage].bank,
    stage_clip[LastStage]
  };

endmodule
