// Reach covers of the bounded proofs
module lgm_formal_packet_cover
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned PACKET_TONES = 16,
    parameter int unsigned FOLLOW = 0,
    parameter bit ERASE_COVERS = 1'b1
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic desc_new_valid,
    input logic desc_new_malformed,
    input logic [SlotW-1:0] tail_slot,
    input logic take,
    input logic [SlotW-1:0] take_slot,
    input logic take_last,
    input logic job_busy,
    input chest_job_t job,
    input logic job_tone,
    input logic job_done,
    input logic job_flush,
    input logic wr_valid,
    input logic [0:0] wr_bank,
    input logic wr_eoj,
    input logic flush_done,
    input logic eq_valid_i,
    input eq_job_t eq_job_i,
    input logic prior_clean_i,
    output logic clean_done_o
);

  localparam int unsigned CountW = $clog2(PACKET_TONES + 1) + 1;

  logic [1:0] desc_count_q;
  logic seen_q;
  logic bad_q;
  logic [SlotW-1:0] slot_q;
  logic [CountW-1:0] est_count_q;
  logic est_end_q;
  logic [0:0] est_bank_q;
  logic weights_q;
  logic [CountW-1:0] data_count_q;
  logic data_closed_q;
  logic [CountW-1:0] out_count_q;
  logic out_closed_q;
  logic out_erased_q;
  logic out_desc_error_q;
  logic drop_done_q;
  logic flush_closed_q;
  logic flush_tone_q;
  logic clean_done_q;
  logic own_job;
  logic own_out;
  logic last_out;
  logic clean_end;
  logic malformed_end;

  assign own_job  = seen_q && job_busy && (job.role == RoleCompute) && (job.ctx == CtxW'(slot_q));
  assign own_out  = seen_q && !out_closed_q && eq_valid_i && (eq_job_i.ctx == CtxW'(slot_q));
  assign last_out = own_out && eq_job_i.last && (out_count_q == CountW'(PACKET_TONES - 1));

  // Close a whole clean packet or a whole malformed packet
  assign clean_end = !bad_q && last_out && !reason_is_erasure(eq_job_i.reason) && !out_erased_q
      && weights_q && (est_count_q == CountW'(PACKET_TONES))
      && (data_count_q == CountW'(PACKET_TONES)) && data_closed_q;
  assign malformed_end = bad_q && last_out && (eq_job_i.reason == ReasonDescError)
      && out_desc_error_q && drop_done_q && (data_count_q == CountW'(PACKET_TONES))
      && data_closed_q;
  assign clean_done_o = clean_done_q;

  // Follow the chosen packet after a reset through estimates, data and issue
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_count_q     <= '0;
      clean_done_q     <= 1'b0;
      seen_q           <= 1'b0;
      bad_q            <= 1'b0;
      slot_q           <= '0;
      est_count_q      <= '0;
      est_end_q        <= 1'b0;
      est_bank_q       <= '0;
      weights_q        <= 1'b0;
      data_count_q     <= '0;
      data_closed_q    <= 1'b0;
      out_count_q      <= '0;
      out_closed_q     <= 1'b0;
      out_erased_q     <= 1'b0;
      out_desc_error_q <= 1'b1;
      drop_done_q      <= 1'b0;
      flush_closed_q   <= 1'b0;
      flush_tone_q     <= 1'b0;
    end else if (soft_reset_i) begin
      desc_count_q     <= '0;
      clean_done_q     <= 1'b0;
      seen_q           <= 1'b0;
      est_count_q      <= '0;
      est_end_q        <= 1'b0;
      weights_q        <= 1'b0;
      data_count_q     <= '0;
      data_closed_q    <= 1'b0;
      out_count_q      <= '0;
      out_closed_q     <= 1'b0;
      out_erased_q     <= 1'b0;
      out_desc_error_q <= 1'b1;
      drop_done_q      <= 1'b0;
      flush_closed_q   <= 1'b0;
      flush_tone_q     <= 1'b0;
    end else begin
      if (desc_new_valid && (desc_count_q != '1)) desc_count_q <= desc_count_q + 2'd1;
      if (desc_new_valid && !seen_q && (desc_count_q == 2'(FOLLOW))) begin
        seen_q <= 1'b1;
        bad_q  <= desc_new_malformed;
        slot_q <= tail_slot;
      end
      if (clean_end) clean_done_q <= 1'b1;

      // Count estimate tones and the end of job at the weight store
      if (own_job && job_tone) est_count_q <= est_count_q + CountW'(1);
      if (own_job && job_done) begin
        est_end_q  <= 1'b1;
        est_bank_q <= job.bank;
      end
      if (seen_q && job_busy && job_done && (job.role == RoleDrop) && (job.ctx == CtxW'(slot_q))) begin
        drop_done_q <= 1'b1;
      end
      if (est_end_q && wr_valid && wr_eoj && (wr_bank == est_bank_q)) weights_q <= 1'b1;

      // Count data beats up to TLAST and tones issued up to last
      if (seen_q && !data_closed_q && take && (take_slot == slot_q)) begin
        data_count_q  <= data_count_q + CountW'(1);
        data_closed_q <= take_last;
      end
      if (own_out) begin
        out_count_q  <= out_count_q + CountW'(1);
        out_closed_q <= eq_job_i.last;
        if (reason_is_erasure(eq_job_i.reason)) out_erased_q <= 1'b1;
        if (eq_job_i.reason != ReasonDescError) out_desc_error_q <= 1'b0;
      end

      // Note a job closed by a flush and a flushed tone
      if (job_busy && job_done && job_flush) flush_closed_q <= 1'b1;
      if (flush_closed_q && eq_valid_i && (eq_job_i.reason == ReasonFlush)) flush_tone_q <= 1'b1;
    end
  end

  // Reach a whole clean packet, a whole malformed packet and a flush that closed a job
  if (FOLLOW == 0) begin : g_first
    always @(posedge clk) begin
      if (rst_ni && !soft_reset_i) begin
        cover_packet : cover (clean_end);
      end
      if (ERASE_COVERS && rst_ni && !soft_reset_i) begin
        cover_malformed : cover (malformed_end);
        cover_flush_close : cover (flush_closed_q && flush_tone_q && flush_done);
      end
    end
  end

  // Reach a whole malformed packet behind a whole clean one
  if (ERASE_COVERS && (FOLLOW != 0)) begin : g_next
    always @(posedge clk) begin
      if (rst_ni && !soft_reset_i) begin
        cover_malformed_next : cover (prior_clean_i && malformed_end);
      end
    end
  end

endmodule

bind lgm_formal_top lgm_formal_packet_cover #(
    .PACKET_TONES(MAX_TONES),
    .ERASE_COVERS(ENV_MODE == 0)
) u_packet_cover (
    .clk               (clk),
    .rst_ni            (rst_ni),
    .soft_reset_i      (soft_reset_i),
    .desc_new_valid    (u_seq.desc_new_valid),
    .desc_new_malformed(u_seq.u_snap.desc_new_malformed),
    .tail_slot         (u_seq.u_ctx.tail_slot),
    .take              (u_seq.u_data.take),
    .take_slot         (u_seq.u_data.beat_entry.slot),
    .take_last         (u_seq.u_data.beat_entry.last),
    .job_busy          (job_busy_q),
    .job               (job_q),
    .job_tone          (job_tone),
    .job_done          (job_done),
    .job_flush         (job_flush_q),
    .wr_valid          (wgen_wbuf_wr_valid),
    .wr_bank           (wgen_wbuf_wr_bank),
    .wr_eoj            (wgen_wbuf_wr_eoj),
    .flush_done        (u_seq.u_ctx.flush_done),
    .eq_valid_i        (seq_eq_valid),
    .eq_job_i          (seq_eq_job),
    .prior_clean_i     (1'b0),
    .clean_done_o      ()
);

bind lgm_formal_top lgm_formal_packet_cover #(
    .PACKET_TONES(MAX_TONES),
    .FOLLOW      (1),
    .ERASE_COVERS(ENV_MODE == 0)
) u_next_cover (
    .clk               (clk),
    .rst_ni            (rst_ni),
    .soft_reset_i      (soft_reset_i),
    .desc_new_valid    (u_seq.desc_new_valid),
    .desc_new_malformed(u_seq.u_snap.desc_new_malformed),
    .tail_slot         (u_seq.u_ctx.tail_slot),
    .take              (u_seq.u_data.take),
    .take_slot         (u_seq.u_data.beat_entry.slot),
    .take_last         (u_seq.u_data.beat_entry.last),
    .job_busy          (job_busy_q),
    .job               (job_q),
    .job_tone          (job_tone),
    .job_done          (job_done),
    .job_flush         (job_flush_q),
    .wr_valid          (wgen_wbuf_wr_valid),
    .wr_bank           (wgen_wbuf_wr_bank),
    .wr_eoj            (wgen_wbuf_wr_eoj),
    .flush_done        (u_seq.u_ctx.flush_done),
    .eq_valid_i        (seq_eq_valid),
    .eq_job_i          (seq_eq_job),
    .prior_clean_i     (u_packet_cover.clean_done_o),
    .clean_done_o      ()
);
