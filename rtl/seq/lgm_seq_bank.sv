// Bank commands and background build
module lgm_seq_bank
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input bind_window_t window_i,
    input bind_request_t request_i,
    input logic [NumRuTables-1:0] ru_written_i,
    input logic free_go_i,
    input logic free_reads_i,
    input logic [BankW-1:0] free_bank_i,
    input logic rebind_i,
    input logic [BankW-1:0] rebind_from_i,
    input logic [BankW-1:0] rebind_to_i,
    output bank_view_t view_o,
    output logic bg_claim_o,
    output cfg_t bg_cfg_o,
    output logic seq_ingest_bg_valid_o,
    input logic ingest_seq_bg_ready_i,
    output bg_job_t seq_ingest_bg_job_o,
    output logic seq_ingest_bg_abort_o,
    input logic ingest_seq_bg_done_i,
    output logic seq_wbuf_cmd_valid_o,
    output bank_cmd_t seq_wbuf_cmd_o,
    input bank_state_e [NumBanks-1:0] wbuf_seq_state_i
);

  localparam int unsigned RefW = 3;
  localparam int unsigned MinInterval = 2;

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
  logic [NumBanks-1:0][RuSelW-1:0] stale_sel_q;
  logic [NumBanks-1:0] build_q;
  logic [NumBanks-1:0] dropped_q;
  logic [NumBanks-1:0] refilled_q;
  logic [NumBanks-1:0] writing_q;
  logic cmd_valid_q;
  bank_cmd_t cmd_q;

  // Choice of the cycle
  logic [NumBanks-1:0] pinned;
  logic [NumBanks-1:0] clear;
  logic [NumBanks-1:0] spare;
  logic [NumBanks-1:0] abandon;
  logic free_bank_valid;
  logic free_bank_clear;
  logic [BankW-1:0] free_bank;
  logic bg_busy;
  logic cmd_go;
  bank_cmd_t cmd_next;
  logic discard_go;
  logic [BankW-1:0] discard_bank;
  logic bg_claim_go;
  logic bg_claim_fire;
  logic live_go;
  logic release_go;
  logic [BankW-1:0] release_bank;
  logic bg_handshake;

  // Check for readable weights
  function automatic logic readable(input bank_state_e state);
    return (state == BankReady) || (state == BankLive);
  endfunction

  // Pin the window banks
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      pinned[b] = (window_i.open && (window_i.live_bank == BankW'(b)))
          || (window_i.next_valid && (window_i.next_bank == BankW'(b))) || discard_req_q[b];
    end
  end

  assign bg_busy = bg_arm_q || bg_valid_q || bg_inflight_q;

  // Find banks that no packet will read
  // A discarded build can be claimed again for a weight build before its last writes arrive,
  // because those writes leave the pipeline ahead of the new job's and the weight store drops
  // them. Only one such build may drain per bank, so a bank claimed this way is not taken over
  // again until a weight build has ended in it.
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      clear[b] = (wbuf_seq_state_i[b] == BankFree) && (ref_q[b] == '0) && !pinned[b];
      spare[b] = (wbuf_seq_state_i[b] == BankWriting) && dropped_q[b] && !refilled_q[b]
          && !orphan_q[b] && (ref_q[b] == '0) && !pinned[b] && !bg_busy;
      abandon[b] = (wbuf_seq_state_i[b] == BankWriting) && build_q[b] && !dropped_q[b]
          && !orphan_q[b] && (ref_q[b] == '0) && !pinned[b] && !window_i.fill_wait[b]
          && !(cmd_valid_q && (cmd_q.bank == BankW'(b)));
    end
  end

  // Pick a free bank, a discarded build after every free one
  always_comb begin
    free_bank_valid = 1'b0;
    free_bank_clear = 1'b0;
    free_bank       = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (spare[b]) begin
        free_bank_valid = 1'b1;
        free_bank       = BankW'(b);
      end
    end
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (clear[b]) begin
        free_bank_valid = 1'b1;
        free_bank_clear = 1'b1;
        free_bank       = BankW'(b);
      end
    end
  end

  // Report to the binder
  always_comb begin
    view_o = '0;
    view_o.free_valid = free_bank_valid;
    view_o.free_clear = free_bank_clear;
    view_o.free_bank = free_bank;
    view_o.cmd_valid = cmd_valid_q;
    view_o.discard_pending = |discard_req_q;
    view_o.bg_busy = bg_busy;
    view_o.bg_done_seen = bg_done_seen_q;
    view_o.busy            = bg_busy || bg_abort_pending_q || cmd_valid_q || (discard_req_q != '0)
        || (orphan_q != '0);
    for (int b = 0; b < NumBanks; b++) begin
      view_o.stale[b] = stale_q[b] || ru_written_i[stale_sel_q[b]];
    end
  end

  // Find discards and releases
  always_comb begin
    discard_go   = 1'b0;
    discard_bank = '0;
    release_go   = 1'b0;
    release_bank = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (discard_req_q[b]) begin
        discard_go   = 1'b1;
        discard_bank = BankW'(b);
      end
      if ((readable(wbuf_seq_state_i[b]) || orphan_q[b]) && (ref_q[b] == '0) && !pinned[b]) begin
        release_go   = 1'b1;
        release_bank = BankW'(b);
      end
    end
  end

  // Check the build claim and the live bank
  assign bg_claim_go = window_i.next_valid && window_i.next_held && !bg_busy
      && (wbuf_seq_state_i[window_i.next_bank] == BankReady) && !request_i.end_window;
  assign live_go = window_i.open && (wbuf_seq_state_i[window_i.live_bank] == BankReady)
      && !request_i.end_window;

  // Pick one command, fills and builds first
  always_comb begin
    cmd_go        = 1'b0;
    cmd_next      = '0;
    bg_claim_fire = 1'b0;
    if (!cmd_valid_q && !soft_reset_i) begin
      if (discard_go) begin
        cmd_go        = 1'b1;
        cmd_next.op   = BankCmdDiscard;
        cmd_next.bank = discard_bank;
      end else if (request_i.claim) begin
        cmd_go        = 1'b1;
        cmd_next.op   = BankCmdClaim;
        cmd_next.bank = free_bank;
        cmd_next.tag  = request_i.claim_tag;
      end else if (bg_claim_go) begin
        bg_claim_fire = 1'b1;
        cmd_go        = 1'b1;
        cmd_next.op   = BankCmdClaim;
        cmd_next.bank = window_i.next_bank;
        cmd_next.tag  = bg_tag_q;
      end else if (live_go) begin
        cmd_go        = 1'b1;
        cmd_next.op   = BankCmdLive;
        cmd_next.bank = window_i.live_bank;
      end else if (release_go) begin
        cmd_go        = 1'b1;
        cmd_next.op   = BankCmdRelease;
        cmd_next.bank = release_bank;
      end
    end
  end

  assign bg_claim_o   = bg_claim_fire;
  assign bg_handshake = bg_valid_q && ingest_seq_bg_ready_i;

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
      // Claim, then present a cycle later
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

      // Abort an orphaned build
      if (request_i.end_window && window_i.next_valid && window_i.next_building) begin
        bg_abort_pending_q <= 1'b1;
      end
      bg_abort_q <= 1'b0;
      if (bg_abort_pending_q && bg_inflight_q && !ingest_seq_bg_done_i) begin
        bg_abort_q         <= 1'b1;
        bg_abort_pending_q <= 1'b0;
      end else if (bg_abort_pending_q && !bg_busy) begin
        bg_abort_pending_q <= 1'b0;
      end

      // Discard the aborted bank and every build that no packet will read
      for (int b = 0; b < NumBanks; b++) begin
        if (request_i.end_window && window_i.next_valid && window_i.next_building
            && (window_i.next_bank == BankW'(b))) begin
          discard_req_q[b] <= 1'b1;
        end else if (abandon[b]) begin
          discard_req_q[b] <= 1'b1;
        end else if (cmd_go && (cmd_next.op == BankCmdDiscard)
            && (cmd_next.bank == BankW'(b))) begin
          discard_req_q[b] <= 1'b0;
        end
      end
    end
  end

  // Hold the build source
  always_ff @(posedge clk) begin
    if (request_i.store_next) begin
      bg_cfg_q            <= request_i.cand_cfg;
      bg_tag_q            <= request_i.claim_tag;
      bg_job_q.bank       <= free_bank;
      bg_job_q.tag        <= request_i.claim_tag.src_tag;
      bg_job_q.tone_count <= request_i.claim_tag.tone_count;
      if (request_i.cand_cfg.ld_interval == '0) begin
        bg_job_q.interval <= IntervalW'(request_i.nw_count);
      end else if (request_i.cand_cfg.ld_interval < IntervalW'(MinInterval)) begin
        bg_job_q.interval <= IntervalW'(MinInterval);
      end else begin
        bg_job_q.interval <= request_i.cand_cfg.ld_interval;
      end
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
            + RefW'(request_i.read_go && (request_i.read_bank == BankW'(b)))
            + RefW'(rebind_i && (rebind_to_i == BankW'(b)))
            - RefW'(rebind_i && (rebind_from_i == BankW'(b)))
            - RefW'(request_i.unbind && (request_i.unbind_bank == BankW'(b)))
            - RefW'(free_go_i && free_reads_i && (free_bank_i == BankW'(b)));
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

  // Release the bank of a job taken back at once, because no write of that job can come.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_q <= '0;
    end else if (soft_reset_i) begin
      orphan_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (request_i.orphan && (request_i.orphan_bank == BankW'(b))) begin
          orphan_q[b] <= 1'b1;
        end else if (cmd_go && (cmd_next.op == BankCmdRelease)
            && (cmd_next.bank == BankW'(b))) begin
          orphan_q[b] <= 1'b0;
        end
      end
    end
  end

  // Mark banks stale on table writes
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q     <= '0;
      stale_sel_q <= '0;
    end else if (soft_reset_i) begin
      stale_q     <= '0;
      stale_sel_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (request_i.claim && (free_bank == BankW'(b))) begin
          stale_q[b]     <= request_i.cand_ru_stale || ru_written_i[request_i.claim_tag.ru_sel];
          stale_sel_q[b] <= request_i.claim_tag.ru_sel;
        end else if (ru_written_i[stale_sel_q[b]]) begin
          stale_q[b] <= 1'b1;
        end
      end
    end
  end

  // Follow the builds and their discards
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      build_q    <= '0;
      dropped_q  <= '0;
      refilled_q <= '0;
      writing_q  <= '0;
    end else if (soft_reset_i) begin
      build_q    <= '0;
      dropped_q  <= '0;
      refilled_q <= '0;
      writing_q  <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        writing_q[b] <= wbuf_seq_state_i[b] == BankWriting;
        if (wbuf_seq_state_i[b] != BankWriting) dropped_q[b] <= 1'b0;
        if (writing_q[b] && readable(wbuf_seq_state_i[b]) && build_q[b]) refilled_q[b] <= 1'b0;
        if (cmd_go && (cmd_next.bank == BankW'(b))) begin
          if (cmd_next.op == BankCmdClaim) begin
            build_q[b]   <= !request_i.store_next || bg_claim_fire;
            dropped_q[b] <= 1'b0;
            if (dropped_q[b] && (wbuf_seq_state_i[b] == BankWriting)) refilled_q[b] <= 1'b1;
          end else if (cmd_next.op == BankCmdDiscard) begin
            dropped_q[b] <= wbuf_seq_state_i[b] == BankWriting;
          end
        end
      end
    end
  end

  // Send the command
  assign seq_wbuf_cmd_valid_o = cmd_valid_q;
  assign seq_wbuf_cmd_o = cmd_q;

endmodule
