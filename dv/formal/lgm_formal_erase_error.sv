// Descriptor error erasure proof by induction
module lgm_formal_erase_error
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
    input logic [2:0] desc_stage,
    input logic [SlotW-1:0] tail_slot,
    input logic [SlotW-1:0] head_slot,
    input logic [2:0] ctx_count,
    input logic [NumContexts-1:0] ctx_valid,
    input ctx_snap_t [NumContexts-1:0] snap,
    input logic free_go,
    input logic admit,
    input logic [SlotW-1:0] admit_slot,
    input logic eq_valid_i,
    input eq_job_t eq_job_i
);

  logic [ NumContexts-1:0] flagged_q;
  logic [ISSUE_CYCLES-1:0] expect_error_q;

  // Flag the slot of every malformed packet until the slot is freed, and follow its admitted tones
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      flagged_q      <= '0;
      expect_error_q <= '0;
    end else if (soft_reset_i) begin
      flagged_q      <= '0;
      expect_error_q <= '0;
    end else begin
      if (free_go) flagged_q[head_slot] <= 1'b0;
      if (desc_new_valid) flagged_q[tail_slot] <= desc_new_malformed;
      expect_error_q <= {expect_error_q[ISSUE_CYCLES-2:0], admit && flagged_q[admit_slot]};
    end
  end

  // Check every tone of a flagged packet
  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i && expect_error_q[ISSUE_CYCLES-1] && eq_valid_i) begin
      erase_desc_error :
      assert ((eq_job_i.reason == ReasonDescError) || (eq_job_i.reason == ReasonFlush));
    end
  end

  // Keep the slots in a ring from the head, one descriptor under validation at a time
  always @(posedge clk) begin
    if (rst_ni) begin
      erase_ctx_count : assert (ctx_count <= 3'(NumContexts));
      erase_ctx_single : assert ((desc_stage & (desc_stage - 3'd1)) == '0);
      erase_ctx_intake : assert ((desc_stage == '0) || (ctx_count < 3'(NumContexts)));
    end
  end

  for (genvar s = 0; s < NumContexts; s++) begin : g_slot
    always @(posedge clk) begin
      if (rst_ni) begin
        erase_ctx_ring :
        assert (ctx_valid[s] == ({1'b0, SlotW'(SlotW'(s) - head_slot)} < ctx_count));
        erase_ctx_flag : assert (!flagged_q[s] || (ctx_valid[s] && snap[s].malformed));
      end
    end
  end

endmodule

bind lgm_formal_top lgm_formal_erase_error u_erase_error (
    .clk               (clk),
    .rst_ni            (rst_ni),
    .soft_reset_i      (soft_reset_i),
    .desc_new_valid    (u_seq.desc_new_valid),
    .desc_new_malformed(u_seq.u_snap.desc_new_malformed),
    .desc_stage        ({u_seq.u_desc.valid_q1, u_seq.u_desc.valid_q2, u_seq.u_desc.valid_q3}),
    .tail_slot         (u_seq.u_ctx.tail_slot),
    .head_slot         (u_seq.u_ctx.head_q),
    .ctx_count         (u_seq.u_ctx.count_q),
    .ctx_valid         (u_seq.ctx_valid),
    .snap              (u_seq.snap_q),
    .free_go           (u_seq.free_go),
    .admit             (u_seq.admit),
    .admit_slot        (u_seq.head.slot),
    .eq_valid_i        (seq_eq_valid),
    .eq_job_i          (seq_eq_job)
);
