// Reach cover of the recovery proof
module lgm_formal_recover_cover
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic target_taken,
    input logic [SlotW-1:0] target_slot,
    input chest_job_t job_i,
    input logic job_busy,
    input chest_job_t job,
    input logic job_tone,
    input logic job_done,
    input logic wr_valid,
    input logic [0:0] wr_bank,
    input logic wr_eoj,
    input logic wr_dummy,
    input logic eq_valid_i,
    input eq_job_t eq_job_i
);

  logic taken_q;
  logic [SlotW-1:0] slot_q;
  logic [0:0] bank_q;
  logic est_q;
  logic est_end_q;
  logic written_q;
  logic weights_q;
  logic own_job;

  assign own_job = taken_q && job_busy && (job.role == RoleCompute) && (job.ctx == CtxW'(slot_q));

  // Follow the packet after a malformed one from its job to its weights
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q   <= 1'b0;
      slot_q    <= '0;
      bank_q    <= '0;
      est_q     <= 1'b0;
      est_end_q <= 1'b0;
      written_q <= 1'b0;
      weights_q <= 1'b0;
    end else if (soft_reset_i) begin
      taken_q   <= 1'b0;
      est_q     <= 1'b0;
      est_end_q <= 1'b0;
      written_q <= 1'b0;
      weights_q <= 1'b0;
    end else begin
      if (target_taken && !taken_q && (job_i.role == RoleCompute)) begin
        taken_q <= 1'b1;
        slot_q  <= target_slot;
        bank_q  <= job_i.bank;
      end
      if (own_job && job_tone) est_q <= 1'b1;
      if (own_job && job_done) est_end_q <= 1'b1;
      if (est_q && wr_valid && !wr_dummy && (wr_bank == bank_q)) written_q <= 1'b1;
      if (est_end_q && written_q && wr_valid && wr_eoj && (wr_bank == bank_q)) weights_q <= 1'b1;
    end
  end

  // Reach the written weights and the first clean tone of that packet
  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i) begin
      cover_recover_weights : cover (weights_q);
      cover_recover_tone :
      cover (weights_q && eq_valid_i && (eq_job_i.ctx == CtxW'(slot_q))
             && (eq_job_i.reason == ReasonOk));
    end
  end

endmodule

bind lgm_formal_top lgm_formal_recover_cover u_recover_cover (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .soft_reset_i(soft_reset_i),
    .target_taken(u_recover.target_taken),
    .target_slot (u_recover.target_slot_q),
    .job_i       (seq_ingest_job),
    .job_busy    (job_busy_q),
    .job         (job_q),
    .job_tone    (job_tone),
    .job_done    (job_done),
    .wr_valid    (wgen_wbuf_wr_valid),
    .wr_bank     (wgen_wbuf_wr_bank),
    .wr_eoj      (wgen_wbuf_wr_eoj),
    .wr_dummy    (wgen_wbuf_wr_dummy),
    .eq_valid_i  (seq_eq_valid),
    .eq_job_i    (seq_eq_job)
);
