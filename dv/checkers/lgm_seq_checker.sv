// Sequencer checker
module lgm_seq_checker
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic [CreditW-1:0] credit_q,
    input logic admit,
    input logic [3:0] admit_reason,
    input logic [0:0] admit_bank,
    input logic demap_seq_credit_i,
    input logic [2:0] count_q,
    input logic flush_busy_q,
    input logic seq_ingest_job_valid_o,
    input logic ingest_seq_job_ready_i,
    input logic job_unbind,
    input logic [1:0] bind_state_q,
    // Only the role and the bank of the binder's job are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input chest_job_t bind_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input chest_job_t seq_ingest_job_o,
    input logic seq_ingest_bg_valid_o,
    input logic ingest_seq_bg_ready_i,
    input bg_job_t seq_ingest_bg_job_o,
    input logic bg_inflight_q,
    input logic seq_wbuf_cmd_valid_o,
    // Only the operation and the bank of a command are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_cmd_t seq_wbuf_cmd_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumBanks-1:0][2:0] ref_q,
    input bank_state_e [NumBanks-1:0] wbuf_seq_state_i,
    input bank_tag_t [NumBanks-1:0] wbuf_seq_tag_i
);

  // Binder state code, as in lgm_seq_bind
  localparam logic [1:0] BindClaim = 2'd1;

  logic active;
  logic compute_job;

  assign active = rst_ni && !soft_reset_i;
  assign compute_job = seq_ingest_job_valid_o
      && ((seq_ingest_job_o.role == RoleCompute) || (seq_ingest_job_o.role == RoleStoreH));

  // Credits stay within the output FIFO
  assert property (@(posedge clk) disable iff (!active) credit_q <= CreditW'(LlrFifoDepth))
  else $error("lgm_seq_checker: %0d credits", credit_q);

  assert property (@(posedge clk) disable iff (!active) admit |-> credit_q != '0)
  else $error("lgm_seq_checker: tone admitted without a credit");

  assert property (@(posedge clk) disable iff (!active)
      demap_seq_credit_i |-> (credit_q != CreditW'(LlrFifoDepth)) || admit)
  else $error("lgm_seq_checker: credit returned with every credit at home");

  // Context count
  assert property (@(posedge clk) disable iff (!active) count_q <= 3'(NumContexts))
  else $error("lgm_seq_checker: %0d contexts", count_q);

  // A fill job goes only to a bank the sequencer claimed for it
  assert property (@(posedge clk) disable iff (!active)
      compute_job |-> (wbuf_seq_state_i[seq_ingest_job_o.bank] == BankWriting)
      && (wbuf_seq_tag_i[seq_ingest_job_o.bank].src_tag == seq_ingest_job_o.tag))
  else
    $error(
        "lgm_seq_checker: job of tag %0d on bank %0d not claimed for it",
        seq_ingest_job_o.tag,
        seq_ingest_job_o.bank
    );

  assert property (@(posedge clk) disable iff (!active)
      seq_ingest_job_valid_o && (seq_ingest_job_o.role == RoleCompute)
      |-> !seq_ingest_bg_valid_o && !bg_inflight_q)
  else $error("lgm_seq_checker: compute job beside a background build");

  // A build reads back only a bank claimed for it
  assert property (@(posedge clk) disable iff (!active)
      seq_ingest_bg_valid_o |-> wbuf_seq_state_i[seq_ingest_bg_job_o.bank] == BankWriting)
  else $error("lgm_seq_checker: build of bank %0d not claimed", seq_ingest_bg_job_o.bank);

  // Jobs hold still until taken, unless a flush or a stale bank takes them back
  assert property (@(posedge clk) disable iff (!active)
      seq_ingest_job_valid_o && !ingest_seq_job_ready_i && !flush_busy_q && !job_unbind
      |=> (seq_ingest_job_valid_o && $stable(
      seq_ingest_job_o
  )) || flush_busy_q || job_unbind)
  else $error("lgm_seq_checker: estimate job changed before it was taken");

  // Every reuse job asks for a verdict, against its own bank unless it fills the free one. The
  // live bank may still be writing its last weights, because its reference samples are complete
  // once its estimates have been consumed.
  assert property (@(posedge clk) disable iff (!active)
      seq_ingest_job_valid_o && (seq_ingest_job_o.role == RoleDetect)
      |-> seq_ingest_job_o.detect && (seq_ingest_job_o.detect_bank == seq_ingest_job_o.bank))
  else $error("lgm_seq_checker: detect job of tag %0d without its verdict", seq_ingest_job_o.tag);

  assert property (@(posedge clk) disable iff (!active)
      seq_ingest_job_valid_o && seq_ingest_job_o.detect && (seq_ingest_job_o.role != RoleDetect)
      |-> (seq_ingest_job_o.detect_bank != seq_ingest_job_o.bank)
      && (wbuf_seq_state_i[seq_ingest_job_o.detect_bank] != BankFree))
  else
    $error(
        "lgm_seq_checker: dual-role job of tag %0d not checked against the live bank",
        seq_ingest_job_o.tag
    );

  assert property (@(posedge clk) disable iff (!active)
      seq_ingest_bg_valid_o && !ingest_seq_bg_ready_i
      |=> seq_ingest_bg_valid_o && $stable(
      seq_ingest_bg_job_o
  ))
  else $error("lgm_seq_checker: build job changed before it was taken");

  // A tone that keeps its LLRs reads a readable bank
  assert property (@(posedge clk) disable iff (!active) admit && !reason_is_erasure(
      admit_reason
  ) |-> (wbuf_seq_state_i[admit_bank] == BankReady) || (wbuf_seq_state_i[admit_bank] == BankLive))
  else
    $error(
        "lgm_seq_checker: tone admitted against bank %0d in state %0d",
        admit_bank,
        wbuf_seq_state_i[admit_bank]
    );

  // Banks are claimed free and released unreferenced
  assert property (@(posedge clk) disable iff (!active)
      seq_wbuf_cmd_valid_o && (seq_wbuf_cmd_o.op == BankCmdRelease)
      |-> ref_q[seq_wbuf_cmd_o.bank] == '0)
  else $error("lgm_seq_checker: release of referenced bank %0d", seq_wbuf_cmd_o.bank);

  assert property (@(posedge clk) disable iff (!active)
      seq_wbuf_cmd_valid_o && (seq_wbuf_cmd_o.op == BankCmdClaim)
      && (wbuf_seq_state_i[seq_wbuf_cmd_o.bank] != BankReady)
      |-> ref_q[seq_wbuf_cmd_o.bank] <= 3'd1)
  else $error("lgm_seq_checker: claim of bank %0d still referenced", seq_wbuf_cmd_o.bank);

  // A build is discarded only when no packet reads its bank
  assert property (@(posedge clk) disable iff (!active)
      seq_wbuf_cmd_valid_o && (seq_wbuf_cmd_o.op == BankCmdDiscard)
      |-> ref_q[seq_wbuf_cmd_o.bank] == '0)
  else $error("lgm_seq_checker: discard of referenced bank %0d", seq_wbuf_cmd_o.bank);

  // Only a weight build takes over a discarded one
  assert property (@(posedge clk) disable iff (!active)
      seq_wbuf_cmd_valid_o && (seq_wbuf_cmd_o.op == BankCmdClaim)
      && (wbuf_seq_state_i[seq_wbuf_cmd_o.bank] == BankWriting)
      |-> (bind_state_q == BindClaim) && (bind_job.role == RoleCompute) && (bind_job.bank == seq_wbuf_cmd_o.bank))
  else
    $error(
        "lgm_seq_checker: bank %0d taken over for a job that is no weight build",
        seq_wbuf_cmd_o.bank
    );

endmodule

bind lgm_seq lgm_seq_checker u_lgm_seq_checker (
    .clk                   (clk),
    .rst_ni                (rst_ni),
    .soft_reset_i          (soft_reset_i),
    .credit_q              (u_ctx.credit_q),
    .admit                 (admit),
    .admit_reason          (u_ctx.admit_reason),
    .admit_bank            (admit_tone.bank),
    .demap_seq_credit_i    (demap_seq_credit_i),
    .count_q               (u_ctx.count_q),
    .flush_busy_q          (flush_busy_q),
    .seq_ingest_job_valid_o(seq_ingest_job_valid_o),
    .ingest_seq_job_ready_i(ingest_seq_job_ready_i),
    .job_unbind            (u_bind.job_unbind),
    .bind_state_q          (u_bind.bind_state_q),
    .bind_job              (u_bind.job_q),
    .seq_ingest_job_o      (seq_ingest_job_o),
    .seq_ingest_bg_valid_o (seq_ingest_bg_valid_o),
    .ingest_seq_bg_ready_i (ingest_seq_bg_ready_i),
    .seq_ingest_bg_job_o   (seq_ingest_bg_job_o),
    .bg_inflight_q         (u_bind.u_bank.bg_inflight_q),
    .seq_wbuf_cmd_valid_o  (seq_wbuf_cmd_valid_o),
    .seq_wbuf_cmd_o        (seq_wbuf_cmd_o),
    .ref_q                 (u_bind.u_bank.ref_q),
    .wbuf_seq_state_i      (wbuf_seq_state_i),
    .wbuf_seq_tag_i        (wbuf_seq_tag_i)
);
