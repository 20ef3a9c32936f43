// Admission latency proof
module lgm_formal_latency
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned LATENCY_BOUND = 16,
    parameter int unsigned ISSUE_CYCLES  = 4
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic head_valid,
    input data_entry_t head,
    input ctx_state_t head_ctx,
    input bank_state_e [NumBanks-1:0] bank_state,
    input logic admit,
    input logic [CreditW-1:0] credit_q,
    input logic eq_valid_i,
    input eq_job_t eq_job_i
);

  logic head_waits;
  logic [4:0] wait_q;
  logic [ISSUE_CYCLES-1:0] admit_q;
  logic [ISSUE_CYCLES-1:0][ToneW-1:0] tone_q;
  logic [ISSUE_CYCLES-1:0][TagW-1:0] tag_q;

  // A head tone is due once its bank is bound and readable
  assign head_waits = head_valid && !admit && head_ctx.bound
      && ((bank_state[head_ctx.bank] == BankReady) || (bank_state[head_ctx.bank] == BankLive));

  // Count the cycles a due head tone waits and follow admitted tones to eq
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q  <= '0;
      admit_q <= '0;
    end else if (soft_reset_i) begin
      wait_q  <= '0;
      admit_q <= '0;
    end else begin
      wait_q  <= head_waits ? wait_q + 5'd1 : '0;
      admit_q <= {admit_q[ISSUE_CYCLES-2:0], admit};
    end
  end

  always_ff @(posedge clk) begin
    tone_q <= {tone_q[ISSUE_CYCLES-2:0], head.tone};
    tag_q  <= {tag_q[ISSUE_CYCLES-2:0], head.tag};
  end

  // Check credits, the wait and the issue delay
  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i) begin
      latency_credit : assert (credit_q != '0);
      latency_admit : assert (wait_q < 5'(LATENCY_BOUND));
      latency_issue : assert (eq_valid_i == admit_q[ISSUE_CYCLES-1]);
      if (admit_q[ISSUE_CYCLES-1]) begin
        latency_tone :
        assert ((eq_job_i.tone == tone_q[ISSUE_CYCLES-1])
                               && (eq_job_i.tag == tag_q[ISSUE_CYCLES-1]));
      end
    end
  end

endmodule

bind lgm_formal_top lgm_formal_latency u_latency (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .soft_reset_i(soft_reset_i),
    .head_valid  (u_seq.head_valid),
    .head        (u_seq.head),
    .head_ctx    (u_seq.u_ctx.head_ctx),
    .bank_state  (wbuf_all_state),
    .admit       (u_seq.admit),
    .credit_q    (u_seq.u_ctx.credit_q),
    .eq_valid_i  (seq_eq_valid),
    .eq_job_i    (seq_eq_job)
);
