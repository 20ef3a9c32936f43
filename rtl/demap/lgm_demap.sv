// Max-log demapper and output queues
module lgm_demap
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input cfg_t [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
    input logic seq_demap_flush_i,
    input logic eq_demap_valid_i,
    input lgm_back_pkg::eq_demap_t eq_demap_tone_i,
    output logic demap_seq_credit_o,
    output logic m_axis_llr_tvalid,
    input logic m_axis_llr_tready,
    output logic [LlrDataW-1:0] m_axis_llr_tdata,
    output logic [LlrUserW-1:0] m_axis_llr_tuser,
    output logic m_axis_llr_tlast,
    output logic m_axis_sinr_tvalid,
    input logic m_axis_sinr_tready,
    output logic [SinrDataW-1:0] m_axis_sinr_tdata,
    output logic m_axis_sinr_tlast,
    output events_t demap_events_o
);

  import lgm_back_pkg::*;

  localparam int unsigned LastStage = DemapLatency;
  localparam int unsigned BeatW = LlrDataW + LlrUserW;
  localparam int unsigned StreamLanesW = LlrDataW / MaxStreams;

  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : g_bad_streams
    $error("lgm_demap: NUM_STREAMS out of range");
  end

  // Constellation constants per bits per symbol
  typedef struct packed {
    logic [AxisBitsW-1:0]    bits_i;
    logic [AxisBitsW-1:0]    bits_q;
    logic [InvSpacingW-1:0]  inv_spacing;
    logic [EnergyMantW-1:0]  energy_mant;
    logic [EnergyShiftW-1:0] energy_shift;
  } axis_const_t;

  function automatic axis_const_t axis_constants(input logic [BitsW-1:0] bits_m1);
    axis_const_t result;
    case (bits_m1)
      4'd0: result = '{3'd1, 3'd0, 18'd4096, 16'd32768, 4'd0};
      4'd1: result = '{3'd1, 3'd1, 18'd5793, 16'd32768, 4'd1};
      4'd2: result = '{3'd2, 3'd1, 18'd10033, 16'd43691, 4'd3};
      4'd3: result = '{3'd2, 3'd2, 18'd12953, 16'd52429, 4'd4};
      4'd4: result = '{3'd3, 3'd2, 18'd20886, 16'd40330, 4'd5};
      4'd5: result = '{3'd3, 3'd3, 18'd26545, 16'd49932, 4'd6};
      4'd6: result = '{3'd4, 3'd3, 18'd42171, 16'd39569, 4'd7};
      4'd7: result = '{3'd4, 3'd4, 18'd53405, 16'd49345, 4'd8};
      4'd8: result = '{3'd5, 3'd4, 18'd84540, 16'd39383, 4'd9};
      4'd9: result = '{3'd5, 3'd5, 18'd106968, 16'd49200, 4'd10};
      4'd10: result = '{3'd6, 3'd5, 18'd169180, 16'd39337, 4'd11};
      default: result = '{3'd6, 3'd6, 18'd214014, 16'd49164, 4'd12};
    endcase
    return result;
  endfunction

  // Tone fields as the stages carry them
  typedef struct packed {
    logic                    last;
    logic [ReasonCodeW-1:0]  reason;
    logic [RuW-1:0]          ru;
    logic [StreamCountW-1:0] nstreams;
    logic [BitsW-1:0]        bits;
    logic [TagW-1:0]         tag;
    logic [SymbolW-1:0]      symbol;
    logic [ToneW-1:0]        tone;
  } beat_info_t;

  // Register the tone and its constants
  logic        [    LastStage:1]            valid_q;
  beat_info_t  [    LastStage:1]            info_q;
  beat_info_t                               tone_info;
  axis_const_t                              tone_axis;
  xhat_t       [NUM_STREAMS-1:0]            x_hat_q1;
  logic        [NUM_STREAMS-1:0][SinrW-1:0] sinr_q1;
  logic                                     ill_cond_q1;
  logic        [  LlrScaleW-1:0]            llr_scale_q1;
  logic        [    DerateW-1:0]            ill_derate_q1;
  logic        [  LlrScaleW-1:0]            tone_llr_scale;
  logic        [    DerateW-1:0]            tone_ill_derate;
  logic        [      BitsW-1:0]            tone_bits_m1;
  logic        [       CtxW-1:0]            tone_ctx;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (soft_reset_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LastStage-1:1], eq_demap_valid_i};
    end
  end

  // Clamp bits per symbol to the largest constellation
  assign tone_bits_m1 = (eq_demap_tone_i.bits_m1 > BitsW'(MaxBits - 1)) ? BitsW'(MaxBits - 1)
      : eq_demap_tone_i.bits_m1;
  assign tone_axis = axis_constants(tone_bits_m1);
  assign tone_ctx = (eq_demap_tone_i.ctx < CtxW'(NumCtxSlots)) ? eq_demap_tone_i.ctx : '0;
  assign tone_llr_scale = seq_all_ctx_cfg_i[tone_ctx].llr_scale;
  assign tone_ill_derate = seq_all_ctx_cfg_i[tone_ctx].ill_derate;

  always_comb begin
    logic no_ru;
    no_ru = (eq_demap_tone_i.nstreams == '0) || (eq_demap_tone_i.reason == ReasonDescError);
    tone_info = '{
        last: eq_demap_tone_i.last,
        reason: eq_demap_tone_i.reason,
        ru: no_ru ? '0 : eq_demap_tone_i.ru,
        nstreams: no_ru ? '0 : eq_demap_tone_i.nstreams,
        bits: no_ru ? '0 : tone_bits_m1 + BitsW'(1),
        tag: eq_demap_tone_i.tag,
        symbol: eq_demap_tone_i.symbol,
        tone: eq_demap_tone_i.tone
    };
  end

  always_ff @(posedge clk) begin
    if (eq_demap_valid_i) begin
      info_q[1]     <= tone_info;
      x_hat_q1      <= eq_demap_tone_i.x_hat[NUM_STREAMS-1:0];
      sinr_q1       <= eq_demap_tone_i.sinr[NUM_STREAMS-1:0];
      ill_cond_q1   <= eq_demap_tone_i.reason == ReasonCodeW'(ReasonIllCond);
      llr_scale_q1  <= tone_llr_scale;
      ill_derate_q1 <= tone_ill_derate;
    end
  end

  for (genvar s = 2; s <= LastStage; s++) begin : g_info
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) info_q[s] <= info_q[s-1];
    end
  end

  // Compute the LLRs of every built stream
  logic [NUM_STREAMS-1:0][AxisBits-1:0][LlrW-1:0] stream_beat_llr_i_q9;
  logic [NUM_STREAMS-1:0][AxisBits-1:0][LlrW-1:0] stream_beat_llr_q_q9;

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    axis_const_t axis_q1;

    // Copy the constants per stream
    // A copy loads only for tones that use its stream. The enables differ, so synthesis keeps
    // the copies apart instead of merging them into one register.
    always_ff @(posedge clk) begin
      if (eq_demap_valid_i && StreamCountW'(k) < tone_info.nstreams) axis_q1 <= tone_axis;
    end

    lgm_demap_stream #(
        .STAGES(LastStage)
    ) u_stream (
        .clk           (clk),
        .stage_valid_i (valid_q),
        .x_hat_i       (x_hat_q1[k]),
        .sinr_i        (sinr_q1[k]),
        .ill_cond_i    (ill_cond_q1),
        .bits_i_i      (axis_q1.bits_i),
        .bits_q_i      (axis_q1.bits_q),
        .inv_spacing_i (axis_q1.inv_spacing),
        .energy_mant_i (axis_q1.energy_mant),
        .energy_shift_i(axis_q1.energy_shift),
        .llr_scale_i   (llr_scale_q1),
        .ill_derate_i  (ill_derate_q1),
        .llr_i_o       (stream_beat_llr_i_q9[k]),
        .llr_q_o       (stream_beat_llr_q_q9[k])
    );
  end

  // Assemble the LLR beat
  logic       [LlrDataW-1:0] beat_data;
  llr_user_t                 beat_user;
  beat_info_t                beat_info;

  assign beat_info = info_q[LastStage];

  always_comb begin
    logic [AxisBitsW-1:0] bits_i;
    logic [ MaxStreams:0] mask;
    bits_i    = AxisBitsW'((beat_info.bits + BitsW'(1)) >> 1);
    beat_data = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int b = 0; b < MaxBits; b++) begin
        logic [ LlrW-1:0] lane;
        logic [BitsW-1:0] q_index;
        q_index = BitsW'(b) - BitsW'(bits_i);
        lane = '0;
        if (BitsW'(b) < beat_info.bits) begin
          if (BitsW'(b) < BitsW'(bits_i)) begin
            lane = stream_beat_llr_i_q9[k][b%AxisBits];
          end else if (q_index < BitsW'(AxisBits)) begin
            lane = stream_beat_llr_q_q9[k][q_index[AxisBitsW-1:0]];
          end
        end
        if (reason_is_erasure(beat_info.reason) || StreamCountW'(k) >= beat_info.nstreams) begin
          lane = '0;
        end
        beat_data[StreamLanesW*k+LlrW*b+:LlrW] = lane;
      end
    end

    // Mask the built streams
    mask = ((MaxStreams + 1)'(1) << beat_info.nstreams) - (MaxStreams + 1)'(1);
    beat_user = '{
        tone: beat_info.tone,
        symbol: beat_info.symbol,
        tag: beat_info.tag,
        bits: beat_info.bits,
        reason: beat_info.reason,
        mask: MaxStreams'(mask & (MaxStreams + 1)'((1 << NUM_STREAMS) - 1)),
        ru: beat_info.ru
    };
  end

  // Queue the beat, which the credits always leave room for
  logic                                   llr_fifo_full;
  logic                                   llr_fifo_empty;
  logic                                   llr_fifo_pop;
  logic      [                   BeatW:0] llr_fifo_rdata;
  logic      [                 BeatW-1:0] llr_recent;
  logic      [                 BeatW-1:0] llr_close;
  llr_user_t                              recent_user;
  llr_user_t                              close_user;
  logic      [$clog2(LlrFifoDepth+1)-1:0] llr_fifo_count;

  lgm_fifo #(
      .DEPTH(LlrFifoDepth),
      .WIDTH(BeatW + 1)
  ) u_llr_fifo (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(soft_reset_i),
      .push_i (valid_q[LastStage]),
      .wdata_i({beat_info.last, beat_user, beat_data}),
      .full_o (llr_fifo_full),
      .pop_i  (llr_fifo_pop),
      .rdata_o(llr_fifo_rdata),
      .empty_o(llr_fifo_empty),
      .count_o(llr_fifo_count)
  );

  // Close a cut packet with zero LLRs and the flush reason
  assign recent_user = llr_user_t'(llr_recent[LlrDataW+:LlrUserW]);

  always_comb begin
    close_user        = '0;
    close_user.tone   = recent_user.tone;
    close_user.symbol = recent_user.symbol;
    close_user.tag    = recent_user.tag;
    close_user.reason = ReasonCodeW'(ReasonFlush);
  end

  assign llr_close = {close_user, LlrDataW'(0)};

  lgm_demap_out #(
      .DW(BeatW)
  ) u_llr_out (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .soft_reset_i (soft_reset_i),
      .fifo_empty_i (llr_fifo_empty),
      .fifo_data_i  (llr_fifo_rdata[BeatW-1:0]),
      .fifo_last_i  (llr_fifo_rdata[BeatW]),
      .fifo_pop_o   (llr_fifo_pop),
      .recent_data_o(llr_recent),
      .close_data_i (llr_close),
      .m_tvalid_o   (m_axis_llr_tvalid),
      .m_tready_i   (m_axis_llr_tready),
      .m_tdata_o    ({m_axis_llr_tuser, m_axis_llr_tdata}),
      .m_tlast_o    (m_axis_llr_tlast)
  );

  // Summarize the SINR from the registered tone
  logic sinr_dropped;
  logic sinr_sat;
  logic sinr_first_q1;
  logic ru_last_q1;
  logic pkt_last_ru_q1;
  logic [RuW-1:0] summary_ru_q1;

  always_ff @(posedge clk) begin
    if (eq_demap_valid_i) begin
      sinr_first_q1  <= eq_demap_tone_i.sinr_first;
      ru_last_q1     <= eq_demap_tone_i.ru_last;
      pkt_last_ru_q1 <= eq_demap_tone_i.pkt_last_ru;
      summary_ru_q1  <= eq_demap_tone_i.ru;
    end
  end

  lgm_demap_summary #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_summary (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .soft_reset_i      (soft_reset_i),
      .tone_valid_i      (valid_q[1]),
      .sinr_first_i      (sinr_first_q1),
      .ru_last_i         (ru_last_q1),
      .pkt_last_ru_i     (pkt_last_ru_q1),
      .last_i            (info_q[1].last),
      .reason_i          (info_q[1].reason),
      .tag_i             (info_q[1].tag),
      .ru_i              (summary_ru_q1),
      .sinr_i            (sinr_q1),
      .m_axis_sinr_tvalid(m_axis_sinr_tvalid),
      .m_axis_sinr_tready(m_axis_sinr_tready),
      .m_axis_sinr_tdata (m_axis_sinr_tdata),
      .m_axis_sinr_tlast (m_axis_sinr_tlast),
      .dropped_o         (sinr_dropped),
      .sat_o             (sinr_sat)
  );

  // Return credits and count beats
  llr_user_t                   popped_user;
  logic      [ReasonCodeW-1:0] popped_reason;

  assign popped_user        = llr_user_t'(llr_fifo_rdata[LlrDataW+:LlrUserW]);
  assign popped_reason      = popped_user.reason;
  assign demap_seq_credit_o = llr_fifo_pop;

  always_comb begin
    demap_events_o                        = '0;
    demap_events_o.tone_out               = llr_fifo_pop;
    demap_events_o.erasure[popped_reason] = llr_fifo_pop && reason_is_erasure(popped_reason);
    demap_events_o.sinr_dropped           = sinr_dropped;
    demap_events_o.sat[UnitDemap]         = sinr_sat;
  end

  // Ignore the flush, because tones admitted before it keep their own outcome
  logic unused_inputs;
  assign unused_inputs = ^{
    seq_demap_flush_i,
    llr_fifo_full,
    llr_fifo_count,
    llr_recent[LlrDataW-1:0],
    recent_user.bits,
    recent_user.reason,
    recent_user.mask,
    recent_user.ru,
    popped_user.tone,
    popped_user.symbol,
    popped_user.tag,
    popped_user.bits,
    popped_user.mask,
    popped_user.ru
  };

  // Tie off the fields of unbuilt streams
  if (NUM_STREAMS < MaxStreams) begin : g_unbuilt
    logic unused_streams;
    assign unused_streams = ^{
      eq_demap_tone_i.x_hat[MaxStreams-1:NUM_STREAMS], eq_demap_tone_i.sinr[MaxStreams-1:NUM_STREAMS]
    };
  end

endmodule
