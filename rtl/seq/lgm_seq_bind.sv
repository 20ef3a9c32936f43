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
    input logic [0:0] free_bank_i,
    input logic rebind_i,
    input logic [0:0] rebind_from_i,
    input logic [0:0] rebind_to_i,
    output logic cand_skip_o,
    output logic cand_close_o,
    output logic bind_go_o,
    output logic bind_reads_o,
    output logic [0:0] bind_read_bank_o,
    output logic [0:0] bind_job_bank_o,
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

  localparam int unsigned RefW = 3;
  localparam int unsigned PosW = 5;

  typedef enum logic [1:0] {
    BindIdle,
    BindClaim,
    BindPresent
  } bind_state_e;

  // Stage of the bank that takes over at the next window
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
  logic [0:0] job_read_bank_q;

  // Reuse window
  logic win_open_q;
  policy_e win_mode_q;
  logic [1:0] win_nw_q;
  logic [PosW-1:0] win_pos_q;
  logic [0:0] live_bank_q;
  logic next_valid_q;
  next_stage_e next_stage_q;
  logic [0:0] next_bank_q;
  logic late_flag_q;

  // Background build
  logic bg_arm_q;
  logic bg_valid_q;
  logic bg_inflight_q;
  logic bg_done_seen_q;
  logic bg_abort_pending_q;
  logic bg_abort_q;
  bg_job_t bg_job_q;
  cfg_t bg_cfg_q;
  bank_tag_t bg_tag_q;

  // Banks and commands
  logic [NumBanks-1:0][RefW-1:0] ref_q;
  logic [NumBanks-1:0] discard_req_q;
  logic [NumBanks-1:0] orphan_q;
  logic [NumBanks-1:0] stale_q;
  logic [NumBanks-1:0][1:0] stale_sel_q;
  logic cmd_valid_q;
  bank_cmd_t cmd_q;

  // Whole-slot views, of which only a few fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_state_t cand;
  ctx_snap_t cand_snap;
  ctx_state_t job_ctx;
  ctx_snap_t job_snap;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decision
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
  logic [NumBanks-1:0] pinned;
  logic free_bank_valid;
  logic [0:0] free_bank;
  logic bg_busy;
  logic bind_go;
  logic bind_claim;
  bank_tag_t claim_tag;

  // Commands
  logic cmd_go;
  bank_cmd_t cmd_next;
  logic discard_go;
  logic [0:0] discard_bank;
  logic bg_claim_go;
  logic bg_claim_fire;
  logic live_go;
  logic release_go;
  logic [0:0] release_bank;

  // Reports of the cycle
  logic job_stale_now;
  logic job_valid;
  logic job_handshake;
  logic job_withdraw;
  logic job_unbind;
  logic job_fills;
  logic done_hit;
  logic bg_handshake;
  logic end_window;

  function automatic logic readable(input bank_state_e state);
    return (state == BankReady) || (state == BankLive);
  endfunction

  // Compare only the descriptor fields that a bank records
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic tag_matches(input bank_tag_t tag, input ctx_snap_t snap);
    return (tag.tone_count == snap.desc.tone_count) && (tag.chain_mask == snap.desc.chain_mask)
        && (tag.ru_sel == snap.desc.ru_sel);
  endfunction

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

  // Pin the live bank and the bank of the next window
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      pinned[b] = (win_open_q && (live_bank_q == 1'(b))) || (next_valid_q && (next_bank_q == 1'(b)))
          || discard_req_q[b];
    end
  end

  // Pick a free bank
  always_comb begin
    free_bank_valid = 1'b0;
    free_bank       = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if ((wbuf_seq_state_i[b] == BankFree) && (ref_q[b] == '0) && !pinned[b]) begin
        free_bank_valid = 1'b1;
        free_bank       = 1'(b);
      end
    end
  end

  assign bg_busy = bg_arm_q || bg_valid_q || bg_inflight_q;

  // Decide the role of the oldest packet not yet bound
  assign cand = ctx_i[est_ptr_i];
  assign cand_snap = snap_i[est_ptr_i];
  assign cand_ready = cand.valid && !cand.taken && (bind_state_q == BindIdle) && !soft_reset_i;
  assign cand_closed = cand_snap.malformed && chest_closes_i;
  assign prev_done = !job_inflight_q && !verdict_wait_q;
  assign nw_count = PosW'(2) << cand_snap.desc.nw_code;
  assign reuse_ok   = win_open_q && (win_mode_q == cand_snap.desc.policy)
      && (win_nw_q == cand_snap.desc.nw_code);
  assign match_live = tag_matches(
      wbuf_seq_tag_i[live_bank_q], cand_snap
  ) && !stale_q[live_bank_q] && !ru_written_i[stale_sel_q[live_bank_q]];
  assign match_next = tag_matches(
      wbuf_seq_tag_i[next_bank_q], cand_snap
  ) && !stale_q[next_bank_q] && !ru_written_i[stale_sel_q[next_bank_q]];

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
        // Open the next window on the bank built during this one, and wait for a late build only
        // when the packet will use it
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
      end else if ((win_mode_q == PolicyLongDelay) && (win_pos_q + PosW'(1) == PosW'(2))) begin
        kind = KindStoreNext;
      end else begin
        kind = KindDetect;
      end
    end
  end

  assign kind_needs_claim = (kind == KindCompute) || (kind == KindComputeNext)
      || (kind == KindStoreNext);

  // Bind once the bank is free, and never start a compute job beside a background build
  always_comb begin
    bind_go = 1'b0;
    if (kind_needs_claim) begin
      bind_go = free_bank_valid && !cmd_valid_q && !kind_end_window
          && !((kind == KindCompute) && bg_busy) && !(|discard_req_q);
    end else if (kind != KindWait) begin
      bind_go = 1'b1;
    end
  end

  assign bind_claim = bind_go && kind_needs_claim;
  assign claim_tag  = tag_of(cand_snap);

  // Describe the binding to the context slot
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

  // Choose one bank command, fills and builds before live and release
  always_comb begin
    discard_go   = 1'b0;
    discard_bank = '0;
    release_go   = 1'b0;
    release_bank = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (discard_req_q[b]) begin
        discard_go   = 1'b1;
        discard_bank = 1'(b);
      end
      if ((readable(wbuf_seq_state_i[b]) || orphan_q[b]) && (ref_q[b] == '0) && !pinned[b]) begin
        release_go   = 1'b1;
        release_bank = 1'(b);
      end
    end
  end

  assign bg_claim_go = next_valid_q && (next_stage_q == NextHeld) && !bg_busy
      && (wbuf_seq_state_i[next_bank_q] == BankReady) && !end_window;
  assign live_go = win_open_q && (wbuf_seq_state_i[live_bank_q] == BankReady) && !end_window;

  always_comb begin
    cmd_go        = 1'b0;
    cmd_next      = '0;
    bg_claim_fire = 1'b0;
    if (!cmd_valid_q && !soft_reset_i) begin
      if (discard_go) begin
        cmd_go        = 1'b1;
        cmd_next.op   = BankCmdDiscard;
        cmd_next.bank = discard_bank;
      end else if (bind_claim) begin
        cmd_go        = 1'b1;
        cmd_next.op   = BankCmdClaim;
        cmd_next.bank = free_bank;
        cmd_next.tag  = claim_tag;
      end else if (bg_claim_go) begin
        bg_claim_fire = 1'b1;
        cmd_go        = 1'b1;
        cmd_next.op   = BankCmdClaim;
        cmd_next.bank = next_bank_q;
        cmd_next.tag  = bg_tag_q;
      end else if (live_go) begin
        cmd_go        = 1'b1;
        cmd_next.op   = BankCmdLive;
        cmd_next.bank = live_bank_q;
      end else if (release_go) begin
        cmd_go        = 1'b1;
        cmd_next.op   = BankCmdRelease;
        cmd_next.bank = release_bank;
      end
    end
  end

  // Hide a reuse job once its bank is stale, also in the cycle in which the table write arrives
  // The register block reports a table write one cycle after it completes, and a job can be
  // presented in the cycle its bank turns stale, so a job taken then would bind to a stale bank.
  // The job is taken back instead.
  assign job_stale_now = job_reuse_q
      && (stale_q[job_read_bank_q] || ru_written_i[stale_sel_q[job_read_bank_q]]);
  assign job_valid = job_valid_q && !job_stale_now;

  // Collect the handshakes and reports of the cycle
  assign job_handshake = job_valid && ingest_seq_job_ready_i;
  assign job_fills = (job_q.role == RoleCompute) || (job_q.role == RoleStoreH);
  assign done_hit = ingest_seq_done_i && job_inflight_q;
  assign bg_handshake = bg_valid_q && ingest_seq_bg_ready_i;
  assign job_ctx = ctx_i[job_slot_q];
  assign job_snap = snap_i[job_slot_q];

  // Withdraw an untaken job during a flush, because its estimates may never come
  assign job_withdraw = job_valid_q && !job_handshake && flush_busy_i;

  // Take back an untaken reuse job once its bank turns stale, because the packet is bound only when
  // ingest takes the job and must then compute its own weights
  assign job_unbind = job_valid_q && job_stale_now && !flush_busy_i;

  // A trip, a fall-back and a flush all end the window the same way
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
        // Wait one cycle so that wbuf shows the bank as claimed before the job is seen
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

      // Remember whether the job reads a bank that another packet built
      if (bind_go) begin
        job_reuse_q     <= (kind == KindDetect) || (kind == KindDetectNext)
            || (kind == KindComputeNext) || (kind == KindStoreNext);
        job_read_bank_q <= bind_read_bank_o;
      end
    end
  end

  // Build the job fields from the snapshot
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

  // Read the wide fields of the presented job from its snapshot, which holds still until the job
  // is taken, to avoid a second copy of the RU table and the noise variances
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
      // Count window packets and start the next bank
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

      // Open a window on a clean compute bank, or ready the next bank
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
      if (bg_claim_fire) next_stage_q <= NextBuilding;
      if ((next_stage_q == NextBuilding) && bg_done_seen_q && !bg_busy
          && (wbuf_seq_state_i[next_bank_q] == BankReady)) begin
        next_stage_q <= NextReady;
      end

      // End the window on a trip, a fall-back or a flush
      if (end_window) begin
        win_open_q   <= 1'b0;
        next_valid_q <= 1'b0;
        next_stage_q <= NextNone;
        late_flag_q  <= 1'b0;
      end
    end
  end

  assign late_build_o = kind_late && !late_flag_q;

  // Run the background build
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_arm_q           <= 1'b0;
      bg_valid_q         <= 1'b0;
      bg_inflight_q      <= 1'b0;
      bg_done_seen_q     <= 1'b0;
      bg_abort_pending_q <= 1'b0;
      bg_abort_q         <= 1'b0;
      discard_req_q      <= '0;
    end else if (soft_reset_i) begin
      bg_arm_q           <= 1'b0;
      bg_valid_q         <= 1'b0;
      bg_inflight_q      <= 1'b0;
      bg_done_seen_q     <= 1'b0;
      bg_abort_pending_q <= 1'b0;
      bg_abort_q         <= 1'b0;
      discard_req_q      <= '0;
    end else begin
      // Claim the stored bank, then present the build a cycle later
      bg_arm_q <= 1'b0;
      if (bg_claim_fire) begin
        bg_arm_q       <= 1'b1;
        bg_done_seen_q <= 1'b0;
      end
      if (bg_arm_q) bg_valid_q <= 1'b1;
      if (bg_handshake) begin
        bg_valid_q    <= 1'b0;
        bg_inflight_q <= 1'b1;
      end
      if (ingest_seq_bg_done_i) begin
        bg_inflight_q  <= 1'b0;
        bg_done_seen_q <= 1'b1;
      end

      // Abort a build that no longer has a window
      if (end_window && next_valid_q && (next_stage_q == NextBuilding)) begin
        bg_abort_pending_q <= 1'b1;
      end
      bg_abort_q <= 1'b0;
      if (bg_abort_pending_q && bg_inflight_q && !ingest_seq_bg_done_i) begin
        bg_abort_q         <= 1'b1;
        bg_abort_pending_q <= 1'b0;
      end else if (bg_abort_pending_q && !bg_busy) begin
        bg_abort_pending_q <= 1'b0;
      end

      for (int b = 0; b < NumBanks; b++) begin
        if (end_window && next_valid_q && (next_stage_q == NextBuilding) && (next_bank_q == 1'(b))) begin
          discard_req_q[b] <= 1'b1;
        end else if (cmd_go && (cmd_next.op == BankCmdDiscard) && (cmd_next.bank == 1'(b))) begin
          discard_req_q[b] <= 1'b0;
        end
      end
    end
  end

  // Hold the source of the background build
  always_ff @(posedge clk) begin
    if (bind_go && (kind == KindStoreNext)) begin
      bg_cfg_q            <= cand_snap.cfg;
      bg_tag_q            <= claim_tag;
      bg_job_q.bank       <= free_bank;
      bg_job_q.tag        <= cand_snap.desc.tag;
      bg_job_q.tone_count <= cand_snap.desc.tone_count;
      if (cand_snap.cfg.ld_interval == '0) bg_job_q.interval <= 8'(nw_count);
      else if (cand_snap.cfg.ld_interval < 8'd2) bg_job_q.interval <= 8'd2;
      else bg_job_q.interval <= cand_snap.cfg.ld_interval;
    end
  end

  assign seq_ingest_bg_valid_o = bg_valid_q;
  assign seq_ingest_bg_job_o   = bg_job_q;
  assign seq_ingest_bg_abort_o = bg_abort_q;
  assign bg_cfg_o              = bg_cfg_q;

  // Count bank references
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= '0;
    end else if (soft_reset_i) begin
      ref_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        ref_q[b] <= ref_q[b]
            + RefW'(bind_go && bind_reads_o && (bind_read_bank_o == 1'(b)))
            + RefW'(rebind_i && (rebind_to_i == 1'(b)))
            - RefW'(rebind_i && (rebind_from_i == 1'(b)))
            - RefW'(job_unbind && (job_read_bank_q == 1'(b)))
            - RefW'(free_go_i && free_reads_i && (free_bank_i == 1'(b)));
      end
    end
  end

  // Issue bank commands
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '0;
    end else if (soft_reset_i) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '0;
    end else begin
      cmd_valid_q <= cmd_go;
      if (cmd_go) cmd_q <= cmd_next;
    end
  end

  // Release a bank claimed for a job taken back at once, because no write of that job can come
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_q <= '0;
    end else if (soft_reset_i) begin
      orphan_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if ((job_withdraw || job_unbind) && job_fills && (job_q.bank == 1'(b))) begin
          orphan_q[b] <= 1'b1;
        end else if (cmd_go && (cmd_next.op == BankCmdRelease) && (cmd_next.bank == 1'(b))) begin
          orphan_q[b] <= 1'b0;
        end
      end
    end
  end

  // Mark a bank stale once its RU table is written after its source packet took the table
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q     <= '0;
      stale_sel_q <= '0;
    end else if (soft_reset_i) begin
      stale_q     <= '0;
      stale_sel_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (bind_claim && (free_bank == 1'(b))) begin
          stale_q[b]     <= cand.ru_stale || ru_written_i[cand_snap.desc.ru_sel];
          stale_sel_q[b] <= cand_snap.desc.ru_sel;
        end else if (ru_written_i[stale_sel_q[b]]) begin
          stale_q[b] <= 1'b1;
        end
      end
    end
  end

  assign seq_wbuf_cmd_valid_o = cmd_valid_q;
  assign seq_wbuf_cmd_o = cmd_q;

  // Report work still under way
  assign busy_o = (bind_state_q != BindIdle) || job_inflight_q || verdict_wait_q || bg_busy
      || bg_abort_pending_q || cmd_valid_q || (discard_req_q != '0) || (orphan_q != '0);

endmodule
