// RU table binding proof
module lgm_formal_ru_bind
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic desc_accept,
    input logic [1:0] desc_sel_q1,
    input logic desc_stale_q,
    input logic [NumRuTables-1:0] ru_written_i,
    input logic desc_new_valid,
    input logic [SlotW-1:0] tail_slot,
    input ctx_state_t [NumContexts-1:0] ctx_q,
    input ctx_snap_t [NumContexts-1:0] snap_q,
    input logic job_valid,
    input logic job_ready,
    input chest_job_t job,
    input logic bind_claim,
    input logic [0:0] claim_bank,
    input logic [NumBanks-1:0] stale_q,
    input logic [NumBanks-1:0][1:0] stale_sel_q,
    input logic [SlotW-1:0] est_ptr_q,
    input logic job_valid_q,
    input logic job_inflight_q,
    input logic [SlotW-1:0] job_slot_q,
    input logic job_reuse_q,
    input logic [0:0] job_read_bank_q,
    input chest_job_t job_q,
    input logic win_open_q,
    input logic [0:0] live_bank_q,
    input logic next_valid_q,
    input logic [2:0] next_stage_q,
    input logic [0:0] next_bank_q
);

  // Stage code of a next bank still being written, as in lgm_seq_bind
  localparam logic [2:0] NextWriting = 3'd1;

  // Shadow table writes
  logic pend_dirty;
  logic [NumContexts-1:0] slot_dirty;
  logic [NumBanks-1:0] bank_filled;
  logic [NumBanks-1:0] bank_dirty;
  logic [NumBanks-1:0][1:0] bank_sel;

  logic handshake;
  logic [0:0] read_bank;
  logic read_written;

  assign handshake = job_valid && job_ready;
  assign read_bank = job.detect_bank;
  assign read_written = bank_dirty[read_bank] || ru_written_i[bank_sel[read_bank]];

  // Follow the table writes
  lgm_formal_ru_track u_ru_track (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .soft_reset_i    (soft_reset_i),
      .desc_accept_i   (desc_accept),
      .desc_sel_q1_i   (desc_sel_q1),
      .ru_written_i    (ru_written_i),
      .desc_new_valid_i(desc_new_valid),
      .tail_slot_i     (tail_slot),
      .ctx_q_i         (ctx_q),
      .snap_q_i        (snap_q),
      .job_valid_i     (job_valid),
      .job_ready_i     (job_ready),
      .job_i           (job),
      .bind_claim_i    (bind_claim),
      .claim_bank_i    (claim_bank),
      .pend_dirty_o    (pend_dirty),
      .slot_dirty_o    (slot_dirty),
      .bank_filled_o   (bank_filled),
      .bank_dirty_o    (bank_dirty),
      .bank_sel_o      (bank_sel)
  );

  // Check that no reuse job binds to a bank whose table was written before the bind
  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i && handshake && job.detect) begin
      bank_ru_fresh : assert (bank_filled[read_bank] && !read_written);
    end
  end

  // Tie the shadow writes to the sequencer's own
  always @(posedge clk) begin
    if (rst_ni) bank_ru_link_desc : assert (pend_dirty == desc_stale_q);
  end

  for (genvar s = 0; s < NumContexts; s++) begin : g_slot
    always @(posedge clk) begin
      if (rst_ni && ctx_q[s].valid) begin
        bank_ru_link_slot : assert (slot_dirty[s] == ctx_q[s].ru_stale);
      end
    end
  end

  // Keep every bank that a reuse job can read filled in the shadow
  always @(posedge clk) begin
    if (rst_ni) begin
      if (win_open_q) bank_ru_link_live : assert (bank_filled[live_bank_q]);
      if (next_valid_q && (next_stage_q != NextWriting)) begin
        bank_ru_link_next : assert (bank_filled[next_bank_q]);
      end
      if (job_valid_q) begin
        bank_ru_link_job :
        assert ((SlotW'(job_q.ctx) == est_ptr_q) && ctx_q[est_ptr_q].valid
                && (job_reuse_q == job_q.detect) && (!job_reuse_q
                || ((job_read_bank_q == job_q.detect_bank) && bank_filled[job_read_bank_q])));
      end
      if (job_inflight_q && ((job_q.role == RoleCompute) || (job_q.role == RoleStoreH))) begin
        bank_ru_link_inflight :
        assert (bank_filled[job_q.bank] && (ctx_q[job_slot_q].job_bank == job_q.bank));
      end
      if (job_valid_q && ((job_q.role == RoleCompute) || (job_q.role == RoleStoreH))) begin
        bank_ru_link_fill :
        assert ((stale_sel_q[job_q.bank] == snap_q[SlotW'(job_q.ctx)].desc.ru_sel)
                && (stale_q[job_q.bank] == ctx_q[SlotW'(job_q.ctx)].ru_stale)
                && (ctx_q[SlotW'(job_q.ctx)].job_bank == job_q.bank));
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    always @(posedge clk) begin
      if (rst_ni && bank_filled[b]) begin
        bank_ru_link_bank :
        assert ((bank_dirty[b] == stale_q[b]) && (bank_sel[b] == stale_sel_q[b]));
      end
    end
  end

endmodule

bind lgm_seq lgm_formal_ru_bind u_formal_ru_bind (
    .clk            (clk),
    .rst_ni         (rst_ni),
    .soft_reset_i   (soft_reset_i),
    .desc_accept    (u_desc.accept),
    .desc_sel_q1    (u_desc.ru_sel_q1),
    .desc_stale_q   (u_desc.stale_q),
    .ru_written_i   (csr_seq_ru_written_i),
    .desc_new_valid (desc_new_valid),
    .tail_slot      (u_ctx.tail_slot),
    .ctx_q          (ctx_q),
    .snap_q         (snap_q),
    .job_valid      (seq_ingest_job_valid_o),
    .job_ready      (ingest_seq_job_ready_i),
    .job            (seq_ingest_job_o),
    .bind_claim     (u_bind.bind_claim),
    .claim_bank     (u_bind.free_bank),
    .stale_q        (u_bind.u_bank.stale_q),
    .stale_sel_q    (u_bind.u_bank.stale_sel_q),
    .est_ptr_q      (est_ptr_q),
    .job_valid_q    (u_bind.job_valid_q),
    .job_inflight_q (u_bind.job_inflight_q),
    .job_slot_q     (u_bind.job_slot_q),
    .job_reuse_q    (u_bind.job_reuse_q),
    .job_read_bank_q(u_bind.job_read_bank_q),
    .job_q          (u_bind.job_q),
    .win_open_q     (u_bind.win_open_q),
    .live_bank_q    (u_bind.live_bank_q),
    .next_valid_q   (u_bind.next_valid_q),
    .next_stage_q   (u_bind.next_stage_q),
    .next_bank_q    (u_bind.next_bank_q)
);
