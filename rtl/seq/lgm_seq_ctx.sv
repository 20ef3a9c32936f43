// Context slots and admission
module lgm_seq_ctx
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic enable_i,
    input logic flush_i,
    input logic s_axis_desc_tvalid,
    input logic s_axis_desc_tready,
    // Only the tags of the descriptor and of the data and estimate beats are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [DescDataW-1:0] s_axis_desc_tdata,
    input logic [DataUserW-1:0] s_axis_data_tuser,
    input logic [ChestUserW-1:0] s_axis_chest_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic s_axis_chest_tvalid,
    input logic [NumRuTables-1:0] csr_seq_ru_written_i,
    input logic job_valid_i,
    input chest_status_t ingest_seq_status_i,
    input logic track_seq_verdict_valid_i,
    input verdict_t track_seq_verdict_i,
    input bank_state_e [NumBanks-1:0] wbuf_seq_state_i,
    input logic demap_seq_credit_i,
    output status_t seq_csr_status_o,
    output logic [NumTags-1:0] seq_ingest_later_tags_o,
    output logic seq_ingest_desc_pending_o,
    output logic seq_ingest_flush_o,
    output logic seq_demap_flush_o,
    output events_t seq_events_o,

    // Descriptor intake
    input logic desc_busy,
    input logic desc_new_valid,
    input logic snap_write,
    input logic desc_new_stale,
    input logic [NumMalformed-1:0] desc_malformed,
    input snap_view_t [NumContexts-1:0] snap_view,
    output logic intake_en,
    output logic [SlotW-1:0] tail_slot,
    output logic [NumContexts-1:0] ctx_valid,
    output logic [NumContexts-1:0][TagW-1:0] ctx_tag,

    // Data input
    input logic data_close,
    input logic data_close_empty,
    input logic head_valid,
    input data_entry_t head,
    input logic fifo_empty,
    input logic hold_valid,
    input logic mal_order,
    input logic mal_early,
    input logic mal_no_last,
    input logic mal_timeout,
    input logic data_dropped,
    input logic data_stall,
    output logic open_valid,
    output logic [SlotW-1:0] data_ptr_q,
    output logic [TagW-1:0] open_tag,
    output logic [ToneCountW-1:0] open_tone_count,
    output logic open_malformed,
    output logic open_flushed,
    output logic [TimeoutW-1:0] open_timeout,
    output logic [NumTags-1:0] data_later_tags,
    output logic data_desc_pending,

    // Binding
    input logic cand_skip,
    input logic cand_close,
    input logic bind_go,
    input logic bind_reads,
    input logic [BankW-1:0] bind_read_bank,
    input logic [BankW-1:0] bind_job_bank,
    input logic bind_opener,
    input logic bind_next_writer,
    input logic bind_fills_own,
    input logic job_handshake,
    input logic job_withdraw,
    input logic job_unbind,
    input logic job_detect,
    input logic job_builds,
    input logic done_hit,
    input logic [SlotW-1:0] job_slot,
    input logic bind_busy,
    input logic late_build,
    output ctx_state_t [NumContexts-1:0] ctx_q,
    output logic [SlotW-1:0] est_ptr_q,
    output logic chest_closes,
    output logic flush_start,
    output logic flush_busy_q,
    output logic verdict_hit,
    output logic rebind,
    output logic [BankW-1:0] rebind_from,
    output logic [BankW-1:0] rebind_to,
    output logic est_clean,
    output logic free_go,
    output logic free_reads,
    output logic [BankW-1:0] free_bank,

    // Admission
    output logic admit,
    output issue_t admit_tone,
    output logic [NumContexts-1:0][MaxRus-1:0] ctx_ru_valid
);

  // Slot pointers
  logic [SlotW-1:0] head_q;
  logic [SlotCountW-1:0] count_q;

  // Credits, flush, events
  logic [CreditW-1:0] credit_q;
  logic flush_pulse_q;
  events_t events_q;

  // Tags of presented descriptors
  logic desc_waits;
  logic [TagW-1:0] desc_wait_tag;
  logic [TagW-1:0] desc_check_tag;
  logic [NumTags-1:0] est_open_tags;
  logic [NumTags-1:0] data_open_tags;
  logic [NumTags-1:0] desc_wait_hit;
  logic [NumTags-1:0] est_wait_tags;
  logic [NumTags-1:0] data_wait_tags;

  // Whole-slot views, partly read
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_state_t head_ctx;
  snap_view_t head_snap;
  ctx_state_t free_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Binding
  logic chest_later;
  logic close_pending_q;
  logic [SlotW-1:0] close_slot_q;

  // Events of the cycle
  logic [SlotW-1:0] verdict_slot;
  logic flush_done;

  // Admission
  logic head_erase;
  logic head_bank_ok;
  logic head_ready;
  logic [ReasonCodeW-1:0] admit_reason;
  logic [CreditW-1:0] credit_next;
  logic [CreditW-1:0] inflight_next;

  // Check for readable weights
  function automatic logic readable(input bank_state_e state);
    return (state == BankReady) || (state == BankLive);
  endfunction

  // Expose the slot views
  // Hide the RU table of a packet with a descriptor error, so that its tones carry no RU fields
  // even when a flush changes their reason code.
  always_comb begin
    for (int s = 0; s < NumContexts; s++) begin
      ctx_valid[s] = ctx_q[s].valid;
      ctx_tag[s]   = snap_view[s].tag;
      for (int r = 0; r < MaxRus; r++) begin
        ctx_ru_valid[s][r] = snap_view[s].ru_valid[r] && !snap_view[s].malformed;
      end
    end
  end

  assign tail_slot = head_q + SlotW'(count_q);

  // Gate the intake
  // Keep a slot closed until the weight build of its last packet ends, because gram, inv4 and
  // wgen read the slot's thresholds as the build passes. A descriptor that arrives with a flush
  // request is still taken and belongs to the flush.
  assign intake_en = enable_i && !flush_busy_q && (count_q < SlotCountW'(NumContexts))
      && !ctx_q[tail_slot].building;

  // Find the tags still open on each stream
  always_comb begin
    est_open_tags  = '0;
    data_open_tags = '0;
    for (int s = 0; s < NumContexts; s++) begin
      if (ctx_q[s].valid && !ctx_q[s].est_done) est_open_tags[snap_view[s].tag] = 1'b1;
      if (ctx_q[s].valid && !ctx_q[s].data_closed) data_open_tags[snap_view[s].tag] = 1'b1;
    end
  end

  // Treat the waiting descriptor as a later packet
  // A beat with its tag closes the packets still open on its stream and then waits, so that a
  // held beat never stands in front of the beats that let a packet leave and free the slot.
  assign desc_waits = s_axis_desc_tvalid && !s_axis_desc_tready && !soft_reset_i;
  assign desc_wait_tag = s_axis_desc_tdata[DescTagLsb+:TagW];
  assign desc_check_tag = snap_view[tail_slot].tag;

  // Leave the tag of a descriptor in validation to its own packet, which takes its beats from
  // cycle H + 4.
  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      desc_wait_hit[t] = desc_waits && (desc_wait_tag == TagW'(t))
          && !(desc_busy && (desc_check_tag == TagW'(t)));
      est_wait_tags[t] = desc_wait_hit[t] && !est_open_tags[t];
      data_wait_tags[t] = desc_wait_hit[t] && !data_open_tags[t];
    end
  end

  // Hold a beat of a descriptor that waits or is in validation
  // Every other beat of an unknown tag is dropped, because holding it could block the packets
  // in flight for good.
  assign seq_ingest_desc_pending_o = !soft_reset_i
      && ((s_axis_desc_tvalid && (s_axis_chest_tuser[ToneW+:TagW] == desc_wait_tag))
      || (desc_busy && (s_axis_chest_tuser[ToneW+:TagW] == desc_check_tag)));
  assign data_desc_pending = !soft_reset_i
      && ((s_axis_desc_tvalid && (s_axis_data_tuser[DataTagLsb+:TagW] == desc_wait_tag))
      || (desc_busy && (s_axis_data_tuser[DataTagLsb+:TagW] == desc_check_tag)));

  // Find the open and later data packets
  assign open_valid = ctx_q[data_ptr_q].valid && !ctx_q[data_ptr_q].data_closed;

  // Describe the open data packet
  assign open_tag = snap_view[data_ptr_q].tag;
  assign open_tone_count = snap_view[data_ptr_q].tone_count;
  assign open_malformed = snap_view[data_ptr_q].malformed;
  assign open_flushed = ctx_q[data_ptr_q].flushed;
  assign open_timeout = snap_view[data_ptr_q].data_timeout;

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      data_later_tags[t] = 1'b0;
      for (int s = 0; s < NumContexts; s++) begin
        if (ctx_q[s].valid && !ctx_q[s].data_closed && (SlotW'(s) != data_ptr_q)
            && (snap_view[s].tag == TagW'(t))) begin
          data_later_tags[t] = 1'b1;
        end
      end
      if (data_wait_tags[t]) data_later_tags[t] = 1'b1;
    end
  end

  // Mark the tags of later jobs
  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      seq_ingest_later_tags_o[t] = 1'b0;
      for (int s = 0; s < NumContexts; s++) begin
        if (ctx_q[s].valid && !ctx_q[s].taken && !ctx_q[s].flushed
            && !(job_valid_i && (SlotW'(s) == est_ptr_q))
            && (snap_view[s].tag == TagW'(t))) begin
          seq_ingest_later_tags_o[t] = 1'b1;
        end
      end
      if (est_wait_tags[t]) seq_ingest_later_tags_o[t] = 1'b1;
    end
  end

  // Spot a later packet's estimate beat
  // Such a beat has closed the estimates of every earlier packet, so a packet with a descriptor
  // error is closed now instead of waiting for its own job.
  always_comb begin
    chest_later = 1'b0;
    for (int s = 0; s < NumContexts; s++) begin
      if (ctx_q[s].valid && !ctx_q[s].taken && !ctx_q[s].flushed && (SlotW'(s) != est_ptr_q)
          && (snap_view[s].tag == s_axis_chest_tuser[ToneW+:TagW])) begin
        chest_later = 1'b1;
      end
    end
    if (est_wait_tags[s_axis_chest_tuser[ToneW+:TagW]]) chest_later = 1'b1;
  end

  assign chest_closes = s_axis_chest_tvalid && chest_later;

  // Match the verdict to its packet
  always_comb begin
    verdict_hit  = 1'b0;
    verdict_slot = '0;
    for (int s = NumContexts - 1; s >= 0; s--) begin
      if (track_seq_verdict_valid_i && ctx_q[s].valid && ctx_q[s].verdict_wait
          && (snap_view[s].tag == track_seq_verdict_i.tag)) begin
        verdict_hit  = 1'b1;
        verdict_slot = SlotW'(s);
      end
    end
  end

  assign flush_start = flush_i && !flush_busy_q && !soft_reset_i;

  // Close ingest's job during a flush, because a flushed packet's estimates may stop.
  assign seq_ingest_flush_o = flush_busy_q && !soft_reset_i;

  // Rebind a tripped bank filler
  assign rebind = verdict_hit && track_seq_verdict_i.trip && ctx_q[verdict_slot].fills_own;
  assign rebind_from = ctx_q[verdict_slot].bank;
  assign rebind_to = ctx_q[verdict_slot].job_bank;

  // Check for clean estimates
  assign est_clean = !(ingest_seq_status_i.closed_by_tag || ingest_seq_status_i.early_last
      || ingest_seq_status_i.order_error || ingest_seq_status_i.range_error
      || ingest_seq_status_i.extra_beats);

  // Admit the head tone
  assign head_ctx = ctx_q[head.slot];
  assign head_snap = snap_view[head.slot];
  assign head_erase = head_snap.malformed || head_ctx.flushed;
  assign head_bank_ok = readable(wbuf_seq_state_i[head_ctx.bank]);

  // Hold a tripped packet for its bank as well. Its erased tones still read weights, and a bank
  // that opens a window can still be writing when a short packet trips on it.
  assign head_ready = head_erase || (head_ctx.bound && head_ctx.est_done && !head_ctx.verdict_wait
      && head_bank_ok);
  assign admit = head_valid && head_ready && (credit_q != '0) && !soft_reset_i;

  // Merge the erasure reasons
  always_comb begin
    admit_reason = head.reason;
    if (head_snap.malformed) admit_reason = reason_merge(admit_reason, ReasonDescError);
    if (head_ctx.flushed) admit_reason = reason_merge(admit_reason, ReasonFlush);
    if (head_ctx.tripped) admit_reason = reason_merge(admit_reason, ReasonChanChanged);
    if (head_ctx.est_cut && ({1'b0, head.tone} >= head_ctx.est_mark)) begin
      admit_reason = reason_merge(admit_reason, ReasonEstMissing);
    end
  end

  // Pack the admitted tone
  always_comb begin
    admit_tone.reason      = admit_reason;
    admit_tone.bank        = head_ctx.bank;
    admit_tone.corr        = head_ctx.corr;
    admit_tone.derate      = head_ctx.derate;
    admit_tone.last_ru_end = head_snap.last_ru_end;
    admit_tone.entry       = head;
  end

  // Count output credits
  assign credit_next = credit_q - CreditW'(admit) + CreditW'(demap_seq_credit_i);
  assign inflight_next = CreditW'(LlrFifoDepth) - credit_next;

  // Free the oldest context
  assign free_ctx = ctx_q[head_q];
  assign free_go = free_ctx.valid && free_ctx.taken && free_ctx.est_done && free_ctx.data_closed
      && free_ctx.admit_done && (free_ctx.drain == '0) && !free_ctx.verdict_wait
      && !soft_reset_i;
  assign free_reads = free_ctx.reads;
  assign free_bank = free_ctx.bank;

  // Update the context slots
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q      <= '0;
      head_q     <= '0;
      count_q    <= '0;
      est_ptr_q  <= '0;
      data_ptr_q <= '0;
    end else if (soft_reset_i) begin
      ctx_q      <= '0;
      head_q     <= '0;
      count_q    <= '0;
      est_ptr_q  <= '0;
      data_ptr_q <= '0;
    end else begin
      for (int s = 0; s < NumContexts; s++) begin
        // Allocate a new packet
        if (desc_new_valid && (tail_slot == SlotW'(s))) begin
          ctx_q[s]         <= '0;
          ctx_q[s].valid   <= 1'b1;
          ctx_q[s].flushed <= flush_busy_q || flush_start;
          ctx_q[s].corr    <= CorrOne;
          ctx_q[s].derate  <= PacketDerateOne;
        end

        // Track RU table writes
        if (desc_new_valid && (tail_slot == SlotW'(s))) begin
          ctx_q[s].ru_stale <= desc_new_stale;
        end else if (ctx_q[s].valid && csr_seq_ru_written_i[snap_view[s].ru_sel]) begin
          ctx_q[s].ru_stale <= 1'b1;
        end

        // Mark open packets flushed
        if (flush_start && ctx_q[s].valid) ctx_q[s].flushed <= 1'b1;

        // Skip a flushed packet
        if ((cand_skip || job_withdraw) && (est_ptr_q == SlotW'(s))) begin
          ctx_q[s].taken    <= 1'b1;
          ctx_q[s].est_done <= 1'b1;
        end

        // Close a malformed packet's estimates
        // Record the end a cycle after the skip, when ingest would report a job that a later tag
        // closes, so that the packet leaves two cycles after the closing beat.
        if (cand_close && (est_ptr_q == SlotW'(s))) ctx_q[s].taken <= 1'b1;
        if (close_pending_q && (close_slot_q == SlotW'(s))) begin
          ctx_q[s].est_done <= 1'b1;
          ctx_q[s].est_cut  <= 1'b1;
        end

        // Bind role and bank
        if (bind_go && (est_ptr_q == SlotW'(s))) begin
          ctx_q[s].bound       <= 1'b1;
          ctx_q[s].reads       <= bind_reads;
          ctx_q[s].bank        <= bind_read_bank;
          ctx_q[s].job_bank    <= bind_job_bank;
          ctx_q[s].opener      <= bind_opener;
          ctx_q[s].next_writer <= bind_next_writer;
          ctx_q[s].fills_own   <= bind_fills_own;
        end

        // Clear a withdrawn binding
        if (job_unbind && (est_ptr_q == SlotW'(s))) begin
          ctx_q[s].bound <= 1'b0;
          ctx_q[s].reads <= 1'b0;
        end

        // Hand the job to ingest
        if (job_handshake && (est_ptr_q == SlotW'(s))) begin
          ctx_q[s].taken        <= 1'b1;
          ctx_q[s].verdict_wait <= job_detect;
          ctx_q[s].building     <= job_builds;
        end

        // Track the weight build
        if (ctx_q[s].building && (wbuf_seq_state_i[ctx_q[s].job_bank] != BankWriting)) begin
          ctx_q[s].building <= 1'b0;
        end

        // Record the estimate outcome
        if (done_hit && (job_slot == SlotW'(s))) begin
          ctx_q[s].est_done <= 1'b1;
          ctx_q[s].est_cut  <= ingest_seq_status_i.closed_by_tag || ingest_seq_status_i.early_last;
          ctx_q[s].est_mark <= ingest_seq_status_i.watermark;
        end

        // Record the verdict
        if (verdict_hit && (verdict_slot == SlotW'(s))) begin
          ctx_q[s].verdict_wait <= 1'b0;
          ctx_q[s].tripped      <= track_seq_verdict_i.trip && !rebind;
          if (!track_seq_verdict_i.trip) ctx_q[s].corr <= track_seq_verdict_i.corr;
          if (!track_seq_verdict_i.trip) ctx_q[s].derate <= track_seq_verdict_i.derate;
          if (rebind) ctx_q[s].bank <= ctx_q[s].job_bank;
        end

        // Close the data packet
        if (data_close && (data_ptr_q == SlotW'(s))) begin
          ctx_q[s].data_closed <= 1'b1;
          if (data_close_empty) ctx_q[s].admit_done <= 1'b1;
        end

        // Drain the tones in flight
        if (admit && head.last && (head.slot == SlotW'(s))) begin
          ctx_q[s].admit_done <= 1'b1;
          ctx_q[s].drain      <= inflight_next;
        end else if (demap_seq_credit_i && (ctx_q[s].drain != '0)) begin
          ctx_q[s].drain <= ctx_q[s].drain - CreditW'(1);
        end

        // Retire the oldest context
        if (free_go && (head_q == SlotW'(s))) ctx_q[s].valid <= 1'b0;
      end

      // Advance the pointers
      if (cand_skip || cand_close || job_handshake || job_withdraw) begin
        est_ptr_q <= est_ptr_q + SlotW'(1);
      end
      if (data_close) data_ptr_q <= data_ptr_q + SlotW'(1);
      if (free_go) head_q <= head_q + SlotW'(1);
      count_q <= count_q + SlotCountW'(desc_new_valid) - SlotCountW'(free_go);
    end
  end

  // Delay the close a cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      close_pending_q <= 1'b0;
      close_slot_q    <= '0;
    end else if (soft_reset_i) begin
      close_pending_q <= 1'b0;
      close_slot_q    <= '0;
    end else begin
      close_pending_q <= cand_close;
      if (cand_close) close_slot_q <= est_ptr_q;
    end
  end

  // Finish the flush
  assign flush_done = flush_busy_q && (count_q == '0) && !desc_busy && !bind_busy
      && (wbuf_seq_state_i[0] == BankFree) && (wbuf_seq_state_i[NumBanks-1] == BankFree);

  // Count credits and run the flush
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q      <= CreditW'(LlrFifoDepth);
      flush_busy_q  <= 1'b0;
      flush_pulse_q <= 1'b0;
    end else if (soft_reset_i) begin
      credit_q      <= CreditW'(LlrFifoDepth);
      flush_busy_q  <= 1'b0;
      flush_pulse_q <= 1'b0;
    end else begin
      credit_q      <= credit_next;
      flush_pulse_q <= flush_start;
      if (flush_start) flush_busy_q <= 1'b1;
      else if (flush_done) flush_busy_q <= 1'b0;
    end
  end

  assign seq_demap_flush_o = flush_pulse_q;

  // Register the event pulses
  // Count a packet at its handshake, because a soft reset can drop a descriptor in validation.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q                           <= '0;
      events_q.packet                    <= snap_write;
      events_q.malformed                 <= desc_malformed;
      events_q.malformed[MalDataOrder]   <= mal_order;
      events_q.malformed[MalDataEarly]   <= mal_early;
      events_q.malformed[MalDataNoLast]  <= mal_no_last;
      events_q.malformed[MalDataTimeout] <= mal_timeout;
      events_q.data_dropped              <= data_dropped;
      events_q.fifo_stall                <= data_stall;
      events_q.late_build                <= late_build;
      // End a flush on a soft reset
      events_q.flush_done                <= soft_reset_i ? (flush_busy_q || flush_i) : flush_done;
    end
  end

  assign seq_events_o = events_q;

  logic bank_writing;

  // Find a writing bank
  always_comb begin
    bank_writing = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      if (wbuf_seq_state_i[b] == BankWriting) bank_writing = 1'b1;
    end
  end

  // Report status
  // Keep IDLE clear while a bank is WRITING, because the binder goes quiet once ingest has sent
  // a build's last tone, well before the weight store takes the last weight. A discarded build
  // holds its bank WRITING up to its end of job.
  always_comb begin
    seq_csr_status_o = '0;
    seq_csr_status_o.flush_busy = flush_busy_q;
    seq_csr_status_o.idle       = (count_q == '0) && !desc_busy && fifo_empty && !hold_valid
        && !bind_busy && !bank_writing;
    seq_csr_status_o.contexts = count_q;
    seq_csr_status_o.bank_state = wbuf_seq_state_i;
  end

endmodule
