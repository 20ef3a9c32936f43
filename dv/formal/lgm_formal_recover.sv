// Recovery after a malformed descriptor proof
module lgm_formal_recover
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned RECOVER_BOUND = 64
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic flush_i,
    input logic beat_i,
    input logic desc_new_valid,
    input logic desc_new_malformed,
    input logic [SlotW-1:0] tail_slot,
    input logic free_bank_valid,
    input logic job_valid_i,
    input chest_job_t job_i,
    input logic job_ready_i,
    input logic close_i,
    input logic [SlotW-1:0] close_slot_i,
    input logic job_busy,
    input logic job_done,
    input logic verdict_pending,
    input logic verdict_valid,
    input logic bg_valid_i,
    input logic bg_ready_i,
    input logic bg_busy,
    input logic bg_done
);

  localparam int unsigned WaitW = 7;

  logic after_bad_q;
  logic target_q;
  logic [SlotW-1:0] target_slot_q;
  logic beat_q;
  logic window_q;
  logic [WaitW-1:0] wait_q;
  logic [2:0] done_wait_q;
  logic [2:0] verdict_wait_q;
  logic [2:0] bg_wait_q;
  logic target_job;
  logic target_taken;
  logic window_start;

  assign target_job   = target_q && job_valid_i && (job_i.ctx == CtxW'(target_slot_q));
  assign target_taken = (target_job && job_ready_i)
      || (target_q && close_i && (close_slot_i == target_slot_q));
  assign window_start = target_q && (beat_q || beat_i) && free_bank_valid;

  // Pick the packet after a malformed one and open its window
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      after_bad_q   <= 1'b0;
      target_q      <= 1'b0;
      target_slot_q <= '0;
      beat_q        <= 1'b0;
      window_q      <= 1'b0;
      wait_q        <= '0;
    end else if (soft_reset_i || flush_i) begin
      after_bad_q <= 1'b0;
      target_q    <= 1'b0;
      beat_q      <= 1'b0;
      window_q    <= 1'b0;
      wait_q      <= '0;
    end else begin
      if (desc_new_valid) begin
        after_bad_q <= desc_new_malformed;
        if (after_bad_q && !target_q) begin
          target_q      <= 1'b1;
          target_slot_q <= tail_slot;
        end
      end
      if (target_q && beat_i) beat_q <= 1'b1;
      if (window_start) window_q <= 1'b1;
      if (window_q || window_start) wait_q <= wait_q + WaitW'(1);
      if (target_taken) begin
        target_q <= 1'b0;
        beat_q   <= 1'b0;
        window_q <= 1'b0;
        wait_q   <= '0;
      end
    end
  end

  // Time the answers of ingest, track and the build inside the window
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wait_q    <= '0;
      verdict_wait_q <= '0;
      bg_wait_q      <= '0;
    end else begin
      done_wait_q <= (window_q && job_busy && !job_done) ? done_wait_q + 3'd1 : '0;
      verdict_wait_q <= (window_q && verdict_pending && !verdict_valid) ? verdict_wait_q + 3'd1 : '0;
      bg_wait_q <= (window_q && bg_busy && !bg_done) ? bg_wait_q + 3'd1 : '0;
    end
  end

  // Assume that ingest takes the target job only with its beat, and every job at once after it
  always @(posedge clk) begin
    if (rst_ni && window_q) begin
      assume (!job_valid_i || job_busy || job_ready_i);
      assume (done_wait_q < 3'd2);
      assume (verdict_wait_q < 3'd4);
      assume (!bg_valid_i || bg_busy || bg_ready_i);
      assume (bg_wait_q < 3'd4);
    end
    if (rst_ni && target_job && !beat_q && !beat_i) assume (!job_ready_i);
  end

  // Check the bound
  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i) recover_bound : assert (wait_q < WaitW'(RECOVER_BOUND));
  end

endmodule

bind lgm_formal_top lgm_formal_recover u_recover (
    .clk               (clk),
    .rst_ni            (rst_ni),
    .soft_reset_i      (soft_reset_i),
    .flush_i           (flush_i),
    .beat_i            (est_beat_i),
    .desc_new_valid    (u_seq.desc_new_valid && !soft_reset_i),
    .desc_new_malformed(u_seq.u_snap.desc_new_malformed),
    .tail_slot         (u_seq.u_ctx.tail_slot),
    .free_bank_valid   (u_seq.u_bind.free_bank_valid),
    .job_valid_i       (seq_ingest_job_valid),
    .job_i             (seq_ingest_job),
    .job_ready_i       (ingest_seq_job_ready),
    .close_i           (u_seq.cand_close),
    .close_slot_i      (u_seq.est_ptr_q),
    .job_busy          (job_busy_q),
    .job_done          (job_done),
    .verdict_pending   (verdict_pending_q),
    .verdict_valid     (track_seq_verdict_valid),
    .bg_valid_i        (seq_ingest_bg_valid),
    .bg_ready_i        (ingest_seq_bg_ready),
    .bg_busy           (bg_busy_q),
    .bg_done           (bg_done)
);
