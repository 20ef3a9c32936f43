// Data progress proof
module lgm_formal_progress
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned GAP_BOUND = 28
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic take,
    input logic open_hold,
    input logic data_valid_i,
    input logic beat_unknown,
    input logic eq_valid_i
);

  localparam int unsigned CountW = $clog2(DataFifoDepth + 8);
  localparam int unsigned GapW = $clog2(GAP_BOUND + 1) + 1;

  logic [CountW-1:0] pending_q;
  logic [  GapW-1:0] gap_q;

  // Count the taken beats not yet issued and the cycles since a tone last left
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      gap_q     <= '0;
    end else if (soft_reset_i) begin
      pending_q <= '0;
      gap_q     <= '0;
    end else begin
      pending_q <= pending_q + CountW'(take) - CountW'(eq_valid_i);
      if (eq_valid_i || (pending_q == '0)) gap_q <= '0;
      else if (gap_q != '1) gap_q <= gap_q + GapW'(1);
    end
  end

  // Present a beat of the open packet or of a later one while a beat waits for its successor
  always @(posedge clk) begin
    if (rst_ni && open_hold) assume (data_valid_i && !beat_unknown);
  end

  // Check that a tone leaves within the bound while taken beats wait
  always @(posedge clk) begin
    if (rst_ni && !soft_reset_i) progress_gap : assert (gap_q < GapW'(GAP_BOUND));
  end

endmodule

bind lgm_formal_top lgm_formal_progress u_progress (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .soft_reset_i(soft_reset_i),
    .take        (u_seq.u_data.take),
    .open_hold   (u_seq.u_data.open_hold),
    .data_valid_i(data_valid_i),
    .beat_unknown(u_seq.u_data.beat_unknown),
    .eq_valid_i  (seq_eq_valid)
);
