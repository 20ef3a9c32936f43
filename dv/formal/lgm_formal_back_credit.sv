// Back-end credit proof
module lgm_formal_back_credit
  import lgm_pkg::*;
#(
    parameter int unsigned STAGES = 28
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic [$clog2(LlrFifoDepth+1)-1:0] credit,
    input logic [STAGES:1] stage_valid,
    input logic push,
    input logic [$clog2(LlrFifoDepth+1)-1:0] fifo_count,
    input logic [$clog2(LlrFifoDepth+1)-1:0] ram_count,
    input logic read_pending,
    input logic [1:0] head_count
);

  localparam int unsigned SumW = 8;

  logic [SumW-1:0] held;

  // Count the tones between the sequencer and the LLR FIFO output
  always_comb begin
    held = SumW'(fifo_count);
    for (int s = 1; s <= STAGES; s++) held = held + SumW'(stage_valid[s]);
  end

  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i) begin
      back_credit : assert (SumW'(credit) + held == SumW'(LlrFifoDepth));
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
    .stage_valid ({u_demap.valid_q, u_eq.valid_q}),
    .push        (u_demap.valid_q[9]),
    .fifo_count  (u_demap.u_llr_fifo.count_o),
    .ram_count   (u_demap.u_llr_fifo.g_ram.ram_count),
    .read_pending(u_demap.u_llr_fifo.g_ram.read_pending),
    .head_count  (u_demap.u_llr_fifo.g_ram.head_count)
);
