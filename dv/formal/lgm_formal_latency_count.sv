// Credit count lemma of the latency proof
module lgm_formal_latency_count
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned CREDIT_LATENCY = 6
) (
    input logic clk,
    input logic rst_ni,
    input logic [CreditW-1:0] credit_q,
    input logic [2:0] issue_valid,
    input logic eq_valid_i,
    input logic [CREDIT_LATENCY-1:0] credit_line
);

  logic [CreditW:0] outstanding;

  // Count the tones admitted and not yet returned by the demapper
  always_comb begin
    outstanding = (CreditW + 1)'(eq_valid_i);
    for (int stage = 0; stage < 3; stage++) begin
      outstanding = outstanding + (CreditW + 1)'(issue_valid[stage]);
    end
    for (int stage = 0; stage < CREDIT_LATENCY; stage++) begin
      outstanding = outstanding + (CreditW + 1)'(credit_line[stage]);
    end
  end

  always @(posedge clk) begin
    if (rst_ni) begin
      latency_count : assert (({1'b0, credit_q} + outstanding) == (CreditW + 1)'(LlrFifoDepth));
    end
  end

endmodule

bind lgm_formal_top lgm_formal_latency_count #(
    .CREDIT_LATENCY(CREDIT_LATENCY)
) u_latency_count (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .credit_q   (u_seq.u_ctx.credit_q),
    .issue_valid(u_seq.u_issue.valid_q),
    .eq_valid_i (seq_eq_valid),
    .credit_line(credit_line_q)
);
