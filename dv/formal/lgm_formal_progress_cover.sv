// Reach covers of the progress proof
module lgm_formal_progress_cover
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic flush_i,
    input logic [NumRuTables-1:0] ru_written_i,
    input logic desc_new_valid,
    input logic desc_new_malformed,
    input chest_status_t job_status,
    input logic [SlotW-1:0] tail_slot,
    input ctx_snap_t [NumContexts-1:0] snap,
    input logic job_valid_i,
    input logic job_ready_i,
    input chest_job_t job_i,
    input logic verdict_valid_i,
    input verdict_t verdict_i,
    input logic bg_done,
    input logic bg_abort_seen,
    input logic [0:0] bg_bank,
    input logic eq_valid_i,
    input eq_job_t eq_job_i
);

  logic [NumContexts-1:0] tripped_q;
  logic [NumContexts-1:0] fills_own_q;
  logic [NumContexts-1:0] handover_q;
  logic [SlotW-1:0] detect_slot_q;
  logic built_q;
  logic [0:0] built_bank_q;
  logic job_take;
  logic [SlotW-1:0] job_slot;
  logic [SlotW-1:0] out_slot;
  policy_e out_policy;

  assign job_take   = job_valid_i && job_ready_i;
  assign job_slot   = SlotW'(job_i.ctx);
  assign out_slot   = SlotW'(eq_job_i.ctx);
  assign out_policy = snap[out_slot].desc.policy;

  // Leave out resets, flushes, table writes and framing errors to shorten the search for a witness
  always @(posedge clk) begin
    assume (!soft_reset_i && !flush_i && (ru_written_i == '0));
    assume (!desc_new_malformed);
    assume (!job_status.closed_by_tag && !job_status.early_last && !job_status.order_error
            && !job_status.range_error && !job_status.extra_beats);
  end

  // Note the kind of every reuse job, the bank each build finished and every trip
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tripped_q     <= '0;
      fills_own_q   <= '0;
      handover_q    <= '0;
      detect_slot_q <= '0;
      built_q       <= 1'b0;
      built_bank_q  <= '0;
    end else if (soft_reset_i) begin
      tripped_q   <= '0;
      fills_own_q <= '0;
      handover_q  <= '0;
      built_q     <= 1'b0;
    end else begin
      if (desc_new_valid) begin
        tripped_q[tail_slot]   <= 1'b0;
        fills_own_q[tail_slot] <= 1'b0;
        handover_q[tail_slot]  <= 1'b0;
      end
      if (job_take && job_i.detect) begin
        detect_slot_q <= job_slot;
        fills_own_q[job_slot] <= job_i.role == RoleCompute;
        handover_q[job_slot]  <= (job_i.role == RoleDetect) && built_q
            && (job_i.bank == built_bank_q);
      end
      if (verdict_valid_i && verdict_i.trip) tripped_q[detect_slot_q] <= 1'b1;
      if (bg_done && !bg_abort_seen) begin
        built_q      <= 1'b1;
        built_bank_q <= bg_bank;
      end
    end
  end

  // Reach a tone of each packet that tripped or took over the built bank
  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i && eq_valid_i) begin
      cover_short_trip :
      cover (tripped_q[out_slot] && (out_policy == PolicyShortDelay)
             && (eq_job_i.reason == ReasonChanChanged));
      cover_short_rebind :
      cover (tripped_q[out_slot] && fills_own_q[out_slot] && (eq_job_i.reason == ReasonOk));
      cover_long_trip :
      cover (tripped_q[out_slot] && (out_policy == PolicyLongDelay)
             && (eq_job_i.reason == ReasonChanChanged));
      cover_long_handover : cover (handover_q[out_slot] && (eq_job_i.reason == ReasonOk));
    end
  end

endmodule

bind lgm_formal_top lgm_formal_progress_cover u_progress_cover (
    .clk               (clk),
    .rst_ni            (rst_ni),
    .soft_reset_i      (soft_reset_i),
    .flush_i           (flush_i),
    .ru_written_i      (ru_written_i),
    .desc_new_valid    (u_seq.desc_new_valid),
    .desc_new_malformed(u_seq.u_snap.desc_new_malformed),
    .job_status        (job_status_i),
    .tail_slot         (u_seq.u_ctx.tail_slot),
    .snap              (u_seq.snap_q),
    .job_valid_i       (seq_ingest_job_valid),
    .job_ready_i       (ingest_seq_job_ready),
    .job_i             (seq_ingest_job),
    .verdict_valid_i   (track_seq_verdict_valid),
    .verdict_i         (track_seq_verdict),
    .bg_done           (bg_done),
    .bg_abort_seen     (bg_abort_seen_q),
    .bg_bank           (bg_bank_q),
    .eq_valid_i        (seq_eq_valid),
    .eq_job_i          (seq_eq_job)
);
