// Back-end erasure and order proof
module lgm_formal_back
  import lgm_pkg::*;
  import lgm_formal_back_pkg::*;
#(
    parameter int unsigned EQ_STAGES = lgm_back_pkg::EqLatency,
    parameter int unsigned DEMAP_STAGES = lgm_back_pkg::DemapLatency,
    parameter int unsigned WORD_STAGE = lgm_back_pkg::EqReadStage + WbufRdLat
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic choose_i,
    input logic eq_valid_i,
    input eq_job_t eq_job_i,
    input logic [WordW-1:0] word_i,
    input logic word_invalid_i,
    input logic [EQ_STAGES:1] eq_stage_valid,
    input logic [EQ_STAGES:1][51:0] eq_stage_info,
    input logic [WordW-1:0] eq_word,
    input logic eq_word_invalid,
    input logic [DEMAP_STAGES:1] demap_stage_valid,
    input logic [DEMAP_STAGES:1][43:0] demap_stage_info,
    input logic [LlrDataW+LlrUserW:0] fifo_wdata,
    input logic fifo_pop,
    input logic [LlrDataW+LlrUserW:0] fifo_rdata,
    input logic [$clog2(LlrFifoDepth+1)-1:0] fifo_count,
    input logic [$clog2(LlrFifoDepth)-1:0] wr_ptr,
    input logic [$clog2(LlrFifoDepth)-1:0] rd_ptr,
    input logic [$clog2(LlrFifoDepth+1)-1:0] ram_count,
    input logic read_pending,
    input logic [1:0] head_count,
    input logic [1:0][LlrDataW+LlrUserW:0] head_data,
    input logic [LlrDataW+LlrUserW:0] ram_rdata,
    input logic ram_write,
    input logic ram_read,
    input logic load_close,
    input logic out_valid,
    input logic llr_tvalid,
    input logic llr_tready,
    input logic [LlrDataW-1:0] llr_tdata,
    input logic [LlrUserW-1:0] llr_tuser,
    input logic llr_tlast
);

  localparam int unsigned Stages = EQ_STAGES + DEMAP_STAGES;
  localparam int unsigned AgeW = $clog2(Stages + 2);
  localparam int unsigned PendW = 8;
  localparam int unsigned BeatW = LlrDataW + LlrUserW + 1;

  // Tone fields as the stages carry them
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
  } eq_info_t;

  typedef struct packed {
    logic               last;
    logic [3:0]         reason;
    logic [RuW-1:0]     ru;
    logic [2:0]         nstreams;
    logic [3:0]         bits;
    logic [TagW-1:0]    tag;
    logic [SymbolW-1:0] symbol;
    logic [ToneW-1:0]   tone;
  } demap_info_t;

  logic active;
  logic out_fire;
  logic tone_out;
  logic close_q;
  logic out_real;

  assign active = rst_ni && !soft_reset_i;
  assign out_fire = llr_tvalid && llr_tready;
  assign out_real = out_valid && !close_q;
  assign tone_out = out_fire && !close_q;

  // Mark a closing beat in the output register, which no input tone caused
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) close_q <= 1'b0;
    else if (load_close) close_q <= 1'b1;
    else if (fifo_pop || llr_tready) close_q <= 1'b0;
  end

  // Count the tones past the fixed-latency stages, which move one stage every cycle
  logic [Stages:1] stage_valid;
  logic push;
  logic [PendW-1:0] pending_q;
  logic [PendW-1:0] stored;

  assign stage_valid = {demap_stage_valid, eq_stage_valid};
  assign push = demap_stage_valid[DEMAP_STAGES] && (fifo_count != 7'(LlrFifoDepth));
  assign stored = PendW'(fifo_count) + PendW'(out_real);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) pending_q <= '0;
    else if (soft_reset_i) pending_q <= PendW'(out_real && !llr_tready);
    else pending_q <= pending_q + PendW'(push) - PendW'(tone_out);
  end

  // Follow one chosen tone
  logic taken_q;
  logic in_pipe_q;
  logic in_out_q;
  logic [AgeW-1:0] age_q;
  logic [PendW-1:0] ahead_q;
  logic [3:0] job_reason_q;
  logic [3:0] word_reason_q;
  logic [3:0] expect_q;
  logic last_q;
  logic [TagW-1:0] tag_q;
  logic [SymbolW-1:0] symbol_q;
  logic [ToneW-1:0] tone_q;

  logic capture;
  logic push_tracked;
  logic in_fifo;
  logic fifo_leave;
  logic [BeatW-1:0] fifo_word;
  logic leave;
  logic [$clog2(LlrFifoDepth+1)-1:0] fifo_ahead;

  assign capture = eq_valid_i && choose_i && !taken_q;
  assign push_tracked = in_pipe_q && (age_q == AgeW'(Stages)) && !soft_reset_i;

  assign leave = in_out_q && tone_out;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q   <= 1'b0;
      in_pipe_q <= 1'b0;
      in_out_q  <= 1'b0;
      age_q     <= '0;
      ahead_q   <= '0;
    end else if (soft_reset_i) begin
      taken_q   <= 1'b0;
      in_pipe_q <= 1'b0;
      in_out_q  <= 1'b0;
      age_q     <= '0;
    end else begin
      if (capture) begin
        taken_q   <= 1'b1;
        in_pipe_q <= 1'b1;
        age_q     <= AgeW'(1);
      end else begin
        if (in_pipe_q) age_q <= age_q + AgeW'(1);
        if (push_tracked) begin
          in_pipe_q <= 1'b0;
          ahead_q   <= stored - PendW'(tone_out);
        end else if ((in_fifo || in_out_q) && tone_out && !leave) begin
          ahead_q <= ahead_q - PendW'(1);
        end
        if (fifo_leave) in_out_q <= 1'b1;
        else if (leave) in_out_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      job_reason_q <= eq_job_i.reason;
      last_q       <= eq_job_i.last;
      tag_q        <= eq_job_i.tag;
      symbol_q     <= eq_job_i.symbol;
      tone_q       <= eq_job_i.tone;
    end
    if (in_pipe_q && (age_q == AgeW'(WORD_STAGE))) begin
      word_reason_q <= word_reason(word_i, word_invalid_i);
      expect_q      <= combine(job_reason_q, word_reason(word_i, word_invalid_i));
    end
  end

  lgm_formal_fifo_track #(
      .DEPTH(LlrFifoDepth),
      .WIDTH(BeatW)
  ) u_fifo_track (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .clear_i       (soft_reset_i),
      .track_i       (push_tracked),
      .push_i        (demap_stage_valid[DEMAP_STAGES]),
      .wdata_i       (fifo_wdata),
      .pop_i         (fifo_pop),
      .rdata_i       (fifo_rdata),
      .count_i       (fifo_count),
      .wr_ptr_i      (wr_ptr),
      .rd_ptr_i      (rd_ptr),
      .ram_count_i   (ram_count),
      .read_pending_i(read_pending),
      .head_count_i  (head_count),
      .head_data_i   (head_data),
      .ram_rdata_i   (ram_rdata),
      .ram_write_i   (ram_write),
      .ram_read_i    (ram_read),
      .inside_o      (in_fifo),
      .leave_o       (fifo_leave),
      .ahead_o       (fifo_ahead),
      .word_o        (fifo_word)
  );

  // Check the chosen tone on its way
  eq_info_t stage_eq;
  demap_info_t stage_demap;
  user_t push_user;
  user_t out_user;

  assign push_user = user_t'(fifo_wdata[LlrDataW+:LlrUserW]);
  assign out_user  = user_t'(llr_tuser);

  always_comb begin
    stage_eq = '0;
    stage_demap = '0;
    for (int s = 1; s <= EQ_STAGES; s++) begin
      if (AgeW'(s) == age_q) stage_eq = eq_info_t'(eq_stage_info[s]);
    end
    for (int s = 1; s <= DEMAP_STAGES; s++) begin
      if (AgeW'(s + EQ_STAGES) == age_q) stage_demap = demap_info_t'(demap_stage_info[s]);
    end
  end

  always @(posedge clk) begin
    if (active) begin
      back_conserve : assert (pending_q == stored);
      back_track_one :
      assert (((32'(in_pipe_q) + 32'(in_fifo) + 32'(in_out_q)) <= 32'd1)
              && (taken_q || !(in_pipe_q || in_fifo || in_out_q)));
      if (in_pipe_q) begin
        back_track_age : assert ((age_q >= AgeW'(1)) && (age_q <= AgeW'(Stages)) && stage_valid[age_q]);
        if (age_q <= AgeW'(EQ_STAGES)) begin
          back_track_eq :
          assert ((stage_eq.tag == tag_q) && (stage_eq.symbol == symbol_q)
                  && (stage_eq.tone == tone_q) && (stage_eq.last == last_q)
                  && (stage_eq.reason == ((age_q > AgeW'(WORD_STAGE + 1)) ? expect_q : job_reason_q)));
        end else begin
          back_track_demap :
          assert ((stage_demap.tag == tag_q) && (stage_demap.symbol == symbol_q)
                  && (stage_demap.tone == tone_q) && (stage_demap.last == last_q)
                  && (stage_demap.reason == expect_q));
        end
        if (age_q == AgeW'(WORD_STAGE + 1)) begin
          back_track_word :
          assert ((word_reason(eq_word, eq_word_invalid) == word_reason_q)
                  && (expect_q == combine(job_reason_q, word_reason_q)));
        end
        if (age_q == AgeW'(Stages)) begin
          back_track_push :
          assert ((push_user.tag == tag_q) && (push_user.symbol == symbol_q)
                  && (push_user.tone == tone_q) && (fifo_wdata[BeatW-1] == last_q)
                  && (push_user.reason == expect_q)
                  && (!reason_is_erasure(expect_q) || (fifo_wdata[LlrDataW-1:0] == '0)));
        end
      end
      if (in_fifo) begin
        back_track_fifo :
        assert ((ahead_q == PendW'(out_real) + PendW'(fifo_ahead))
                && (user_t'(fifo_word[LlrDataW+:LlrUserW]).tag == tag_q)
                && (user_t'(fifo_word[LlrDataW+:LlrUserW]).symbol == symbol_q)
                && (user_t'(fifo_word[LlrDataW+:LlrUserW]).tone == tone_q)
                && (user_t'(fifo_word[LlrDataW+:LlrUserW]).reason == expect_q)
                && (fifo_word[BeatW-1] == last_q)
                && (!reason_is_erasure(expect_q) || (fifo_word[LlrDataW-1:0] == '0)));
      end
      if (in_out_q) begin
        back_track_out :
        assert ((ahead_q == '0) && out_real && (out_user.tag == tag_q)
                && (out_user.symbol == symbol_q) && (out_user.tone == tone_q)
                && (llr_tlast == last_q) && (out_user.reason == expect_q)
                && (!reason_is_erasure(expect_q) || (llr_tdata == '0)));
      end
    end
  end

  // Check the tones that leave
  always @(posedge clk) begin
    if (active) begin
      if (tone_out) back_no_extra : assert (pending_q != '0);
      if (tone_out && (in_fifo || in_out_q) && (ahead_q == '0)) begin
        back_order :
        assert (in_out_q && (out_user.tag == tag_q) && (out_user.symbol == symbol_q)
                && (out_user.tone == tone_q) && (llr_tlast == last_q));
        erase_reason : assert (out_user.reason == expect_q);
        erase_zero : assert (!reason_is_erasure(out_user.reason) || (llr_tdata == '0));
      end
    end
  end

endmodule

bind lgm_formal_back_top lgm_formal_back u_back (
    .clk              (clk),
    .rst_ni           (rst_ni),
    .soft_reset_i     (soft_reset_i),
    .choose_i         (choose_i),
    .eq_valid_i       (seq_eq_valid),
    .eq_job_i         (job_i),
    .word_i           (word_i),
    .word_invalid_i   (word_invalid_i),
    .eq_stage_valid   (u_eq.valid_q),
    .eq_stage_info    (u_eq.info_q),
    .eq_word          (u_eq.word_q8),
    .eq_word_invalid  (u_eq.invalid_q8),
    .demap_stage_valid(u_demap.valid_q),
    .demap_stage_info (u_demap.info_q),
    .fifo_wdata       (u_demap.u_llr_fifo.wdata_i),
    .fifo_pop         (u_demap.llr_fifo_pop),
    .fifo_rdata       (u_demap.llr_fifo_rdata),
    .fifo_count       (u_demap.u_llr_fifo.count_o),
    .wr_ptr           (u_demap.u_llr_fifo.g_ram.wr_ptr),
    .rd_ptr           (u_demap.u_llr_fifo.g_ram.rd_ptr),
    .ram_count        (u_demap.u_llr_fifo.g_ram.ram_count),
    .read_pending     (u_demap.u_llr_fifo.g_ram.read_pending),
    .head_count       (u_demap.u_llr_fifo.g_ram.head_count),
    .head_data        (u_demap.u_llr_fifo.g_ram.head_data),
    .ram_rdata        (u_demap.u_llr_fifo.g_ram.ram_rdata),
    .ram_write        (u_demap.u_llr_fifo.g_ram.ram_write),
    .ram_read         (u_demap.u_llr_fifo.g_ram.ram_read),
    .load_close       (u_demap.u_llr_out.load_close),
    .out_valid        (u_demap.u_llr_out.out_valid_q),
    .llr_tvalid       (m_axis_llr_tvalid),
    .llr_tready       (llr_ready_i),
    .llr_tdata        (m_axis_llr_tdata),
    .llr_tuser        (m_axis_llr_tuser),
    .llr_tlast        (m_axis_llr_tlast)
);
