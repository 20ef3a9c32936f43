// Control plane properties in simulation
module lgm_formal_props
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned RECOVER_BOUND = 64,
    parameter int unsigned ISSUE_CYCLES  = 4,
    parameter int unsigned GAP_BOUND     = 28
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic take,
    input data_entry_t beat_entry,
    input logic [ToneW-1:0] beat_tone,
    input logic [SymbolW-1:0] beat_symbol,
    input logic seq_eq_valid_o,
    input eq_job_t seq_eq_job_o,
    input logic hold_valid,
    input logic [$clog2(DataFifoDepth+1)-1:0] fifo_count,
    input logic [2:0] issue_valid,
    input logic desc_new_valid,
    input logic desc_new_malformed,
    input logic [SlotW-1:0] tail_slot,
    input logic flush_start,
    input logic flush_busy,
    input logic [NumContexts-1:0] ctx_valid,
    input logic head_valid,
    input data_entry_t head,
    input ctx_state_t head_ctx,
    input bank_state_e [NumBanks-1:0] wbuf_seq_state_i,
    input logic admit,
    input logic [CreditW-1:0] credit_q,
    input logic [SlotW-1:0] est_ptr_q,
    input ctx_state_t [NumContexts-1:0] ctx_q,
    input logic job_inflight,
    input logic verdict_wait,
    input logic free_bank_valid,
    input logic bg_busy,
    input role_e job_role,
    input logic bg_inflight,
    input logic seq_ingest_job_valid_o,
    input chest_job_t seq_ingest_job_o,
    input logic ingest_seq_job_ready_i,
    input chest_job_t job_q,
    input logic ingest_seq_done_i,
    input chest_status_t ingest_seq_status_i,
    input logic seq_ingest_flush_o,
    input logic flush_done,
    input logic desc_accept,
    input logic [1:0] desc_sel_q1,
    input logic [NumRuTables-1:0] ru_written,
    input ctx_snap_t [NumContexts-1:0] snap_q,
    input logic bind_claim,
    input logic [0:0] claim_bank,
    input logic open_hold,
    input logic beat_unknown,
    input logic s_axis_data_tvalid,
    input logic track_seq_verdict_valid_i,
    input verdict_t track_seq_verdict_i,
    input logic seq_ingest_bg_valid_o,
    input logic ingest_seq_bg_ready_i,
    input bg_job_t seq_ingest_bg_job_o,
    input logic seq_ingest_bg_abort_o,
    input logic ingest_seq_bg_done_i
);

  localparam int unsigned RingDepth = 1024;
  localparam int unsigned RingW = $clog2(RingDepth);

  typedef struct packed {
    logic               last;
    logic [TagW-1:0]    tag;
    logic [SymbolW-1:0] symbol;
    logic [ToneW-1:0]   tone;
  } beat_t;

  logic active;

  assign active = rst_ni && !soft_reset_i;

  // Record every taken beat in order
  beat_t ring[RingDepth];
  logic [RingW-1:0] taken_q;
  logic [RingW-1:0] issued_q;
  logic [RingW:0] pending_q;
  logic prev_valid_q;
  logic prev_last_q;
  logic [CtxW-1:0] prev_ctx_q;
  beat_t expected;
  logic index_erased;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q      <= '0;
      issued_q     <= '0;
      pending_q    <= '0;
      prev_valid_q <= 1'b0;
      prev_last_q  <= 1'b0;
      prev_ctx_q   <= '0;
    end else if (soft_reset_i) begin
      taken_q      <= '0;
      issued_q     <= '0;
      pending_q    <= '0;
      prev_valid_q <= 1'b0;
    end else begin
      if (take) begin
        ring[taken_q] <= '{
            last: beat_entry.last,
            tag: beat_entry.tag,
            symbol: beat_symbol,
            tone: beat_tone
        };
        taken_q <= taken_q + RingW'(1);
      end
      if (seq_eq_valid_o) begin
        issued_q     <= issued_q + RingW'(1);
        prev_valid_q <= 1'b1;
        prev_last_q  <= seq_eq_job_o.last;
        prev_ctx_q   <= seq_eq_job_o.ctx;
      end
      pending_q <= pending_q + (RingW + 1)'(take) - (RingW + 1)'(seq_eq_valid_o);
    end
  end

  assign expected = ring[issued_q];
  assign index_erased = reason_is_erasure(
      seq_eq_job_o.reason
  ) && (seq_eq_job_o.reason <= ReasonDataIndex);

  // Tone conservation and order
  order_no_extra :
  assert property (@(posedge clk) disable iff (!active) seq_eq_valid_o |-> pending_q != '0)
  else $error("lgm_formal_props: tone admitted without a taken beat");

  order_tag :
  assert property (@(posedge clk) disable iff (!active)
      seq_eq_valid_o |-> seq_eq_job_o.tag == expected.tag)
  else $error("lgm_formal_props: tag %0d admitted, %0d expected", seq_eq_job_o.tag, expected.tag);

  order_index :
  assert property (@(posedge clk) disable iff (!active) seq_eq_valid_o
      |-> ((seq_eq_job_o.tone == expected.tone) && (seq_eq_job_o.symbol == expected.symbol))
      || index_erased)
  else
    $error(
        "lgm_formal_props: tone %0d symbol %0d admitted, %0d %0d expected",
        seq_eq_job_o.tone,
        seq_eq_job_o.symbol,
        expected.tone,
        expected.symbol
    );

  order_last :
  assert property (@(posedge clk) disable iff (!active)
      seq_eq_valid_o && expected.last |-> seq_eq_job_o.last)
  else $error("lgm_formal_props: TLAST beat admitted without last");

  order_conserve :
  assert property (@(posedge clk) disable iff (!active)
      pending_q == (RingW + 1)'(hold_valid) + (RingW + 1)'(fifo_count)
      + (RingW + 1)'(issue_valid[0]) + (RingW + 1)'(issue_valid[1])
      + (RingW + 1)'(issue_valid[2]) + (RingW + 1)'(seq_eq_valid_o))
  else $error("lgm_formal_props: %0d tones taken and not issued, other count inside", pending_q);

  order_packet :
  assert property (@(posedge clk) disable iff (!active)
      seq_eq_valid_o && prev_valid_q && !prev_last_q |-> seq_eq_job_o.ctx == prev_ctx_q)
  else
    $error(
        "lgm_formal_props: packet %0d started before the last tone of the previous one",
        seq_eq_job_o.ctx
    );

  // Erasure of packets with a descriptor error and of flushed tones
  logic [NumContexts-1:0] flagged_q;
  logic [NumContexts-1:0] flushed_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      flagged_q <= '0;
      flushed_q <= '0;
    end else if (soft_reset_i) begin
      flagged_q <= '0;
      flushed_q <= '0;
    end else begin
      for (int s = 0; s < NumContexts; s++) begin
        if (flush_start && ctx_valid[s]) flushed_q[s] <= 1'b1;
      end
      if (desc_new_valid) begin
        flagged_q[tail_slot] <= desc_new_malformed;
        flushed_q[tail_slot] <= flush_busy || flush_start;
      end
    end
  end

  erase_desc_error :
  assert property (@(posedge clk) disable iff (!active)
      seq_eq_valid_o && flagged_q[SlotW'(seq_eq_job_o.ctx)]
      |-> (seq_eq_job_o.reason == ReasonDescError) || (seq_eq_job_o.reason == ReasonFlush))
  else
    $error(
        "lgm_formal_props: tone of a malformed packet left with reason %0d", seq_eq_job_o.reason
    );

  erase_flush :
  assert property (@(posedge clk) disable iff (!rst_ni)
      admit && flushed_q[head.slot] && !soft_reset_i ##1 !soft_reset_i [* ISSUE_CYCLES]
      |-> seq_eq_job_o.reason == ReasonFlush)
  else $error("lgm_formal_props: flushed tone left with reason %0d", seq_eq_job_o.reason);

  // Background build beside a compute job
  bank_build_alone :
  assert property (@(posedge clk) disable iff (!active)
      !(job_inflight && (job_role == RoleCompute) && bg_inflight))
  else $error("lgm_formal_props: compute job in ingest while a background build runs");

  // Table writes seen since the acceptance of each packet and of the source of each bank
  logic [NumBanks-1:0] bank_filled;
  logic [NumBanks-1:0] bank_dirty;
  logic [NumBanks-1:0][1:0] bank_sel;
  logic job_take;
  logic [0:0] job_read_bank;

  assign job_take = seq_ingest_job_valid_o && ingest_seq_job_ready_i;
  assign job_read_bank = seq_ingest_job_o.detect_bank;

  lgm_formal_ru_track u_ru_track (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .soft_reset_i    (soft_reset_i),
      .desc_accept_i   (desc_accept),
      .desc_sel_q1_i   (desc_sel_q1),
      .ru_written_i    (ru_written),
      .desc_new_valid_i(desc_new_valid),
      .tail_slot_i     (tail_slot),
      .ctx_q_i         (ctx_q),
      .snap_q_i        (snap_q),
      .job_valid_i     (seq_ingest_job_valid_o),
      .job_ready_i     (ingest_seq_job_ready_i),
      .job_i           (seq_ingest_job_o),
      .bind_claim_i    (bind_claim),
      .claim_bank_i    (claim_bank),
      .pend_dirty_o    (),
      .slot_dirty_o    (),
      .bank_filled_o   (bank_filled),
      .bank_dirty_o    (bank_dirty),
      .bank_sel_o      (bank_sel)
  );

  // No reuse job binds to a bank whose table was written before the bind
  bank_ru_fresh :
  assert property (@(posedge clk) disable iff (!active)
      job_take && seq_ingest_job_o.detect
      |-> bank_filled[job_read_bank] && !bank_dirty[job_read_bank]
      && !ru_written[bank_sel[job_read_bank]])
  else
    $error(
        "lgm_formal_props: job of tag %0d bound to bank %0d after a write to its table",
        seq_ingest_job_o.tag,
        job_read_bank
    );

  // Recovery after a malformed descriptor, counted once the packet can be bound
  logic after_bad_q;
  logic target_q;
  logic [SlotW-1:0] target_slot_q;
  logic [7:0] recover_wait_q;
  logic target_due;

  assign target_due = target_q && (est_ptr_q == target_slot_q) && ctx_q[target_slot_q].valid
      && !ctx_q[target_slot_q].taken && !ctx_q[target_slot_q].flushed && !job_inflight
      && !verdict_wait && free_bank_valid && !bg_busy
      && !(seq_ingest_job_valid_o && (seq_ingest_job_o.ctx == CtxW'(target_slot_q)));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      after_bad_q    <= 1'b0;
      target_q       <= 1'b0;
      target_slot_q  <= '0;
      recover_wait_q <= '0;
    end else if (soft_reset_i) begin
      after_bad_q    <= 1'b0;
      target_q       <= 1'b0;
      recover_wait_q <= '0;
    end else begin
      if (desc_new_valid) begin
        after_bad_q <= desc_new_malformed;
        if (after_bad_q && !target_q) begin
          target_q      <= 1'b1;
          target_slot_q <= tail_slot;
        end
      end
      recover_wait_q <= target_due ? recover_wait_q + 8'd1 : '0;
      if (target_q && (ctx_q[target_slot_q].taken || ctx_q[target_slot_q].flushed)) begin
        target_q <= 1'b0;
      end
    end
  end

  recover_bound :
  assert property (@(posedge clk) disable iff (!active) recover_wait_q < 8'(RECOVER_BOUND))
  else
    $error(
        "lgm_formal_props: job after a malformed packet not presented in %0d cycles", RECOVER_BOUND
    );

  // Admission latency and the issue delay
  logic head_due;

  assign head_due = head_valid && head_ctx.bound && head_ctx.est_done && !head_ctx.verdict_wait
      && ((wbuf_seq_state_i[head_ctx.bank] == BankReady)
          || (wbuf_seq_state_i[head_ctx.bank] == BankLive));

  latency_admit :
  assert property (@(posedge clk) disable iff (!active) head_due && (credit_q != '0) |-> admit)
  else $error("lgm_formal_props: ready head tone %0d not admitted", head.tone);

  latency_issue :
  assert property (@(posedge clk) disable iff (!rst_ni)
      admit && !soft_reset_i ##1 !soft_reset_i [* ISSUE_CYCLES] |-> seq_eq_valid_o)
  else $error("lgm_formal_props: admitted tone missing at the equalizer");

  latency_tone :
  assert property (@(posedge clk) disable iff (!active)
      seq_eq_valid_o |-> (seq_eq_job_o.tone == $past(
      head.tone, ISSUE_CYCLES
  )) && (seq_eq_job_o.tag == $past(
      head.tag, ISSUE_CYCLES
  )))
  else $error("lgm_formal_props: tone %0d left the issue stage changed", seq_eq_job_o.tone);

  // Reach covers of the bounded proofs
  logic follow_q;
  logic follow_bad_q;
  logic [SlotW-1:0] follow_slot_q;
  logic follow_est_q;
  logic [ToneCountW-1:0] follow_count_q;
  logic [ToneCountW-1:0] follow_data_q;
  logic follow_data_closed_q;
  logic [ToneCountW-1:0] follow_out_q;
  logic follow_erased_q;
  logic follow_desc_error_q;
  logic follow_drop_q;
  logic follow_job_done;
  logic follow_out;
  logic follow_last;
  logic flush_closed_q;
  logic flush_tone_q;
  logic recover_taken_q;
  logic [SlotW-1:0] recover_slot_q;
  logic [0:0] recover_bank_q;
  logic recover_est_q;
  logic recover_weights_q;

  assign follow_job_done = follow_q && ingest_seq_done_i && job_inflight
      && (job_q.role == RoleCompute) && (job_q.ctx == CtxW'(follow_slot_q));
  assign follow_out = follow_q && seq_eq_valid_o && (seq_eq_job_o.ctx == CtxW'(follow_slot_q));
  assign follow_last = follow_out && seq_eq_job_o.last
      && (follow_out_q + ToneCountW'(1) == follow_data_q) && follow_data_closed_q;

  // Follow one packet at a time from its descriptor to its last tone
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_q             <= 1'b0;
      follow_bad_q         <= 1'b0;
      follow_slot_q        <= '0;
      follow_est_q         <= 1'b0;
      follow_count_q       <= '0;
      follow_data_q        <= '0;
      follow_data_closed_q <= 1'b0;
      follow_out_q         <= '0;
      follow_erased_q      <= 1'b0;
      follow_desc_error_q  <= 1'b1;
      follow_drop_q        <= 1'b0;
    end else if (soft_reset_i) begin
      follow_q <= 1'b0;
    end else if (!follow_q) begin
      if (desc_new_valid) begin
        follow_q             <= 1'b1;
        follow_bad_q         <= desc_new_malformed;
        follow_slot_q        <= tail_slot;
        follow_est_q         <= 1'b0;
        follow_data_q        <= '0;
        follow_data_closed_q <= 1'b0;
        follow_out_q         <= '0;
        follow_erased_q      <= 1'b0;
        follow_desc_error_q  <= 1'b1;
        follow_drop_q        <= 1'b0;
      end
    end else begin
      if (follow_job_done) begin
        follow_est_q   <= (ingest_seq_status_i.watermark == job_q.tone_count)
            && !ingest_seq_status_i.closed_by_tag && !ingest_seq_status_i.early_last
            && !ingest_seq_status_i.order_error && !ingest_seq_status_i.range_error;
        follow_count_q <= job_q.tone_count;
      end
      if (ingest_seq_done_i && job_inflight && (job_q.role == RoleDrop)
          && (job_q.ctx == CtxW'(follow_slot_q))) begin
        follow_drop_q <= 1'b1;
      end
      if (!follow_data_closed_q && take && (beat_entry.slot == follow_slot_q)) begin
        follow_data_q        <= follow_data_q + ToneCountW'(1);
        follow_data_closed_q <= beat_entry.last;
      end
      if (follow_out) begin
        follow_out_q <= follow_out_q + ToneCountW'(1);
        if (reason_is_erasure(seq_eq_job_o.reason)) follow_erased_q <= 1'b1;
        if (seq_eq_job_o.reason != ReasonDescError) follow_desc_error_q <= 1'b0;
        if (seq_eq_job_o.last) follow_q <= 1'b0;
      end
    end
  end

  cover_packet :
  cover property (@(posedge clk) disable iff (!active)
      follow_last && !follow_bad_q && follow_est_q && (follow_data_q == follow_count_q)
      && !follow_erased_q && !reason_is_erasure(seq_eq_job_o.reason));

  cover_malformed :
  cover property (@(posedge clk) disable iff (!active)
      follow_last && follow_bad_q && follow_desc_error_q && follow_drop_q
      && (seq_eq_job_o.reason == ReasonDescError));

  // Note an estimate job that the flush closed and a flushed tone after it
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_closed_q <= 1'b0;
      flush_tone_q   <= 1'b0;
    end else if (soft_reset_i || flush_done) begin
      flush_closed_q <= 1'b0;
      flush_tone_q   <= 1'b0;
    end else begin
      if (ingest_seq_done_i && job_inflight && seq_ingest_flush_o) flush_closed_q <= 1'b1;
      if (flush_closed_q && seq_eq_valid_o && (seq_eq_job_o.reason == ReasonFlush)) begin
        flush_tone_q <= 1'b1;
      end
    end
  end

  cover_flush_close :
  cover property (@(posedge clk) disable iff (!active) flush_closed_q && flush_tone_q && flush_done);

  // Follow the packet after a malformed one from its compute job to its first tone
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      recover_taken_q   <= 1'b0;
      recover_slot_q    <= '0;
      recover_bank_q    <= '0;
      recover_est_q     <= 1'b0;
      recover_weights_q <= 1'b0;
    end else if (soft_reset_i) begin
      recover_taken_q   <= 1'b0;
      recover_est_q     <= 1'b0;
      recover_weights_q <= 1'b0;
    end else begin
      if (target_q && seq_ingest_job_valid_o && ingest_seq_job_ready_i
          && (seq_ingest_job_o.ctx == CtxW'(target_slot_q))
          && (seq_ingest_job_o.role == RoleCompute)) begin
        recover_taken_q   <= 1'b1;
        recover_slot_q    <= target_slot_q;
        recover_bank_q    <= seq_ingest_job_o.bank;
        recover_est_q     <= 1'b0;
        recover_weights_q <= 1'b0;
      end
      if (recover_taken_q && ingest_seq_done_i && job_inflight && (job_q.role == RoleCompute)
          && (job_q.ctx == CtxW'(recover_slot_q)) && (ingest_seq_status_i.watermark != '0)) begin
        recover_est_q <= 1'b1;
      end
      if (recover_est_q && (wbuf_seq_state_i[recover_bank_q] == BankReady)) begin
        recover_weights_q <= 1'b1;
      end
      if (recover_taken_q && seq_eq_valid_o && (seq_eq_job_o.ctx == CtxW'(recover_slot_q))
          && seq_eq_job_o.last) begin
        recover_taken_q <= 1'b0;
      end
    end
  end

  cover_recover_weights :
  cover property (@(posedge clk) disable iff (!active)
      recover_est_q && !recover_weights_q && (wbuf_seq_state_i[recover_bank_q] == BankReady));

  cover_recover_tone :
  cover property (@(posedge clk) disable iff (!active)
      recover_weights_q && seq_eq_valid_o && (seq_eq_job_o.ctx == CtxW'(recover_slot_q))
      && (seq_eq_job_o.reason == ReasonOk));

  // Progress of taken beats, counted only in cycles in which the sequencer owes the wait
  // The proof bounds every answer of ingest, the detector, the build and the demapper, which the
  // testbench does not, so a cycle in which any of them still owes an answer is not counted.
  logic [RingW:0] progress_pending_q;
  logic [7:0] progress_gap_q;
  logic progress_owed;
  logic drain_owed;

  always_comb begin
    drain_owed = 1'b0;
    for (int s = 0; s < NumContexts; s++) begin
      if (ctx_q[s].valid && (ctx_q[s].drain != '0)) drain_owed = 1'b1;
    end
  end

  assign progress_owed = (seq_ingest_job_valid_o && !ingest_seq_job_ready_i) || job_inflight
      || verdict_wait || bg_busy || (wbuf_seq_state_i[0] == BankWriting)
      || (wbuf_seq_state_i[NumBanks-1] == BankWriting) || drain_owed || (credit_q == '0)
      || (open_hold && !(s_axis_data_tvalid && !beat_unknown));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_pending_q <= '0;
      progress_gap_q     <= '0;
    end else if (soft_reset_i) begin
      progress_pending_q <= '0;
      progress_gap_q     <= '0;
    end else begin
      progress_pending_q <= progress_pending_q + (RingW + 1)'(take) - (RingW + 1)'(seq_eq_valid_o);
      if (seq_eq_valid_o || (progress_pending_q == '0)) progress_gap_q <= '0;
      else if (!progress_owed && (progress_gap_q != '1)) progress_gap_q <= progress_gap_q + 8'd1;
    end
  end

  progress_gap :
  assert property (@(posedge clk) disable iff (!active) progress_gap_q < 8'(GAP_BOUND))
  else $error("lgm_formal_props: no tone left in %0d cycles with beats inside", GAP_BOUND);

  // Follow trips, banks built for the next window and the jobs that use them
  logic [NumContexts-1:0] trip_seen_q;
  logic [NumContexts-1:0] fills_own_q;
  logic [NumContexts-1:0] handover_q;
  logic [SlotW-1:0] detect_slot_q;
  logic build_abort_q;
  logic [0:0] build_bank_q;
  logic built_q;
  logic [0:0] built_bank_q;
  logic [SlotW-1:0] out_slot;

  assign out_slot = SlotW'(seq_eq_job_o.ctx);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_seen_q   <= '0;
      fills_own_q   <= '0;
      handover_q    <= '0;
      detect_slot_q <= '0;
      build_abort_q <= 1'b0;
      build_bank_q  <= '0;
      built_q       <= 1'b0;
      built_bank_q  <= '0;
    end else if (soft_reset_i) begin
      trip_seen_q   <= '0;
      fills_own_q   <= '0;
      handover_q    <= '0;
      build_abort_q <= 1'b0;
      built_q       <= 1'b0;
    end else begin
      if (desc_new_valid) begin
        trip_seen_q[tail_slot] <= 1'b0;
        fills_own_q[tail_slot] <= 1'b0;
        handover_q[tail_slot]  <= 1'b0;
      end
      if (job_take && seq_ingest_job_o.detect) begin
        detect_slot_q <= SlotW'(seq_ingest_job_o.ctx);
        fills_own_q[SlotW'(seq_ingest_job_o.ctx)] <= seq_ingest_job_o.role == RoleCompute;
        handover_q[SlotW'(seq_ingest_job_o.ctx)] <= (seq_ingest_job_o.role == RoleDetect)
            && built_q && (seq_ingest_job_o.bank == built_bank_q);
      end
      if (track_seq_verdict_valid_i && track_seq_verdict_i.trip) begin
        trip_seen_q[detect_slot_q] <= 1'b1;
      end
      if (seq_ingest_bg_valid_o && ingest_seq_bg_ready_i) begin
        build_abort_q <= 1'b0;
        build_bank_q  <= seq_ingest_bg_job_o.bank;
      end else if (seq_ingest_bg_abort_o) begin
        build_abort_q <= 1'b1;
      end
      if (ingest_seq_bg_done_i && !build_abort_q && !seq_ingest_bg_abort_o) begin
        built_q      <= 1'b1;
        built_bank_q <= build_bank_q;
      end
    end
  end

  cover_short_trip :
  cover property (@(posedge clk) disable iff (!active)
      seq_eq_valid_o && trip_seen_q[out_slot]
      && (snap_q[out_slot].desc.policy == PolicyShortDelay)
      && (seq_eq_job_o.reason == ReasonChanChanged));

  cover_short_rebind :
  cover property (@(posedge clk) disable iff (!active)
      seq_eq_valid_o && trip_seen_q[out_slot] && fills_own_q[out_slot]
      && (seq_eq_job_o.reason == ReasonOk));

  cover_long_trip :
  cover property (@(posedge clk) disable iff (!active)
      seq_eq_valid_o && trip_seen_q[out_slot] && (snap_q[out_slot].desc.policy == PolicyLongDelay)
      && (seq_eq_job_o.reason == ReasonChanChanged));

  cover_long_handover :
  cover property (@(posedge clk) disable iff (!active)
      seq_eq_valid_o && handover_q[out_slot] && (seq_eq_job_o.reason == ReasonOk));

endmodule


bind lgm_seq lgm_formal_props u_lgm_formal_props (
    .clk                   (clk),
    .rst_ni                (rst_ni),
    .soft_reset_i          (soft_reset_i),
    .take                  (u_data.take),
    .beat_entry            (u_data.beat_entry),
    .beat_tone             (u_data.beat_tone),
    .beat_symbol           (u_data.beat_symbol),
    .seq_eq_valid_o        (seq_eq_valid_o),
    .seq_eq_job_o          (seq_eq_job_o),
    .hold_valid            (u_data.hold_valid_q),
    .fifo_count            (u_data.fifo_count),
    .issue_valid           (u_issue.valid_q),
    .desc_new_valid        (desc_new_valid),
    .desc_new_malformed    (u_snap.desc_new_malformed),
    .tail_slot             (u_ctx.tail_slot),
    .flush_start           (flush_start),
    .flush_busy            (flush_busy_q),
    .ctx_valid             (ctx_valid),
    .head_valid            (head_valid),
    .head                  (head),
    .head_ctx              (u_ctx.head_ctx),
    .wbuf_seq_state_i      (wbuf_seq_state_i),
    .admit                 (admit),
    .credit_q              (u_ctx.credit_q),
    .est_ptr_q             (est_ptr_q),
    .ctx_q                 (ctx_q),
    .job_inflight          (u_bind.job_inflight_q),
    .verdict_wait          (u_bind.verdict_wait_q),
    .free_bank_valid       (u_bind.free_bank_valid),
    .bg_busy               (u_bind.bg_busy),
    .job_role              (u_bind.job_q.role),
    .bg_inflight           (u_bind.u_bank.bg_inflight_q),
    .seq_ingest_job_valid_o(seq_ingest_job_valid_o),
    .seq_ingest_job_o      (seq_ingest_job_o),
    .ingest_seq_job_ready_i(ingest_seq_job_ready_i),
    .job_q                 (u_bind.job_q),
    .ingest_seq_done_i     (ingest_seq_done_i),
    .ingest_seq_status_i   (ingest_seq_status_i),
    .seq_ingest_flush_o    (seq_ingest_flush_o),
    .flush_done            (u_ctx.flush_done),
    .desc_accept           (u_desc.accept),
    .desc_sel_q1           (u_desc.ru_sel_q1),
    .ru_written            (csr_seq_ru_written_i),
    .snap_q                (snap_q),
    .bind_claim            (u_bind.bind_claim),
    .claim_bank            (u_bind.free_bank),
    .open_hold                (u_data.open_hold),
    .beat_unknown             (u_data.beat_unknown),
    .s_axis_data_tvalid       (s_axis_data_tvalid),
    .track_seq_verdict_valid_i(track_seq_verdict_valid_i),
    .track_seq_verdict_i      (track_seq_verdict_i),
    .seq_ingest_bg_valid_o    (seq_ingest_bg_valid_o),
    .ingest_seq_bg_ready_i    (ingest_seq_bg_ready_i),
    .seq_ingest_bg_job_o      (seq_ingest_bg_job_o),
    .seq_ingest_bg_abort_o    (seq_ingest_bg_abort_o),
    .ingest_seq_bg_done_i     (ingest_seq_bg_done_i)
);
