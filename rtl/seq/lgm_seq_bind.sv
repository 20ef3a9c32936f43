// Role and bank binding
module lgm_seq_bind
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input ctx_state_t [NumContexts-1:0] ctx_i,
    input ctx_snap_t [NumContexts-1:0] snap_i,
    input logic [NumRuTables-1:0] ru_written_i,
    input logic [SlotW-1:0] est_ptr_i,
    input logic chest_closes_i,
    input logic flush_start_i,
    input logic flush_busy_i,
    input logic verdict_valid_i,
    input logic verdict_hit_i,
    input logic verdict_trip_i,
    input logic free_go_i,
    input logic free_reads_i,
    input logic [BankW-1:0] free_bank_i,
    input logic rebind_i,
    input logic [BankW-1:0] rebind_from_i,
    input logic [BankW-1:0] rebind_to_i,
    output logic cand_skip_o,
    output logic cand_close_o,
    output logic bind_go_o,
    output logic bind_reads_o,
    output logic [BankW-1:0] bind_read_bank_o,
    output logic [BankW-1:0] bind_job_bank_o,
    output logic bind_opener_o,
    output logic bind_next_writer_o,
    output logic bind_fills_own_o,
    output logic job_handshake_o,
    output logic job_withdraw_o,
    output logic job_unbind_o,
    output logic job_detect_o,
    output logic job_builds_o,
    output logic done_hit_o,
    output logic [SlotW-1:0] job_slot_o,
    output logic busy_o,
    output logic late_build_o,
    output cfg_t bg_cfg_o,
    output logic seq_ingest_job_valid_o,
    input logic ingest_seq_job_ready_i,
    output chest_job_t seq_ingest_job_o,
    input logic ingest_seq_done_i,
    input logic done_clean_i,
    output logic seq_ingest_bg_valid_o,
    input logic ingest_seq_bg_ready_i,
    output bg_job_t seq_ingest_bg_job_o,
    output logic seq_ingest_bg_abort_o,
    input logic ingest_seq_bg_done_i,
    output logic seq_wbuf_cmd_valid_o,
    output bank_cmd_t seq_wbuf_cmd_o,
    input bank_state_e [NumBanks-1:0] wbuf_seq_state_i,
    input bank_tag_t [NumBanks-1:0] wbuf_seq_tag_i
);

  localparam int unsigned PosW = WinPosW;
  localparam int unsigned MinWindow = 2;
  localparam int unsigned StorePacket = 2;

  // Binder states
  typedef enum logic [1:0] {
    BindIdle,
    BindClaim,
    BindPresent
  } bind_state_e;

  // Next bank stages
  typedef enum logic [2:0] {
    NextNone,
    NextWriting,
    NextHeld,
    NextBuilding,
    NextReady
  } next_stage_e;

  // Estimate job
  bind_state_e bind_state_q;
  chest_job_t job_q;
  logic job_valid_q;
  logic job_inflight_q;
  logic [SlotW-1:0] job_slot_q;
  logic verdict_wait_q;
  logic job_reuse_q;
  logic [BankW-1:0] job_read_bank_q;

  // Reuse window
  logic win_open_q;
  policy_e win_mode_q;
  logic [NwCodeW-1:0] win_nw_q;
  logic [PosW-1:0] win_pos_q;
  logic [BankW-1:0] live_bank_q;
  logic next_valid_q;
  next_stage_e next_stage_q;
  logic [BankW-1:0] next_bank_q;
  logic late_flag_q;

  // Bank control
  bind_window_t bind_bank_window;
  bind_request_t bind_bank_request;
  bank_view_t bank_bind_view;
  logic bank_bind_bg_claim;

  // Whole-slot views, partly read
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_state_t cand;
  ctx_snap_t cand_snap;
  ctx_state_t job_ctx;
  ctx_snap_t job_snap;
  /* verilator lint_on UNUSEDSIGNAL */

  // Binding decision
  logic cand_ready;
  logic cand_closed;
  logic prev_done;
  logic [PosW-1:0] nw_count;
  logic reuse_ok;
  logic match_live;
  logic match_next;
  bind_kind_e kind;
  logic kind_end_window;
  logic kind_late;
  logic kind_needs_claim;
  logic free_bank_valid;
  logic free_bank_clear;
  logic [BankW-1:0] free_bank;
  logic [NumBanks-1:0] fill_wait;
  logic bg_busy;
  logic bind_go;
  logic bind_claim;
  bank_tag_t claim_tag;

  // Reports of the cycle
  logic job_stale_now;
  logic job_valid;
  logic job_handshake;
  logic job_withdraw;
  logic job_unbind;
  logic job_fills;
  logic done_hit;
  logic end_window;

  // Compare the recorded fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic tag_matches(input bank_tag_t tag, input ctx_snap_t snap);
    return (tag.tone_count == snap.desc.tone_count) && (tag.chain_mask == snap.desc.chain_mask)
        && (tag.ru_sel == snap.desc.ru_sel);
  endfunction

  // Form a bank tag
  function automatic bank_tag_t tag_of(input ctx_snap_t snap);
    bank_tag_t tag;
    tag            = '0;
    tag.clean      = 1'b1;
    tag.src_tag    = snap.desc.tag;
    tag.tone_count = snap.desc.tone_count;
    tag.chain_mask = snap.desc.chain_mask;
    tag.ru_sel     = snap.desc.ru_sel;
    tag.policy     = snap.desc.policy;
    tag.nw_code    = snap.desc.nw_code;
    return tag;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Unpack the bank view
  assign free_bank_valid = bank_bind_view.free_valid;
  assign free_bank_clear = bank_bind_view.free_clear;
  assign free_bank = bank_bind_view.free_bank;
  assign bg_busy = bank_bind_view.bg_busy;

  // Pick the candidate's role
  assign cand = ctx_i[est_ptr_i];
  assign cand_snap = snap_i[est_ptr_i];
  assign cand_ready = cand.valid && !cand.taken && (bind_state_q == BindIdle) && !soft_reset_i;
  assign cand_closed = cand_snap.malformed && chest_closes_i;
  assign prev_done = !job_inflight_q && !verdict_wait_q;
  assign nw_count = PosW'(MinWindow) << cand_snap.desc.nw_code;
  assign reuse_ok   = win_open_q && (win_mode_q == cand_snap.desc.policy)
      && (win_nw_q == cand_snap.desc.nw_code);
  assign match_live = tag_matches(
      wbuf_seq_tag_i[live_bank_q], cand_snap
  ) && !bank_bind_view.stale[live_bank_q];
  assign match_next = tag_matches(
      wbuf_seq_tag_i[next_bank_q], cand_snap
  ) && !bank_bind_view.stale[next_bank_q];

  always_comb begin
    kind            = KindWait;
    kind_end_window = 1'b0;
    kind_late       = 1'b0;
    if (cand_ready && !cand.flushed && !cand_closed && prev_done) begin
      if (cand_snap.malformed) begin
        kind = KindDrop;
      end else if ((cand_snap.desc.policy == PolicyRecompute) || !reuse_ok) begin
        kind            = KindCompute;
        kind_end_window = win_open_q || next_valid_q;
      end else if (win_pos_q == nw_count) begin
        // Move to the next bank, waiting out a late build
        if (next_valid_q && (next_stage_q == NextReady) && match_next) begin
          kind = KindDetectNext;
        end else if (next_valid_q && (next_stage_q != NextReady) && match_next) begin
          kind      = KindWait;
          kind_late = 1'b1;
        end else begin
          kind            = KindCompute;
          kind_end_window = 1'b1;
        end
      end else if (!match_live) begin
        kind            = KindCompute;
        kind_end_window = 1'b1;
      end else if ((win_mode_q == PolicyShortDelay) && (win_pos_q + PosW'(1) == nw_count)) begin
        kind = KindComputeNext;
      end else if ((win_mode_q == PolicyLongDelay)
          && (win_pos_q + PosW'(1) == PosW'(StorePacket))) begin
        kind = KindStoreNext;
      end else begin
        kind = KindDetect;
      end
    end
  end

  assign kind_needs_claim = (kind == KindCompute) || (kind == KindComputeNext)
      || (kind == KindStoreNext);

  // Bind once a bank is free
  always_comb begin
    bind_go = 1'b0;
    if (kind_needs_claim) begin
      bind_go = free_bank_valid && !bank_bind_view.cmd_valid && !kind_end_window
          && !((kind == KindCompute) && bg_busy) && !bank_bind_view.discard_pending
          && ((kind != KindStoreNext) || free_bank_clear);
    end else if (kind != KindWait) begin
      bind_go = 1'b1;
    end
  end

  assign bind_claim = bind_go && kind_needs_claim;
  assign claim_tag  = tag_of(cand_snap);

  // Describe the binding
  always_comb begin
    bind_reads_o       = kind != KindDrop;
    bind_opener_o      = (kind == KindCompute) && (cand_snap.desc.policy != PolicyRecompute);
    bind_next_writer_o = (kind == KindComputeNext) || (kind == KindStoreNext);
    bind_fills_own_o   = kind == KindComputeNext;
    unique case (kind)
      KindCompute: begin
        bind_read_bank_o = free_bank;
        bind_job_bank_o  = free_bank;
      end
      KindComputeNext, KindStoreNext: begin
        bind_read_bank_o = live_bank_q;
        bind_job_bank_o  = free_bank;
      end
      KindDetectNext: begin
        bind_read_bank_o = next_bank_q;
        bind_job_bank_o  = next_bank_q;
      end
      default: begin
        bind_read_bank_o = live_bank_q;
        bind_job_bank_o  = live_bank_q;
      end
    endcase
  end

  assign cand_skip_o = cand_ready && cand.flushed;
  assign cand_close_o = cand_ready && !cand.flushed && cand_closed;
  assign bind_go_o = bind_go;

  // Hide a reuse job on a stale bank
  // The register block reports a table write a cycle late, so a job presented as its bank turns
  // stale is hidden and taken back rather than bound to that bank.
  assign job_stale_now = job_reuse_q && bank_bind_view.stale[job_read_bank_q];
  assign job_valid = job_valid_q && !job_stale_now;

  // Collect the handshakes
  assign job_handshake = job_valid && ingest_seq_job_ready_i;
  assign job_fills = (job_q.role == RoleCompute) || (job_q.role == RoleStoreH);
  assign done_hit = ingest_seq_done_i && job_inflight_q;
  assign job_ctx = ctx_i[job_slot_q];
  assign job_snap = snap_i[job_slot_q];

  // Withdraw an untaken job during a flush, because its estimates may never come.
  assign job_withdraw = job_valid_q && !job_handshake && flush_busy_i;

  // Take back an untaken reuse job on a stale bank, so that the packet binds again and computes
  // its own weights.
  assign job_unbind = job_valid_q && job_stale_now && !flush_busy_i;

  // End the window
  assign end_window = kind_end_window || (verdict_hit_i && verdict_trip_i) || flush_start_i
      || job_unbind;

  // Present the estimate job
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_state_q    <= BindIdle;
      job_valid_q     <= 1'b0;
      job_inflight_q  <= 1'b0;
      job_slot_q      <= '0;
      verdict_wait_q  <= 1'b0;
      job_reuse_q     <= 1'b0;
      job_read_bank_q <= '0;
    end else if (soft_reset_i) begin
      bind_state_q    <= BindIdle;
      job_valid_q     <= 1'b0;
      job_inflight_q  <= 1'b0;
      job_slot_q      <= '0;
      verdict_wait_q  <= 1'b0;
      job_reuse_q     <= 1'b0;
      job_read_bank_q <= '0;
    end else begin
      unique case (bind_state_q)
        BindIdle: begin
          if (bind_claim) begin
            bind_state_q <= BindClaim;
          end else if (bind_go) begin
            bind_state_q <= BindPresent;
            job_valid_q  <= 1'b1;
          end
        end
        // Wait a cycle so that wbuf shows the bank claimed before the job is seen.
        BindClaim: begin
          bind_state_q <= BindPresent;
          job_valid_q  <= 1'b1;
        end
        default: begin
          if (job_handshake || job_withdraw || job_unbind) begin
            bind_state_q <= BindIdle;
            job_valid_q  <= 1'b0;
          end
        end
      endcase

      if (job_handshake) begin
        job_inflight_q <= 1'b1;
        job_slot_q     <= est_ptr_i;
        verdict_wait_q <= job_q.detect;
      end else if (done_hit) begin
        job_inflight_q <= 1'b0;
      end

      if (verdict_valid_i && !job_handshake) verdict_wait_q <= 1'b0;

      // Note a job on a reused bank
      if (bind_go) begin
        job_reuse_q     <= (kind == KindDetect) || (kind == KindDetectNext)
            || (kind == KindComputeNext) || (kind == KindStoreNext);
        job_read_bank_q <= bind_read_bank_o;
      end
    end
  end

  // Build the job fields
  always_ff @(posedge clk) begin
    if (bind_go) begin
      job_q.bank        <= '0;
      job_q.tag         <= cand_snap.desc.tag;
      job_q.tone_count  <= cand_snap.desc.tone_count;
      job_q.chain_mask  <= cand_snap.desc.chain_mask;
      job_q.noise_var   <= '0;
      job_q.ru_table    <= '0;
      job_q.ctx         <= CtxW'(est_ptr_i);
      job_q.detect      <= 1'b0;
      job_q.detect_bank <= live_bank_q;
      unique case (kind)
        KindCompute: begin
          job_q.role <= RoleCompute;
          job_q.bank <= free_bank;
        end
        KindComputeNext: begin
          job_q.role   <= RoleCompute;
          job_q.bank   <= free_bank;
          job_q.detect <= 1'b1;
        end
        KindStoreNext: begin
          job_q.role   <= RoleStoreH;
          job_q.bank   <= free_bank;
          job_q.detect <= 1'b1;
        end
        KindDetect: begin
          job_q.role   <= RoleDetect;
          job_q.bank   <= live_bank_q;
          job_q.detect <= 1'b1;
        end
        KindDetectNext: begin
          job_q.role        <= RoleDetect;
          job_q.bank        <= next_bank_q;
          job_q.detect      <= 1'b1;
          job_q.detect_bank <= next_bank_q;
        end
        default: begin
          job_q.role <= RoleDrop;
        end
      endcase
    end
  end

  // Read the wide job fields from the snapshot, which holds until the job is taken, to avoid a
  // second copy of the RU table and the noise variances.
  always_comb begin
    seq_ingest_job_o           = job_q;
    seq_ingest_job_o.noise_var = cand_snap.desc.noise_var;
    seq_ingest_job_o.ru_table  = cand_snap.ru_table;
  end

  assign seq_ingest_job_valid_o = job_valid;
  assign job_handshake_o        = job_handshake;
  assign job_withdraw_o         = job_withdraw;
  assign job_unbind_o           = job_unbind;
  assign job_detect_o           = job_q.detect;
  assign job_builds_o           = job_q.role == RoleCompute;
  assign done_hit_o             = done_hit;
  assign job_slot_o             = job_slot_q;

  // Track the reuse window
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      win_open_q   <= 1'b0;
      win_mode_q   <= PolicyRecompute;
      win_nw_q     <= '0;
      win_pos_q    <= '0;
      live_bank_q  <= '0;
      next_valid_q <= 1'b0;
      next_stage_q <= NextNone;
      next_bank_q  <= '0;
      late_flag_q  <= 1'b0;
    end else if (soft_reset_i) begin
      win_open_q   <= 1'b0;
      win_mode_q   <= PolicyRecompute;
      win_nw_q     <= '0;
      win_pos_q    <= '0;
      live_bank_q  <= '0;
      next_valid_q <= 1'b0;
      next_stage_q <= NextNone;
      next_bank_q  <= '0;
      late_flag_q  <= 1'b0;
    end else begin
      // Count packets, start the next bank
      if (bind_go) begin
        unique case (kind)
          KindDetect: begin
            win_pos_q <= win_pos_q + PosW'(1);
          end
          KindComputeNext, KindStoreNext: begin
            win_pos_q    <= win_pos_q + PosW'(1);
            next_valid_q <= 1'b1;
            next_stage_q <= NextWriting;
            next_bank_q  <= free_bank;
          end
          KindDetectNext: begin
            live_bank_q  <= next_bank_q;
            win_pos_q    <= PosW'(1);
            next_valid_q <= 1'b0;
            next_stage_q <= NextNone;
            late_flag_q  <= 1'b0;
          end
          default: begin
          end
        endcase
      end

      if (kind_late) late_flag_q <= 1'b1;

      // Open a window or ready the next bank
      if (done_hit && done_clean_i && !flush_busy_i && !job_ctx.flushed) begin
        if (job_ctx.opener) begin
          win_open_q  <= 1'b1;
          win_mode_q  <= job_snap.desc.policy;
          win_nw_q    <= job_snap.desc.nw_code;
          win_pos_q   <= '0;
          live_bank_q <= job_ctx.job_bank;
        end
        if (job_ctx.next_writer && next_valid_q && (next_bank_q == job_ctx.job_bank)) begin
          next_stage_q <= (win_mode_q == PolicyLongDelay) ? NextHeld : NextReady;
        end
      end else if (done_hit && job_ctx.next_writer && (next_bank_q == job_ctx.job_bank)) begin
        next_valid_q <= 1'b0;
        next_stage_q <= NextNone;
      end

      // Follow the background build
      if (bank_bind_bg_claim) next_stage_q <= NextBuilding;
      if ((next_stage_q == NextBuilding) && bank_bind_view.bg_done_seen && !bg_busy
          && (wbuf_seq_state_i[next_bank_q] == BankReady)) begin
        next_stage_q <= NextReady;
      end

      // Close the window
      if (end_window) begin
        win_open_q   <= 1'b0;
        next_valid_q <= 1'b0;
        next_stage_q <= NextNone;
        late_flag_q  <= 1'b0;
      end
    end
  end

  assign late_build_o = kind_late && !late_flag_q;

  // Keep the bank of a fill job until the job ends and, for a filler, until its verdict, which
  // can still move the packet onto it
  always_comb begin
    fill_wait = '0;
    if (((bind_state_q != BindIdle) || job_inflight_q) && job_fills) fill_wait[job_q.bank] = 1'b1;
    for (int s = 0; s < NumContexts; s++) begin
      if (ctx_i[s].valid && ctx_i[s].bound && ctx_i[s].fills_own
          && (!ctx_i[s].taken || ctx_i[s].verdict_wait)) begin
        fill_wait[ctx_i[s].job_bank] = 1'b1;
      end
    end
  end

  // Inform the bank control
  always_comb begin
    bind_bank_window               = '0;
    bind_bank_window.open          = win_open_q;
    bind_bank_window.live_bank     = live_bank_q;
    bind_bank_window.next_valid    = next_valid_q;
    bind_bank_window.next_held     = next_stage_q == NextHeld;
    bind_bank_window.next_building = next_stage_q == NextBuilding;
    bind_bank_window.next_bank     = next_bank_q;
    bind_bank_window.fill_wait     = fill_wait;
  end

  // Pass the binder requests
  always_comb begin
    bind_bank_request               = '0;
    bind_bank_request.end_window    = end_window;
    bind_bank_request.claim         = bind_claim;
    bind_bank_request.store_next    = bind_go && (kind == KindStoreNext);
    bind_bank_request.claim_tag     = claim_tag;
    bind_bank_request.cand_cfg      = cand_snap.cfg;
    bind_bank_request.cand_ru_stale = cand.ru_stale;
    bind_bank_request.nw_count      = nw_count;
    bind_bank_request.read_go       = bind_go && bind_reads_o;
    bind_bank_request.read_bank     = bind_read_bank_o;
    bind_bank_request.unbind        = job_unbind;
    bind_bank_request.unbind_bank   = job_read_bank_q;
    bind_bank_request.orphan        = (job_withdraw || job_unbind) && job_fills;
    bind_bank_request.orphan_bank   = job_q.bank;
  end

  // Run the bank control
  lgm_seq_bank u_bank (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .soft_reset_i         (soft_reset_i),
      .window_i             (bind_bank_window),
      .request_i            (bind_bank_request),
      .ru_written_i         (ru_written_i),
      .free_go_i            (free_go_i),
      .free_reads_i         (free_reads_i),
      .free_bank_i          (free_bank_i),
      .rebind_i             (rebind_i),
      .rebind_from_i        (rebind_from_i),
      .rebind_to_i          (rebind_to_i),
      .view_o               (bank_bind_view),
      .bg_claim_o           (bank_bind_bg_claim),
      .bg_cfg_o             (bg_cfg_o),
      .seq_ingest_bg_valid_o(seq_ingest_bg_valid_o),
      .ingest_seq_bg_ready_i(ingest_seq_bg_ready_i),
      .seq_ingest_bg_job_o  (seq_ingest_bg_job_o),
      .seq_ingest_bg_abort_o(seq_ingest_bg_abort_o),
      .ingest_seq_bg_done_i (ingest_seq_bg_done_i),
      .seq_wbuf_cmd_valid_o (seq_wbuf_cmd_valid_o),
      .seq_wbuf_cmd_o       (seq_wbuf_cmd_o),
      .wbuf_seq_state_i     (wbuf_seq_state_i)
  );

  // Report busy
  assign busy_o = (bind_state_q != BindIdle) || job_inflight_q || verdict_wait_q
      || bank_bind_view.busy;

endmodule
