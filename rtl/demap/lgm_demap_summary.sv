// Per-RU SINR summary
module lgm_demap_summary
  import lgm_pkg::*;
  import lgm_back_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input  logic                              clk,
    input  logic                              rst_ni,
    input  logic                              soft_reset_i,
    input  logic                              tone_valid_i,
    input  logic                              sinr_first_i,
    input  logic                              ru_last_i,
    input  logic                              pkt_last_ru_i,
    input  logic                              last_i,
    input  logic [ReasonCodeW-1:0]            reason_i,
    input  logic [       TagW-1:0]            tag_i,
    input  logic [        RuW-1:0]            ru_i,
    input  logic [NUM_STREAMS-1:0][SinrW-1:0] sinr_i,
    output logic                              m_axis_sinr_tvalid,
    input  logic                              m_axis_sinr_tready,
    output logic [  SinrDataW-1:0]            m_axis_sinr_tdata,
    output logic                              m_axis_sinr_tlast,
    output logic                              dropped_o,
    output logic                              sat_o
);

  // Accumulator and mean formats
  localparam int unsigned LinW = 38;
  localparam int unsigned SumW = 50;
  localparam int unsigned LowW = 25;
  localparam int unsigned HighW = SumW - LowW;
  localparam int unsigned CountW = ToneCountW;
  localparam int unsigned LenW = 6;
  localparam int unsigned MantW = 16;
  localparam int unsigned RatioW = 2 * MantW;
  localparam int unsigned RecipSeedW = 10;
  localparam int unsigned RecipLat = 4;
  localparam int unsigned MeanExpW = 8;
  localparam int unsigned SummaryDepth = 4;
  localparam int unsigned SinrPadW = SinrDataW - MaxStreams * SinrW - RuW - TagW;
  localparam int MeanBias = 38;
  localparam int MeanExpMax = 2 ** SinrExpW - 1;

  // Stages of the mean
  localparam int unsigned FoldStage = 1;
  localparam int unsigned SumStage = 2;
  localparam int unsigned LenStage = 3;
  localparam int unsigned MantStage = 4;
  localparam int unsigned RecipOutStage = SumStage + RecipLat;
  localparam int unsigned RatioStage = RecipOutStage + 1;
  localparam int unsigned PackStage = RatioStage + 1;

  typedef struct packed {
    logic            pkt_last_ru;
    logic [TagW-1:0] tag;
    logic [RuW-1:0]  ru;
  } beat_info_t;

  // SINR TDATA fields
  typedef struct packed {
    logic [SinrPadW-1:0]              pad;
    logic [MaxStreams-1:0][SinrW-1:0] mean;
    logic [RuW-1:0]                   ru;
    logic [TagW-1:0]                  tag;
  } sinr_beat_t;

  function automatic logic [LenW-1:0] bit_length(input logic [SumW-1:0] value);
    logic [LenW-1:0] length;
    length = '0;
    for (int b = 0; b < SumW; b++) begin
      if (value[b]) length = LenW'(b + 1);
    end
    return length;
  endfunction

  // Accumulate the linear SINR of the RU's tones
  logic                              take;
  logic                              close;
  logic                              restart;
  logic [NUM_STREAMS-1:0][ LowW-1:0] acc_low_q;
  logic [NUM_STREAMS-1:0][HighW-1:0] acc_high_q;
  logic [NUM_STREAMS-1:0]            carry_q;
  logic [NUM_STREAMS-1:0][ LowW-1:0] next_low;
  logic [NUM_STREAMS-1:0][HighW-1:0] next_high;
  logic [NUM_STREAMS-1:0]            next_carry;
  logic [     CountW-1:0]            count_q;
  logic [     CountW-1:0]            next_count;

  assign take    = tone_valid_i && sinr_first_i && !reason_is_erasure(reason_i);
  assign close   = tone_valid_i && sinr_first_i && ru_last_i && (reason_i != ReasonDescError);
  assign restart = tone_valid_i && (ru_last_i || last_i);

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      logic [LinW-1:0] linear;
      logic [LowW:0] low_sum;
      logic [SinrExpW-1:0] exponent;
      logic [SinrFracW-1:0] fraction;
      exponent = sinr_i[k][SinrW-1:SinrFracW];
      fraction = sinr_i[k][SinrFracW-1:0];
      linear   = '0;
      if (take && exponent != '0) begin
        linear = LinW'({1'b1, fraction}) << (exponent - SinrExpW'(1));
      end
      low_sum       = (LowW + 1)'(acc_low_q[k]) + (LowW + 1)'(linear[LowW-1:0]);
      next_low[k]   = low_sum[LowW-1:0];
      next_carry[k] = low_sum[LowW];
      next_high[k]  = acc_high_q[k] + HighW'(linear[LinW-1:LowW]) + HighW'(carry_q[k]);
    end
    next_count = count_q + CountW'(take);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_low_q  <= '0;
      acc_high_q <= '0;
      carry_q    <= '0;
      count_q    <= '0;
    end else if (soft_reset_i || restart) begin
      acc_low_q  <= '0;
      acc_high_q <= '0;
      carry_q    <= '0;
      count_q    <= '0;
    end else if (take) begin
      acc_low_q  <= next_low;
      acc_high_q <= next_high;
      carry_q    <= next_carry;
      count_q    <= next_count;
    end else if (carry_q != '0) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        acc_high_q[k] <= acc_high_q[k] + HighW'(carry_q[k]);
      end
      carry_q <= '0;
    end
  end

  // Advance the stage valids
  logic [PackStage:FoldStage] valid_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (soft_reset_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[PackStage-1:FoldStage], close};
    end
  end

  beat_info_t [PackStage:FoldStage] info_q;

  always_ff @(posedge clk) begin
    if (close) info_q[FoldStage] <= '{pkt_last_ru: pkt_last_ru_i, tag: tag_i, ru: ru_i};
  end

  for (genvar s = FoldStage + 1; s <= PackStage; s++) begin : g_info
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) info_q[s] <= info_q[s-1];
    end
  end

  // Capture the closing sums
  logic [NUM_STREAMS-1:0][ LowW-1:0] low_q1;
  logic [NUM_STREAMS-1:0][HighW-1:0] high_q1;
  logic [NUM_STREAMS-1:0]            carry_q1;
  logic [     CountW-1:0]            count_q1;

  always_ff @(posedge clk) begin
    if (close) begin
      low_q1   <= next_low;
      high_q1  <= next_high;
      carry_q1 <= next_carry;
      count_q1 <= next_count;
    end
  end

  // Fold the carries, normalize the count
  logic [NUM_STREAMS-1:0][SumW-1:0] sum_q2;
  logic [       LenW-1:0]           count_len_q2;
  logic                             count_zero_q2;
  logic [      MantW-1:0]           count_norm_q2;

  logic [       LenW-1:0]           count_len;

  assign count_len = bit_length(SumW'(count_q1));

  always_ff @(posedge clk) begin
    if (valid_q[FoldStage]) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        sum_q2[k] <= {high_q1[k] + HighW'(carry_q1[k]), low_q1[k]};
      end
      count_len_q2  <= count_len;
      count_zero_q2 <= count_q1 == '0;
      count_norm_q2 <= MantW'(32'(count_q1) << (MantW - 32'(count_len)));
    end
  end

  // Measure the sums
  logic [NUM_STREAMS-1:0][SumW-1:0] sum_q3;
  logic [NUM_STREAMS-1:0][LenW-1:0] sum_len_q3;
  logic [       LenW-1:0]           count_len_q3;
  logic                             count_zero_q3;

  always_ff @(posedge clk) begin
    if (valid_q[SumStage]) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        sum_len_q3[k] <= bit_length(sum_q2[k]);
      end
      sum_q3        <= sum_q2;
      count_len_q3  <= count_len_q2;
      count_zero_q3 <= count_zero_q2;
    end
  end

  // Invert the normalized count
  logic [MantW-1:0] recip_q6;

  lgm_recip #(
      .IW   (MantW),
      .OW   (MantW),
      .SEEDW(RecipSeedW)
  ) u_recip (
      .clk(clk),
      .x_i(count_norm_q2),
      .r_o(recip_q6)
  );

  // Truncate the sums to 16-bit mantissas
  logic [RecipOutStage:MantStage][NUM_STREAMS-1:0][MantW-1:0] sum_mant_q;
  logic [RatioStage:MantStage][NUM_STREAMS-1:0][LenW-1:0] sum_len_q;
  logic [RatioStage:MantStage][LenW-1:0] count_len_q;
  logic [RatioStage:MantStage] count_zero_q;

  always_ff @(posedge clk) begin
    if (valid_q[LenStage]) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (sum_len_q3[k] >= LenW'(MantW)) begin
          sum_mant_q[MantStage][k] <= MantW'(sum_q3[k] >> (sum_len_q3[k] - LenW'(MantW)));
        end else begin
          sum_mant_q[MantStage][k] <= MantW'(sum_q3[k] << (LenW'(MantW) - sum_len_q3[k]));
        end
      end
      sum_len_q[MantStage]    <= sum_len_q3;
      count_len_q[MantStage]  <= count_len_q3;
      count_zero_q[MantStage] <= count_zero_q3;
    end
  end

  for (genvar s = MantStage + 1; s <= RatioStage; s++) begin : g_delay
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        sum_len_q[s]    <= sum_len_q[s-1];
        count_len_q[s]  <= count_len_q[s-1];
        count_zero_q[s] <= count_zero_q[s-1];
      end
    end
    if (s <= RecipOutStage) begin : g_mant
      always_ff @(posedge clk) begin
        if (valid_q[s-1]) sum_mant_q[s] <= sum_mant_q[s-1];
      end
    end
  end

  // Multiply by the reciprocal
  logic [NUM_STREAMS-1:0][RatioW-1:0] ratio_q7;

  always_ff @(posedge clk) begin
    if (valid_q[RecipOutStage]) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        ratio_q7[k] <= RatioW'(sum_mant_q[RecipOutStage][k]) * RatioW'(recip_q6);
      end
    end
  end

  // Pack the means into 12-bit floats
  logic [NUM_STREAMS-1:0][SinrW-1:0] mean;
  logic [NUM_STREAMS-1:0]            mean_clip;
  logic [NUM_STREAMS-1:0][SinrW-1:0] mean_q8;
  logic                              pack_clip_q8;

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      logic [LenW-1:0] ratio_len;
      logic signed [MeanExpW-1:0] exponent;
      logic [SinrFracW-1:0] fraction;
      ratio_len = bit_length(SumW'(ratio_q7[k]));
      exponent = MeanExpW'(ratio_len) + MeanExpW'(sum_len_q[RatioStage][k])
          - MeanExpW'(count_len_q[RatioStage]) - MeanExpW'(MeanBias);
      fraction = SinrFracW'(ratio_q7[k] >> (ratio_len - LenW'(SinrFracW + 1)));
      mean_clip[k] = 1'b0;
      if (count_zero_q[RatioStage] || sum_len_q[RatioStage][k] == '0) begin
        mean[k] = '0;
      end else if (exponent < MeanExpW'(1)) begin
        mean[k] = {SinrExpW'(1), SinrFracW'(0)};
        mean_clip[k] = 1'b1;
      end else if (exponent > MeanExpW'(MeanExpMax)) begin
        mean[k] = '1;
        mean_clip[k] = 1'b1;
      end else begin
        mean[k] = {exponent[SinrExpW-1:0], fraction};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[RatioStage]) begin
      mean_q8      <= mean;
      pack_clip_q8 <= |mean_clip;
    end
  end

  // Queue the beat, dropping it when the queue is full
  logic                                    fifo_push;
  logic                                    fifo_full;
  logic                                    fifo_empty;
  logic                                    fifo_pop;
  logic       [               SinrDataW:0] fifo_wdata;
  logic       [               SinrDataW:0] fifo_rdata;
  logic       [             SinrDataW-1:0] recent;
  sinr_beat_t                              recent_beat;
  sinr_beat_t                              close_beat;
  sinr_beat_t                              pack_beat;
  logic       [$clog2(SummaryDepth+1)-1:0] fifo_count;

  // Give every unbuilt stream a zero mean
  always_comb begin
    pack_beat      = '0;
    pack_beat.mean = (MaxStreams * SinrW)'(mean_q8);
    pack_beat.ru   = info_q[PackStage].ru;
    pack_beat.tag  = info_q[PackStage].tag;
  end

  assign fifo_push  = valid_q[PackStage] && !fifo_full;
  assign fifo_wdata = {info_q[PackStage].pkt_last_ru, pack_beat};

  lgm_fifo #(
      .DEPTH(SummaryDepth),
      .WIDTH(SinrDataW + 1)
  ) u_fifo (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(soft_reset_i),
      .push_i (fifo_push),
      .wdata_i(fifo_wdata),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .rdata_o(fifo_rdata),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  // Close a cut packet with its tag
  assign recent_beat = sinr_beat_t'(recent);

  always_comb begin
    close_beat     = '0;
    close_beat.tag = recent_beat.tag;
  end

  lgm_demap_out #(
      .DW(SinrDataW)
  ) u_out (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .soft_reset_i (soft_reset_i),
      .fifo_empty_i (fifo_empty),
      .fifo_data_i  (fifo_rdata[SinrDataW-1:0]),
      .fifo_last_i  (fifo_rdata[SinrDataW]),
      .fifo_pop_o   (fifo_pop),
      .recent_data_o(recent),
      .close_data_i (close_beat),
      .m_tvalid_o   (m_axis_sinr_tvalid),
      .m_tready_i   (m_axis_sinr_tready),
      .m_tdata_o    (m_axis_sinr_tdata),
      .m_tlast_o    (m_axis_sinr_tlast)
  );

  // Report drops and clamped means
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_o <= 1'b0;
      sat_o     <= 1'b0;
    end else begin
      dropped_o <= valid_q[PackStage] && fifo_full;
      sat_o     <= valid_q[PackStage] && pack_clip_q8;
    end
  end

  logic unused_count;
  assign unused_count = ^{fifo_count, recent_beat.pad, recent_beat.mean, recent_beat.ru};

endmodule
