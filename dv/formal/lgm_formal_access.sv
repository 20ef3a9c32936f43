// Weight bank ownership proof
module lgm_formal_access
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned WRITE_LATENCY = 3
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic [NumBanks-1:0] wgen_write,
    input logic [NumBanks-1:0] ingest_write,
    input logic [NumBanks-1:0] eq_ok,
    input logic [NumBanks-1:0] back_ok,
    input logic pipe_clash,
    input bank_state_e [NumBanks-1:0] state_q,
    input logic [NumBanks-1:0] wbuf_bg_q,
    input logic [NumBanks-1:0] wbuf_discard_q,
    input logic [NumBanks-1:0] wbuf_drain_q,
    input logic job_busy_q,
    input chest_job_t job_q,
    input logic bg_busy_q,
    input logic [0:0] bg_bank_q,
    input logic [TagW-1:0] bg_tag_q,
    input logic [WRITE_LATENCY-1:0] pipe_valid,
    input logic [WRITE_LATENCY-1:0] pipe_eoj,
    input logic [WRITE_LATENCY-1:0][0:0] pipe_bank,
    input logic [WRITE_LATENCY-1:0][TagW-1:0] pipe_tag,
    // Only the owner tag of a bank is followed
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_tag_t [NumBanks-1:0] wbuf_tag_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] bind_state_q,
    input logic job_valid_q,
    input logic job_inflight_q,
    input chest_job_t bind_job_q,
    input logic [SlotW-1:0] job_slot_q,
    input logic [SlotW-1:0] est_ptr_q,
    input ctx_state_t [NumContexts-1:0] ctx_q,
    input logic [SlotW-1:0] head_q,
    input logic [2:0] count_q,
    input logic [2:0] desc_stage_valid,
    input logic win_open_q,
    input policy_e win_mode_q,
    input logic [1:0] win_nw_q,
    input logic [4:0] win_pos_q,
    input logic next_valid_q,
    input logic [2:0] next_stage_q,
    input logic [0:0] next_bank_q,
    input logic bg_arm_q,
    input logic bg_valid_q,
    input logic bg_inflight_q,
    input bg_job_t bg_job_q,
    // Only the packet tag of the build's bank tag is followed
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_tag_t bg_tag_q_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumBanks-1:0] discard_req_q,
    input logic [NumBanks-1:0] orphan_q,
    input logic [NumBanks-1:0] dropped_q,
    input logic [NumBanks-1:0] refilled_q,
    input logic cmd_valid_q,
    input bank_cmd_t cmd_q
);

  // Stage codes of the next bank and the binder states, as in lgm_seq_bind
  localparam logic [2:0] NextNone = 3'd0;
  localparam logic [2:0] NextWriting = 3'd1;
  localparam logic [2:0] NextHeld = 3'd2;
  localparam logic [2:0] NextBuilding = 3'd3;
  localparam logic [1:0] BindIdle = 2'd0;
  localparam logic [1:0] BindClaim = 2'd1;
  localparam logic [1:0] BindPresent = 2'd2;

  logic bg_busy;
  logic active;
  logic fills;
  logic compute;
  logic [SlotW-1:0] job_slot;
  logic opener_ctx;
  logic writer_ctx;

  assign bg_busy = bg_arm_q || bg_valid_q || bg_inflight_q;
  assign active = (bind_state_q != BindIdle) || job_inflight_q;
  assign fills = (bind_job_q.role == RoleCompute) || (bind_job_q.role == RoleStoreH);
  assign compute = bind_job_q.role == RoleCompute;
  assign job_slot = job_inflight_q ? job_slot_q : est_ptr_q;
  assign opener_ctx = ctx_q[job_slot].opener;
  assign writer_ctx = ctx_q[job_slot].next_writer;

  // Check one access per bank
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    always @(posedge clk) begin
      if (rst_ni && !soft_reset_i) begin
        bank_one_access :
        assert ((32'(wgen_write[b]) + 32'(ingest_write[b]) + 32'(eq_ok[b])
                                   + 32'(back_ok[b])) <= 32'd1);
      end
    end
  end

  // Check that no compute job runs beside a background build
  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i) bank_build_alone : assert (!pipe_clash);
  end

  // Tie the stand-ins to the binder
  always @(posedge clk) begin
    if (rst_ni) begin
      bank_link_job : assert (job_busy_q == job_inflight_q);
      bank_link_bg : assert (bg_busy_q == bg_inflight_q);
      if (job_busy_q) begin
        bank_link_role :
        assert ((job_q.role == bind_job_q.role) && (job_q.bank == bind_job_q.bank)
                && (job_q.detect == bind_job_q.detect));
      end
      if (bg_busy_q) begin
        bank_link_bg_bank : assert ((bg_bank_q == bg_job_q.bank) && (bg_tag_q == bg_job_q.tag));
      end
      if (job_busy_q) bank_link_tag : assert (job_q.tag == bind_job_q.tag);
    end
  end

  // Relate the binder states
  always @(posedge clk) begin
    if (rst_ni) begin
      bank_bind_valid : assert (job_valid_q == (bind_state_q == BindPresent));
      bank_bind_state : assert (bind_state_q != 2'd3);
      bank_bind_one : assert (!((bind_state_q != BindIdle) && job_inflight_q));
      if (bind_state_q == BindClaim) begin
        bank_bind_claim :
        assert (fills && cmd_valid_q && (cmd_q.op == BankCmdClaim) && (cmd_q.bank == bind_job_q.bank)
                && ((state_q[bind_job_q.bank] == BankFree)
                    || (compute && (state_q[bind_job_q.bank] == BankWriting)
                        && wbuf_discard_q[bind_job_q.bank] && !wbuf_drain_q[bind_job_q.bank])));
      end
      if (cmd_valid_q && (cmd_q.op == BankCmdClaim)) begin
        bank_claim_owner :
        assert (bg_arm_q || ((bind_state_q == BindClaim) && (cmd_q.bank == bind_job_q.bank)));
      end
      if (job_valid_q && fills) begin
        bank_bind_owner : assert (wbuf_tag_q[bind_job_q.bank].src_tag == bind_job_q.tag);
      end
      if (cmd_valid_q && (cmd_q.op == BankCmdClaim) && (bind_state_q == BindClaim)) begin
        bank_claim_tag : assert (cmd_q.tag.src_tag == bind_job_q.tag);
      end
      if (job_valid_q && fills) begin
        bank_bind_present :
        assert ((state_q[bind_job_q.bank] == BankWriting) && !wbuf_bg_q[bind_job_q.bank]
                && !orphan_q[bind_job_q.bank] && !discard_req_q[bind_job_q.bank]);
      end
      if (active) begin
        bank_ctx_slot :
        assert (ctx_q[job_slot].valid && (ctx_q[job_slot].taken == job_inflight_q)
                && !ctx_q[job_slot].est_done && ctx_q[job_slot].bound);
        if (opener_ctx) bank_ctx_opener : assert (compute && !bind_job_q.detect);
        if (writer_ctx) begin
          bank_ctx_writer :
          assert (bind_job_q.detect && fills && (bind_job_q.bank == ctx_q[job_slot].job_bank));
        end
      end
    end
  end

  // Keep the context slots in a ring from the head
  always @(posedge clk) begin
    if (rst_ni) begin
      bank_ring_count :
      assert ((32'(count_q) + 32'(desc_stage_valid[0]) + 32'(desc_stage_valid[1])
               + 32'(desc_stage_valid[2])) <= 32'(NumContexts));
      bank_ring_desc : assert ($countones(desc_stage_valid) <= 1);
    end
  end

  logic [SlotW-1:0] est_offset;
  logic est_open;

  assign est_offset = est_ptr_q - head_q;
  assign est_open   = ctx_q[est_ptr_q].valid && !ctx_q[est_ptr_q].taken;

  always @(posedge clk) begin
    if (rst_ni && !est_open) begin
      bank_ring_est_end : assert (est_offset == SlotW'(count_q));
    end
  end

  // Take the slots in ring order, each one after the slots ahead of it
  for (genvar slot = 0; slot < NumContexts; slot++) begin : g_slot
    logic [SlotW-1:0] offset;

    assign offset = SlotW'(slot) - head_q;

    always @(posedge clk) begin
      if (rst_ni) begin
        bank_ring_valid : assert (ctx_q[slot].valid == ({1'b0, offset} < count_q));
        if (ctx_q[slot].valid && ctx_q[slot].est_done) bank_ring_done : assert (ctx_q[slot].taken);
        if (ctx_q[slot].valid && !ctx_q[slot].taken) begin
          bank_ring_untaken : assert (est_open && (est_offset <= offset));
        end
        if (ctx_q[slot].valid && ctx_q[slot].taken && est_open) begin
          bank_ring_taken : assert (offset < est_offset);
        end
      end
    end
  end

  // Follow the reuse window
  always @(posedge clk) begin
    if (rst_ni) begin
      bank_win_next : assert (next_valid_q == (next_stage_q != NextNone));
      bank_win_stage : assert (next_stage_q <= 3'd4);
      if (next_valid_q) bank_win_open : assert (win_open_q);
      if ((next_stage_q == NextHeld) || (next_stage_q == NextBuilding)) begin
        bank_win_held : assert (win_mode_q == PolicyLongDelay);
      end
      if (next_valid_q && (win_mode_q == PolicyLongDelay)) begin
        bank_win_bg_bank : assert (bg_job_q.bank == next_bank_q);
      end
      if (bg_busy) bank_win_build : assert (!win_open_q || (win_mode_q == PolicyLongDelay));
      if (bg_busy && win_open_q) begin
        bank_win_bg_open : assert (next_valid_q && (next_stage_q == NextBuilding));
      end
      if (win_open_q) bank_win_pos_max : assert (win_pos_q <= (5'd2 << win_nw_q));
      if (next_valid_q && (win_mode_q == PolicyLongDelay)) begin
        bank_win_pos_long : assert (win_pos_q >= 5'd2);
      end
      if (next_valid_q && (win_mode_q == PolicyShortDelay)) begin
        bank_win_pos_short : assert (win_pos_q == (5'd2 << win_nw_q));
      end
      if (active && compute && !bind_job_q.detect) begin
        bank_win_compute : assert (!win_open_q && !next_valid_q && !bg_busy);
      end
      if (active && compute && bind_job_q.detect) begin
        bank_win_compute_next :
        assert (!bg_busy && (!win_open_q || (win_mode_q == PolicyShortDelay)));
      end
      if (active && fills) begin
        bank_win_fill : assert ((next_stage_q == NextNone) || (next_stage_q == NextWriting));
        bank_win_discard : assert (!discard_req_q[bind_job_q.bank]);
      end
    end
  end

  // Follow the background build into the weight store
  always @(posedge clk) begin
    if (rst_ni) begin
      if (bg_arm_q) begin
        bank_bg_arm :
        assert (cmd_valid_q && (cmd_q.op == BankCmdClaim) && (cmd_q.bank == bg_job_q.bank)
                && (state_q[bg_job_q.bank] == BankReady));
      end
      if (bg_arm_q) bank_bg_arm_tag : assert (cmd_q.tag.src_tag == bg_job_q.tag);
      if (bg_busy || (next_valid_q && (win_mode_q == PolicyLongDelay))) begin
        bank_bg_tag : assert (bg_tag_q_seq.src_tag == bg_job_q.tag);
      end
      if (bg_valid_q || bg_busy_q) begin
        bank_bg_owner : assert (wbuf_tag_q[bg_job_q.bank].src_tag == bg_job_q.tag);
        bank_bg_state :
        assert ((state_q[bg_job_q.bank] == BankWriting) && wbuf_bg_q[bg_job_q.bank]
                && !orphan_q[bg_job_q.bank]);
      end
      bank_bg_one : assert ((32'(bg_arm_q) + 32'(bg_valid_q) + 32'(bg_inflight_q)) <= 32'd1);
      if (job_busy_q && ((job_q.role == RoleCompute) || (job_q.role == RoleStoreH))) begin
        bank_job_state :
        assert ((state_q[job_q.bank] == BankWriting) && !wbuf_bg_q[job_q.bank]
                && !orphan_q[job_q.bank] && !discard_req_q[job_q.bank]);
        bank_job_owner : assert (wbuf_tag_q[job_q.bank].src_tag == job_q.tag);
      end
    end
  end

  // Find a younger slot of the same bank behind every pipeline slot
  logic [WRITE_LATENCY-1:0] younger_same;
  logic [WRITE_LATENCY-1:0] older_eoj;
  logic [WRITE_LATENCY-1:0] drained;
  logic [NumBanks-1:0] drain_eoj;

  always_comb begin
    for (int i = 0; i < WRITE_LATENCY; i++) begin
      younger_same[i] = 1'b0;
      older_eoj[i]    = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (pipe_valid[j] && (pipe_bank[j] == pipe_bank[i])) younger_same[i] = 1'b1;
      end
      for (int j = i + 1; j < WRITE_LATENCY; j++) begin
        if (pipe_valid[j] && pipe_eoj[j] && (pipe_bank[j] == pipe_bank[i])) older_eoj[i] = 1'b1;
      end
    end
  end

  // Mark the slots of a discarded build that the weight store drops, up to its end of job
  always_comb begin
    drain_eoj = '0;
    for (int i = 0; i < WRITE_LATENCY; i++) begin
      drained[i] = pipe_valid[i] && wbuf_drain_q[pipe_bank[i]] && !older_eoj[i];
      if (drained[i] && pipe_eoj[i]) drain_eoj[pipe_bank[i]] = 1'b1;
    end
  end

  // Find the writer that will end every writing bank
  logic [NumBanks-1:0] pipe_end;
  logic [NumBanks-1:0] build_end;
  logic [NumBanks-1:0] writer;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      pipe_end[b] = 1'b0;
      for (int i = 0; i < WRITE_LATENCY; i++) begin
        if (pipe_valid[i] && pipe_eoj[i] && !drained[i] && (pipe_bank[i] == 1'(b))) begin
          pipe_end[b] = 1'b1;
        end
      end
      build_end[b] = pipe_end[b] || (bg_busy_q && (bg_bank_q == 1'(b)))
          || ((bg_arm_q || bg_valid_q) && (bg_job_q.bank == 1'(b)));
      writer[b] = build_end[b] || orphan_q[b]
          || ((bind_state_q != BindIdle) && fills && (bind_job_q.bank == 1'(b)))
          || (job_busy_q && ((job_q.role == RoleCompute) || (job_q.role == RoleStoreH))
              && (job_q.bank == 1'(b)))
          || (cmd_valid_q && (cmd_q.op == BankCmdRelease) && (cmd_q.bank == 1'(b)));
    end
  end

  // Keep one discarded build draining per bank, its end of job still in the pipeline
  for (genvar b = 0; b < NumBanks; b++) begin : g_drain
    always @(posedge clk) begin
      if (rst_ni && !soft_reset_i && (state_q[b] == BankWriting)) begin
        bank_writer : assert (writer[b]);
        if (wbuf_discard_q[b]) bank_discard_writer : assert (build_end[b]);
        if (discard_req_q[b] || (cmd_valid_q && (cmd_q.op == BankCmdDiscard) && (cmd_q.bank == 1'(b))))
        begin
          bank_discard_req_writer : assert (build_end[b] && !orphan_q[b]);
        end
      end
      if (rst_ni && !soft_reset_i && wbuf_drain_q[b]) begin
        bank_drain_eoj : assert (drain_eoj[b] && refilled_q[b]);
      end
      if (rst_ni && !soft_reset_i && dropped_q[b]) begin
        bank_drop_state :
        assert ((state_q[b] != BankWriting) || wbuf_discard_q[b]
                || (cmd_valid_q && (cmd_q.op == BankCmdDiscard) && (cmd_q.bank == 1'(b))));
      end
    end
  end

  // Keep a bank whose job was taken back writing and idle until it is released
  for (genvar b = 0; b < NumBanks; b++) begin : g_orphan
    always @(posedge clk) begin
      if (rst_ni && orphan_q[b]) begin
        bank_orphan_state : assert ((state_q[b] == BankWriting) && !wbuf_bg_q[b]);
        bank_orphan_discard :
        assert (!wbuf_discard_q[b] && !discard_req_q[b]
                && !(cmd_valid_q && (cmd_q.op == BankCmdDiscard) && (cmd_q.bank == 1'(b))));
        if (next_valid_q && (next_bank_q == 1'(b))) begin
          bank_orphan_next : assert (next_stage_q == NextWriting);
        end
      end
    end
  end

  // Follow the write pipeline
  for (genvar i = 0; i < WRITE_LATENCY; i++) begin : g_stage
    always @(posedge clk) begin
      if (rst_ni && pipe_valid[i] && !drained[i]) begin
        bank_pipe_state : assert (state_q[pipe_bank[i]] == BankWriting);
        bank_pipe_owner : assert (pipe_tag[i] == wbuf_tag_q[pipe_bank[i]].src_tag);
        bank_pipe_orphan : assert (!orphan_q[pipe_bank[i]]);
        if (job_busy_q && (job_q.role == RoleStoreH)) begin
          bank_pipe_store : assert (pipe_bank[i] != job_q.bank);
        end
        if (job_valid_q && fills) bank_pipe_present : assert (pipe_bank[i] != bind_job_q.bank);
        if (bg_arm_q || bg_valid_q) bank_pipe_bg_start : assert (pipe_bank[i] != bg_job_q.bank);
        if (pipe_eoj[i]) begin
          bank_pipe_eoj : assert (!younger_same[i]);
          if (job_busy_q && (job_q.role == RoleCompute)) begin
            bank_pipe_eoj_job : assert (pipe_bank[i] != job_q.bank);
          end
          if (bg_busy_q) bank_pipe_eoj_bg : assert (pipe_bank[i] != bg_bank_q);
        end
      end
    end
  end

endmodule

bind lgm_formal_top lgm_formal_access u_access (
    .clk             (clk),
    .rst_ni          (rst_ni),
    .soft_reset_i    (soft_reset_i),
    .wgen_write      (u_wbuf.wgen_write),
    .ingest_write    (u_wbuf.ingest_write),
    .eq_ok           (u_wbuf.eq_ok),
    .back_ok         (u_wbuf.back_ok),
    .pipe_clash      (pipe_clash),
    .state_q         (u_wbuf.state_q),
    .wbuf_bg_q       (u_wbuf.bg_q),
    .wbuf_discard_q  (u_wbuf.discard_q),
    .wbuf_drain_q    (u_wbuf.drain_q),
    .job_busy_q      (job_busy_q),
    .job_q           (job_q),
    .bg_busy_q       (bg_busy_q),
    .bg_bank_q       (bg_bank_q),
    .bg_tag_q        (bg_tag_q),
    .pipe_valid      ({pipe_q[2].valid, pipe_q[1].valid, pipe_q[0].valid}),
    .pipe_eoj        ({pipe_q[2].eoj, pipe_q[1].eoj, pipe_q[0].eoj}),
    .pipe_bank       ({pipe_q[2].bank, pipe_q[1].bank, pipe_q[0].bank}),
    .pipe_tag        ({pipe_q[2].tag, pipe_q[1].tag, pipe_q[0].tag}),
    .wbuf_tag_q      (u_wbuf.tag_q),
    .bind_state_q    (u_seq.u_bind.bind_state_q),
    .job_valid_q     (u_seq.u_bind.job_valid_q),
    .job_inflight_q  (u_seq.u_bind.job_inflight_q),
    .bind_job_q      (u_seq.u_bind.job_q),
    .job_slot_q      (u_seq.u_bind.job_slot_q),
    .est_ptr_q       (u_seq.est_ptr_q),
    .ctx_q           (u_seq.ctx_q),
    .head_q          (u_seq.u_ctx.head_q),
    .count_q         (u_seq.u_ctx.count_q),
    .desc_stage_valid({u_seq.u_desc.valid_q3, u_seq.u_desc.valid_q2, u_seq.u_desc.valid_q1}),
    .win_open_q      (u_seq.u_bind.win_open_q),
    .win_mode_q      (u_seq.u_bind.win_mode_q),
    .win_nw_q        (u_seq.u_bind.win_nw_q),
    .win_pos_q       (u_seq.u_bind.win_pos_q),
    .next_valid_q    (u_seq.u_bind.next_valid_q),
    .next_stage_q    (u_seq.u_bind.next_stage_q),
    .next_bank_q     (u_seq.u_bind.next_bank_q),
    .bg_arm_q        (u_seq.u_bind.u_bank.bg_arm_q),
    .bg_valid_q      (u_seq.u_bind.u_bank.bg_valid_q),
    .bg_inflight_q   (u_seq.u_bind.u_bank.bg_inflight_q),
    .bg_job_q        (u_seq.u_bind.u_bank.bg_job_q),
    .bg_tag_q_seq    (u_seq.u_bind.u_bank.bg_tag_q),
    .discard_req_q   (u_seq.u_bind.u_bank.discard_req_q),
    .orphan_q        (u_seq.u_bind.u_bank.orphan_q),
    .dropped_q       (u_seq.u_bind.u_bank.dropped_q),
    .refilled_q      (u_seq.u_bind.u_bank.refilled_q),
    .cmd_valid_q     (u_seq.u_bind.u_bank.cmd_valid_q),
    .cmd_q           (u_seq.u_bind.u_bank.cmd_q)
);
