// Descriptor error and flush erasure proof
module lgm_formal_erase
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned ISSUE_CYCLES = 4
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic desc_new_valid,
    input logic desc_new_malformed,
    input logic [SlotW-1:0] tail_slot,
    input logic flush_start,
    input logic flush_busy,
    input logic [NumContexts-1:0] ctx_valid,
    input logic admit,
    input logic [SlotW-1:0] admit_slot,
    input logic eq_valid_i,
    input eq_job_t eq_job_i
);

  logic [ NumContexts-1:0] flagged_q;
  logic [ NumContexts-1:0] flushed_q;
  logic [ISSUE_CYCLES-1:0] expect_flush_q;

  // Flag the context slot of every malformed packet and of every packet open at a flush
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      flagged_q      <= '0;
      flushed_q      <= '0;
      expect_flush_q <= '0;
    end else if (soft_reset_i) begin
      flagged_q      <= '0;
      flushed_q      <= '0;
      expect_flush_q <= '0;
    end else begin
      for (int s = 0; s < NumContexts; s++) begin
        if (flush_start && ctx_valid[s]) flushed_q[s] <= 1'b1;
      end
      if (desc_new_valid) begin
        flagged_q[tail_slot] <= desc_new_malformed;
        flushed_q[tail_slot] <= flush_busy || flush_start;
      end
      expect_flush_q <= {expect_flush_q[ISSUE_CYCLES-2:0], admit && flushed_q[admit_slot]};
    end
  end

  // Check every tone of a flagged packet and every flushed tone
  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i && eq_valid_i && flagged_q[SlotW'(eq_job_i.ctx)]) begin
      erase_desc_error :
      assert ((eq_job_i.reason == ReasonDescError) || (eq_job_i.reason == ReasonFlush));
    end
    if (rst_ni && !soft_reset_i && eq_valid_i && expect_flush_q[ISSUE_CYCLES-1]) begin
      erase_flush : assert (eq_job_i.reason == ReasonFlush);
    end
  end

endmodule

bind lgm_formal_top lgm_formal_erase u_erase (
    .clk               (clk),
    .rst_ni            (rst_ni),
    .soft_reset_i      (soft_reset_i),
    .desc_new_valid    (u_seq.desc_new_valid),
    .desc_new_malformed(u_seq.u_snap.desc_new_malformed),
    .tail_slot         (u_seq.u_ctx.tail_slot),
    .flush_start       (u_seq.flush_start),
    .flush_busy        (u_seq.flush_busy_q),
    .ctx_valid         (u_seq.ctx_valid),
    .admit             (u_seq.admit),
    .admit_slot        (u_seq.head.slot),
    .eq_valid_i        (seq_eq_valid),
    .eq_job_i          (seq_eq_job)
);
