// Hermitian block difference
module lgm_inv_sub
  import lgm_inv_pkg::*;
#(
    parameter int unsigned W = 24
) (
    input  logic                      clk,
    input  logic        [    4*W-1:0] p_i,
    input  logic signed [ExpIntW-1:0] p_exp_i,
    input  logic                      p_zero_i,
    input  logic        [    4*W-1:0] q_i,
    input  logic signed [ExpIntW-1:0] q_exp_i,
    input  logic                      q_zero_i,
    output logic        [    4*W-1:0] d_o,
    output logic signed [ExpIntW-1:0] exp_o,
    output logic                      zero_o
);

  localparam int unsigned SumStages = sum_stages(W);
  localparam int unsigned AlignW = 2 * W;
  localparam int unsigned LowW = W + 1;

  // Keep the difference in 2W bits. Normalized mantissas lie in [-2^(W-2), 2^(W-2)), so the
  // difference of two aligned components stays strictly inside +-2^(2W-1).
  localparam int unsigned DiffW = 2 * W;
  localparam int unsigned ShiftW = $clog2(AlignW + 1);
  localparam int unsigned GapW = ExpIntW + 1;

  logic signed [ ExpIntW-1:0] exp_max;
  logic signed [    GapW-1:0] gap_p;
  logic signed [    GapW-1:0] gap_q;

  logic        [     4*W-1:0] p_q1;
  logic        [     4*W-1:0] q_q1;
  logic        [  ShiftW-1:0] shift_p_q1;
  logic        [  ShiftW-1:0] shift_q_q1;
  logic signed [ ExpIntW-1:0] exp_q1;

  logic        [4*AlignW-1:0] p_aligned_q2;
  logic        [4*AlignW-1:0] q_aligned_q2;
  logic signed [ ExpIntW-1:0] exp_q2;

  logic        [ 4*DiffW-1:0] diff_q;
  logic signed [ ExpIntW-1:0] exp_diff;

  // Pick the common exponent, ignoring zero blocks
  always_comb begin
    if (p_zero_i) exp_max = q_zero_i ? '0 : q_exp_i;
    else if (q_zero_i) exp_max = p_exp_i;
    else exp_max = (p_exp_i > q_exp_i) ? p_exp_i : q_exp_i;
  end

  assign gap_p = GapW'(exp_max) - GapW'(p_exp_i);
  assign gap_q = GapW'(exp_max) - GapW'(q_exp_i);

  // Clamp the alignment shifts, which leaves every result unchanged
  always_ff @(posedge clk) begin
    p_q1   <= p_i;
    q_q1   <= q_i;
    exp_q1 <= exp_max;
    if (p_zero_i) shift_p_q1 <= '0;
    else if (gap_p > GapW'(AlignW)) shift_p_q1 <= ShiftW'(AlignW);
    else shift_p_q1 <= ShiftW'(gap_p);
    if (q_zero_i) shift_q_q1 <= '0;
    else if (gap_q > GapW'(AlignW)) shift_q_q1 <= ShiftW'(AlignW);
    else shift_q_q1 <= ShiftW'(gap_q);
  end

  // Align both blocks to the common exponent
  always_ff @(posedge clk) begin
    exp_q2 <= exp_q1;
    for (int n = 0; n < 4; n++) begin
      p_aligned_q2[n*AlignW+:AlignW] <= AlignW'($signed({p_q1[n*W+:W], W'(0)}) >>> shift_p_q1);
      q_aligned_q2[n*AlignW+:AlignW] <= AlignW'($signed({q_q1[n*W+:W], W'(0)}) >>> shift_q_q1);
    end
  end

  lgm_inv_delay #(
      .WIDTH(ExpIntW),
      .DEPTH(SumStages)
  ) u_delay_exp (
      .clk(clk),
      .d_i(exp_q2),
      .q_o(exp_diff)
  );

  // Subtract
  for (genvar n = 0; n < 4; n++) begin : g_diff
    logic signed [AlignW-1:0] p_aligned;
    logic signed [AlignW-1:0] q_aligned;

    assign p_aligned = p_aligned_q2[n*AlignW+:AlignW];
    assign q_aligned = q_aligned_q2[n*AlignW+:AlignW];

    if (SumStages == 1) begin : g_whole
      always_ff @(posedge clk) begin
        diff_q[n*DiffW+:DiffW] <= p_aligned - q_aligned;
      end
    end else begin : g_halves
      logic signed [LowW-1:0] low_q;
      logic        [   W-1:0] high_q;

      // Subtract the halves apart, the low one with room for its borrow
      always_ff @(posedge clk) begin
        low_q  <= LowW'(p_aligned[W-1:0]) - LowW'(q_aligned[W-1:0]);
        high_q <= p_aligned[AlignW-1:W] - q_aligned[AlignW-1:W];
      end

      // Take the borrow from the high half
      always_ff @(posedge clk) begin
        diff_q[n*DiffW+:DiffW] <= {high_q + W'(low_q >>> W), low_q[W-1:0]};
      end
    end
  end

  lgm_inv_norm #(
      .N (4),
      .WI(DiffW),
      .FI(2 * W - 1),
      .W (W)
  ) u_norm (
      .clk   (clk),
      .x_i   (diff_q),
      .exp_i (exp_diff),
      .y_o   (d_o),
      .exp_o (exp_o),
      .zero_o(zero_o)
  );

endmodule
