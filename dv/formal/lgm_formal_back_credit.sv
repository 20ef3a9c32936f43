// Back-end credit proof
module lgm_formal_back_credit
  import lgm_pkg::*;
#(
    parameter int unsigned STAGES = lgm_back_pkg::EqLatency + lgm_back_pkg::DemapLatency
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic [$clog2(LlrFifoDepth+1)-1:0] credit,
    input logic enter,
    input logic [STAGES:1] stage_valid,
    input logic push,
    input logic [$clog2(LlrFifoDepth+1)-1:0] fifo_count,
    input logic [$clog2(LlrFifoDepth+1)-1:0] ram_count,
    input logic read_pending,
    input logic [1:0] head_count
);

  localparam int unsigned SumW = 8;

  // Count the tones in the first s stages, moving the counts with the tones so that every
  // lemma relates neighbouring stages only
  logic [STAGES:0][SumW-1:0] count_q;

  assign count_q[0] = '0;

  for (genvar s = 1; s <= STAGES; s++) begin : g_count
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) count_q[s] <= '0;
      else if (soft_reset_i) count_q[s] <= '0;
      else count_q[s] <= count_q[s-1] + SumW'(enter);
    end

    always @(posedge clk) begin
      if (rst_ni && !soft_reset_i) begin
        back_stage_count :
        assert ((count_q[s] == count_q[s-1] + SumW'(stage_valid[s])) && (count_q[s] <= SumW'(s)));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i) begin
      back_credit :
      assert (SumW'(credit) + SumW'(fifo_count) + count_q[STAGES] == SumW'(LlrFifoDepth));
      back_no_drop : assert (!push || (fifo_count != 7'(LlrFifoDepth)));
      back_fifo_count :
      assert ((SumW'(fifo_count) == SumW'(head_count) + SumW'(read_pending) + SumW'(ram_count))
              && (SumW'(head_count) + SumW'(read_pending) <= SumW'(2)));
    end
  end

endmodule

bind lgm_formal_back_top lgm_formal_back_credit u_back_credit (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .soft_reset_i(soft_reset_i),
    .credit      (credit_q),
    .enter       (seq_eq_valid),
    .stage_valid ({u_demap.valid_q, u_eq.valid_q}),
    .push        (u_demap.valid_q[9]),
    .fifo_count  (u_demap.u_llr_fifo.count_o),
    .ram_count   (u_demap.u_llr_fifo.g_ram.ram_count),
    .read_pending(u_demap.u_llr_fifo.g_ram.read_pending),
    .head_count  (u_demap.u_llr_fifo.g_ram.head_count)
);
