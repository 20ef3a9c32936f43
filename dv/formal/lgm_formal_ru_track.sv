// RU table write tracker
module lgm_formal_ru_track
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic desc_accept_i,
    input logic [1:0] desc_sel_q1_i,
    input logic [NumRuTables-1:0] ru_written_i,
    input logic desc_new_valid_i,
    input logic [SlotW-1:0] tail_slot_i,
    input ctx_state_t [NumContexts-1:0] ctx_q_i,
    input ctx_snap_t [NumContexts-1:0] snap_q_i,
    input logic job_valid_i,
    input logic job_ready_i,
    input chest_job_t job_i,
    input logic bind_claim_i,
    input logic [0:0] claim_bank_i,
    output logic pend_dirty_o,
    output logic [NumContexts-1:0] slot_dirty_o,
    output logic [NumBanks-1:0] bank_filled_o,
    output logic [NumBanks-1:0] bank_dirty_o,
    output logic [NumBanks-1:0][1:0] bank_sel_o
);

  // Writes since the acceptance of the descriptor in validation, of each packet and of the
  // source packet of each bank
  logic pend_dirty_q;
  logic [NumContexts-1:0] slot_dirty_q;
  logic [NumBanks-1:0] bank_filled_q;
  logic [NumBanks-1:0] bank_dirty_q;
  logic [NumBanks-1:0][1:0] bank_sel_q;

  logic fill_take;
  logic [SlotW-1:0] job_slot;

  assign fill_take = job_valid_i && job_ready_i
      && ((job_i.role == RoleCompute) || (job_i.role == RoleStoreH));
  assign job_slot = SlotW'(job_i.ctx);

  assign pend_dirty_o = pend_dirty_q;
  assign slot_dirty_o = slot_dirty_q;
  assign bank_filled_o = bank_filled_q;
  assign bank_dirty_o = bank_dirty_q;
  assign bank_sel_o = bank_sel_q;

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
      if (desc_accept_i) begin
        pend_dirty_q <= 1'b0;
      end else if (ru_written_i[desc_sel_q1_i]) begin
        pend_dirty_q <= 1'b1;
      end

      // Carry the writes into the packet's slot
      for (int s = 0; s < NumContexts; s++) begin
        if (desc_new_valid_i && (tail_slot_i == SlotW'(s))) begin
          slot_dirty_q[s] <= pend_dirty_q || ru_written_i[desc_sel_q1_i];
        end else if (ctx_q_i[s].valid && ru_written_i[snap_q_i[s].desc.ru_sel]) begin
          slot_dirty_q[s] <= 1'b1;
        end
      end

      // Give a bank the writes of its source packet when ingest takes the fill job
      for (int b = 0; b < NumBanks; b++) begin
        if (bind_claim_i && (claim_bank_i == 1'(b))) begin
          bank_filled_q[b] <= 1'b0;
        end else if (fill_take && (job_i.bank == 1'(b))) begin
          bank_filled_q[b] <= 1'b1;
          bank_dirty_q[b]  <= slot_dirty_q[job_slot]
              || ru_written_i[snap_q_i[job_slot].desc.ru_sel];
          bank_sel_q[b]    <= snap_q_i[job_slot].desc.ru_sel;
        end else if (ru_written_i[bank_sel_q[b]]) begin
          bank_dirty_q[b] <= 1'b1;
        end
      end
    end
  end

endmodule
