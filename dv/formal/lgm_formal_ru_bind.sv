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

  // Writes seen since the acceptance of the descriptor in validation, of each packet and of the
  // source packet of each bank
  logic pend_dirty_q;
  logic [NumContexts-1:0] slot_dirty_q;
  logic [NumBanks-1:0] bank_filled_q;
  logic [NumBanks-1:0] bank_dirty_q;
  logic [NumBanks-1:0][1:0] bank_sel_q;

  logic handshake;
  logic fills;
  logic [SlotW-1:0] job_slot;
  logic [0:0] read_bank;
  logic read_written;

  assign handshake = job_valid && job_ready;
  assign fills = (job.role == RoleCompute) || (job.role == RoleStoreH);
  assign job_slot = SlotW'(job.ctx);
  assign read_bank = job.detect_bank;
  assign read_written = bank_dirty_q[read_bank] || ru_written_i[bank_sel_q[read_bank]];

  // Follow the table writes
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_dirty_q  <= 1'b0;
      slot_dirty_q  <= '0;
      bank_filled_q <= '0;
      bank_dirty_q  <= '0;
      bank_sel_q    <= '0;
    end else if (soft_reset_i) begin
      pend_dirty_q  <= 1'b0;
      slot_dirty_q  <= '0;
      bank_filled_q <= '0;
      bank_dirty_q  <= '0;
    end else begin
      // Start a descriptor clean in the cycle it is accepted
      if (desc_accept) begin
        pend_dirty_q <= 1'b0;
      end else if (ru_written_i[desc_sel_q1]) begin
        pend_dirty_q <= 1'b1;
      end

      // Carry the writes into the packet's slot
      for (int s = 0; s < NumContexts; s++) begin
        if (desc_new_valid && (tail_slot == SlotW'(s))) begin
          slot_dirty_q[s] <= pend_dirty_q || ru_written_i[desc_sel_q1];
        end else if (ctx_q[s].valid && ru_written_i[snap_q[s].desc.ru_sel]) begin
          slot_dirty_q[s] <= 1'b1;
        end
      end

      // Give a bank the writes of its source packet when ingest takes the fill job
      for (int b = 0; b < NumBanks; b++) begin
        if (bind_claim && (claim_bank == 1'(b))) begin
          bank_filled_q[b] <= 1'b0;
        end else if (handshake && fills && (job.bank == 1'(b))) begin
          bank_filled_q[b] <= 1'b1;
          bank_dirty_q[b]  <= slot_dirty_q[job_slot] || ru_written_i[snap_q[job_slot].desc.ru_sel];
          bank_sel_q[b]    <= snap_q[job_slot].desc.ru_sel;
        end else if (ru_written_i[bank_sel_q[b]]) begin
          bank_dirty_q[b] <= 1'b1;
        end
      end
    end
  end

  // Check that no reuse job binds to a bank whose table was written before the bind
  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i && handshake && job.detect) begin
      bank_ru_fresh : assert (bank_filled_q[read_bank] && !read_written);
    end
  end

  // Tie the shadow writes to the sequencer's own
  always @(posedge clk) begin
    if (rst_ni) bank_ru_link_desc : assert (pend_dirty_q == desc_stale_q);
  end

  for (genvar s = 0; s < NumContexts; s++) begin : g_slot
    always @(posedge clk) begin
      if (rst_ni && ctx_q[s].valid) begin
        bank_ru_link_slot : assert (slot_dirty_q[s] == ctx_q[s].ru_stale);
      end
    end
  end

  // Keep every bank that a reuse job can read filled in the shadow
  always @(posedge clk) begin
    if (rst_ni) begin
      if (win_open_q) bank_ru_link_live : assert (bank_filled_q[live_bank_q]);
      if (next_valid_q && (next_stage_q != NextWriting)) begin
        bank_ru_link_next : assert (bank_filled_q[next_bank_q]);
      end
      if (job_valid_q) begin
        bank_ru_link_job :
        assert ((SlotW'(job_q.ctx) == est_ptr_q) && ctx_q[est_ptr_q].valid
                && (job_reuse_q == job_q.detect) && (!job_reuse_q
                || ((job_read_bank_q == job_q.detect_bank) && bank_filled_q[job_read_bank_q])));
      end
      if (job_inflight_q && ((job_q.role == RoleCompute) || (job_q.role == RoleStoreH))) begin
        bank_ru_link_inflight :
        assert (bank_filled_q[job_q.bank] && (ctx_q[job_slot_q].job_bank == job_q.bank));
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
      if (rst_ni && bank_filled_q[b]) begin
        bank_ru_link_bank :
        assert ((bank_dirty_q[b] == stale_q[b]) && (bank_sel_q[b] == stale_sel_q[b]));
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
    .tail_slot      (tail_slot),
    .ctx_q          (ctx_q),
    .snap_q         (snap_q),
    .job_valid      (seq_ingest_job_valid_o),
    .job_ready      (ingest_seq_job_ready_i),
    .job            (seq_ingest_job_o),
    .bind_claim     (u_bind.bind_claim),
    .claim_bank     (u_bind.free_bank),
    .stale_q        (u_bind.stale_q),
    .stale_sel_q    (u_bind.stale_sel_q),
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
