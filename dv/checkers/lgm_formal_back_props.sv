// Back-end properties in simulation
module lgm_formal_back_props
  import lgm_pkg::*;
  import lgm_formal_back_pkg::*;
#(
    parameter int unsigned WORD_STAGE = lgm_back_pkg::EqReadStage + WbufRdLat
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic eq_valid_i,
    input eq_job_t eq_job_i,
    input logic word_stage_valid,
    input logic [WordW-1:0] word_i,
    input logic word_invalid_i,
    input logic fifo_push,
    input logic fifo_full,
    input logic [$clog2(LlrFifoDepth+1)-1:0] fifo_count,
    input logic fifo_pop,
    input logic load_close,
    input logic out_valid,
    input logic llr_tvalid,
    input logic llr_tready,
    input logic [LlrDataW-1:0] llr_tdata,
    input logic [LlrUserW-1:0] llr_tuser,
    input logic llr_tlast
);

  typedef struct packed {
    logic               last;
    logic [3:0]         reason;
    logic [TagW-1:0]    tag;
    logic [SymbolW-1:0] symbol;
    logic [ToneW-1:0]   tone;
  } tone_t;

  logic  active;
  logic  close_q;
  logic  out_real;
  logic  tone_out;
  user_t user;

  assign active   = rst_ni && !soft_reset_i;
  assign out_real = out_valid && !close_q;
  assign tone_out = llr_tvalid && llr_tready && !close_q;
  assign user     = user_t'(llr_tuser);

  // Mark a closing beat in the output register
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) close_q <= 1'b0;
    else if (load_close) close_q <= 1'b1;
    else if (fifo_pop || llr_tready) close_q <= 1'b0;
  end

  // Queue the tones in order with their word reasons
  tone_t jobs[$];
  logic [3:0] words[$];
  tone_t expected;
  logic [3:0] expected_word;
  logic queued;

  assign queued = (jobs.size() != 0) && (words.size() != 0);
  assign expected = (jobs.size() != 0) ? jobs[0] : '0;
  assign expected_word = (words.size() != 0) ? words[0] : '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs.delete();
      words.delete();
    end else if (soft_reset_i) begin
      // Keep only the tone that stays in the output register
      if (out_real && !llr_tready && queued) begin
        while (jobs.size() > 1) void'(jobs.pop_back());
        while (words.size() > 1) void'(words.pop_back());
      end else begin
        jobs.delete();
        words.delete();
      end
    end else begin
      if (tone_out && queued) begin
        void'(jobs.pop_front());
        void'(words.pop_front());
      end
      if (eq_valid_i) begin
        jobs.push_back('{last: eq_job_i.last, reason: eq_job_i.reason, tag: eq_job_i.tag,
                       symbol: eq_job_i.symbol, tone: eq_job_i.tone});
      end
      if (word_stage_valid) words.push_back(word_reason(word_i, word_invalid_i));
    end
  end

  // Count the tones past the fixed-latency stages
  logic [7:0] past_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) past_q <= '0;
    else if (soft_reset_i) past_q <= 8'(out_real && !llr_tready);
    else past_q <= past_q + 8'(fifo_push && !fifo_full) - 8'(tone_out);
  end

  back_conserve :
  assert property (@(posedge clk) disable iff (!active) past_q == 8'(fifo_count) + 8'(out_real))
  else $error("lgm_formal_back_props: %0d tones past the stages, other count inside", past_q);

  // Tones leave once and in order
  back_no_extra :
  assert property (@(posedge clk) disable iff (!active) tone_out |-> queued)
  else $error("lgm_formal_back_props: LLR beat without a tone inside");

  back_no_drop :
  assert property (@(posedge clk) disable iff (!active) fifo_push |-> !fifo_full)
  else $error("lgm_formal_back_props: LLR FIFO full at a push");

  back_order :
  assert property (@(posedge clk) disable iff (!active) tone_out && queued
      |-> (user.tone == expected.tone) && (user.symbol == expected.symbol)
          && (user.tag == expected.tag) && (llr_tlast == expected.last))
  else
    $error(
        "lgm_formal_back_props: beat tone %0d symbol %0d tag %0d, expected %0d %0d %0d",
        user.tone,
        user.symbol,
        user.tag,
        expected.tone,
        expected.symbol,
        expected.tag
    );

  // Erased tones carry their reason and zero LLRs
  erase_reason :
  assert property (@(posedge clk) disable iff (!active) tone_out && queued
      |-> user.reason == combine(
      expected.reason, expected_word
  ))
  else
    $error(
        "lgm_formal_back_props: reason %0d, expected %0d",
        user.reason,
        combine(
            expected.reason, expected_word
        )
    );

  erase_zero :
  assert property (@(posedge clk) disable iff (!active) tone_out && reason_is_erasure(
      user.reason
  ) |-> llr_tdata == '0)
  else $error("lgm_formal_back_props: erased tone with nonzero LLRs");

endmodule

bind tb_lgm_back lgm_formal_back_props u_lgm_formal_back_props (
    .clk             (clk),
    .rst_ni          (rst_ni),
    .soft_reset_i    (u_eq.soft_reset_i),
    .eq_valid_i      (u_eq.seq_eq_valid_i),
    .eq_job_i        (u_eq.seq_eq_job_i),
    .word_stage_valid(u_eq.valid_q[lgm_back_pkg::EqReadStage+WbufRdLat]),
    .word_i          (u_eq.wbuf_eq_rd_data_i),
    .word_invalid_i  (u_eq.wbuf_eq_rd_invalid_i),
    .fifo_push       (u_demap.valid_q[9]),
    .fifo_full       (u_demap.llr_fifo_full),
    .fifo_count      (u_demap.llr_fifo_count),
    .fifo_pop        (u_demap.llr_fifo_pop),
    .load_close      (u_demap.u_llr_out.load_close),
    .out_valid       (u_demap.u_llr_out.out_valid_q),
    .llr_tvalid      (u_demap.m_axis_llr_tvalid),
    .llr_tready      (u_demap.m_axis_llr_tready),
    .llr_tdata       (u_demap.m_axis_llr_tdata),
    .llr_tuser       (u_demap.m_axis_llr_tuser),
    .llr_tlast       (u_demap.m_axis_llr_tlast)
);
