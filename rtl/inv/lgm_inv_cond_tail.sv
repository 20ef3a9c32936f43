// Trace product and limit compare of the condition estimate
module lgm_inv_cond_tail
  import lgm_pkg::*;
  import lgm_inv_pkg::*;
(
    input  logic       clk,
    input  cond_diag_t diag_i,
    output logic       ill_cond_q5_o
);

  localparam int unsigned W = CondMainW;
  localparam int unsigned ProductW = 2 * W;
  localparam int unsigned TraceW = CondTraceW;
  localparam int unsigned ShiftW = $clog2(W + 1);

  // Check the stage count
  if (CondTailLatency != 5) begin : g_bad_latency
    $error("lgm_inv_cond_tail: stage count differs from CondTailLatency");
  end

  // Positive value u / 2^W * 2^exponent with the top bit of u set
  typedef struct packed {
    logic signed [ExpIntW-1:0] exponent;
    logic [W-1:0]              mant;
  } float_t;

  logic        [       W-1:0] inv_first_sum;
  logic        [       W-1:0] inv_second_sum;
  logic signed [   ExpIntW:0] inv_exp_gap;
  logic        [       W-1:0] inv_first_q1;
  logic        [       W-1:0] inv_second_q1;
  logic signed [ ExpIntW-1:0] inv_first_exp_q1;
  logic signed [ ExpIntW-1:0] inv_second_exp_q1;
  logic                       inv_second_first_q1;
  logic        [  ShiftW-1:0] inv_shift_q1;
  float_t                     trace_q1;
  logic                       second_active_q1;
  logic                       bad_q1;
  logic                       active_q1;
  logic        [   Uf16W-1:0] limit_q1;

  logic        [       W-1:0] inv_kept;
  logic        [       W-1:0] inv_aligned;
  logic        [  TraceW-1:0] inv_trace_q2;
  logic signed [ ExpIntW-1:0] inv_trace_exp_q2;
  float_t                     trace_q2;
  logic                       bad_q2;
  logic                       active_q2;
  logic        [   Uf16W-1:0] limit_q2;

  float_t                     inv_trace_q3;
  float_t                     trace_q3;
  logic                       bad_q3;
  logic                       active_q3;
  logic        [   Uf16W-1:0] limit_q3;

  logic        [ProductW-1:0] product_q4;
  logic signed [ ExpIntW+1:0] gap_q4;
  logic        [        10:0] limit_mant_q4;
  logic                       limit_zero_q4;
  logic                       bad_q4;
  logic                       active_q4;

  // Convert a positive sum of value m / 2^(W-1) * 2^exponent into a float. A sum of TraceW
  // bits drops its lowest bit.
  function automatic float_t to_float(input logic [TraceW-1:0] mant,
                                      input logic signed [ExpIntW-1:0] exponent);
    float_t      result;
    int unsigned lead_zeros;
    lead_zeros = TraceW;
    for (int b = 0; b < TraceW; b++) begin
      if (mant[b]) lead_zeros = TraceW - 1 - b;
    end
    result.mant     = W'((mant << lead_zeros) >> 1);
    result.exponent = exponent + ExpIntW'(2) - ExpIntW'(lead_zeros);
    return result;
  endfunction

  // Add the active diagonals of each inverse block
  assign inv_first_sum = diag_i.f0[0+:W] + ((diag_i.tail.active > 1) ? diag_i.f0[W+:W] : '0);
  assign inv_second_sum = diag_i.s0i[0+:W] + ((diag_i.tail.active > 3) ? diag_i.s0i[W+:W] : '0);
  assign inv_exp_gap = (ExpIntW + 1)'(diag_i.f0_exp) - (ExpIntW + 1)'(diag_i.s0i_exp);

  always_ff @(posedge clk) begin
    inv_first_q1 <= inv_first_sum;
    inv_second_q1 <= inv_second_sum;
    inv_first_exp_q1 <= diag_i.f0_exp;
    inv_second_exp_q1 <= diag_i.s0i_exp;
    inv_second_first_q1 <= inv_exp_gap < 0;
    if (inv_exp_gap > $signed((ExpIntW + 1)'(W))) inv_shift_q1 <= ShiftW'(W);
    else if (inv_exp_gap < -$signed((ExpIntW + 1)'(W))) inv_shift_q1 <= ShiftW'(W);
    else if (inv_exp_gap < 0) inv_shift_q1 <= ShiftW'(-inv_exp_gap);
    else inv_shift_q1 <= ShiftW'(inv_exp_gap);
    trace_q1 <= to_float(diag_i.tail.trace, '0);
    second_active_q1 <= diag_i.tail.active > 2;
    bad_q1 <= diag_i.tail.diag_bad || diag_i.a0i_invalid || $signed(
        diag_i.f0[0+:W]
    ) <= 0 || (diag_i.tail.active > 1 && $signed(
        diag_i.f0[W+:W]
    ) <= 0) || (diag_i.tail.active > 2 && (diag_i.s0i_invalid || $signed(
        diag_i.s0i[0+:W]
    ) <= 0)) || (diag_i.tail.active > 3 && $signed(
        diag_i.s0i[W+:W]
    ) <= 0);
    active_q1 <= diag_i.tail.active != '0;
    limit_q1 <= diag_i.tail.limit;
  end

  // Align the smaller block sum to the larger exponent
  assign inv_kept    = inv_second_first_q1 ? inv_second_q1 : inv_first_q1;
  assign inv_aligned = (inv_second_first_q1 ? inv_first_q1 : inv_second_q1) >> inv_shift_q1;

  // Add the block sums into the trace of the inverse
  always_ff @(posedge clk) begin
    if (!second_active_q1) begin
      inv_trace_q2     <= TraceW'(inv_first_q1);
      inv_trace_exp_q2 <= inv_first_exp_q1;
    end else begin
      inv_trace_q2     <= TraceW'(inv_kept) + TraceW'(inv_aligned);
      inv_trace_exp_q2 <= inv_second_first_q1 ? inv_second_exp_q1 : inv_first_exp_q1;
    end
    trace_q2  <= trace_q1;
    bad_q2    <= bad_q1;
    active_q2 <= active_q1;
    limit_q2  <= limit_q1;
  end

  // Convert the trace of the inverse into a float
  always_ff @(posedge clk) begin
    inv_trace_q3 <= to_float(inv_trace_q2, inv_trace_exp_q2);
    trace_q3     <= trace_q2;
    bad_q3       <= bad_q2;
    active_q3    <= active_q2;
    limit_q3     <= limit_q2;
  end

  // Multiply the two traces and line the limit up with the product
  always_ff @(posedge clk) begin
    product_q4 <= ProductW'(trace_q3.mant) * ProductW'(inv_trace_q3.mant);
    gap_q4        <= (ExpIntW + 2)'(limit_q3[15:10]) - (ExpIntW + 2)'(10)
        - (ExpIntW + 2)'(trace_q3.exponent) - (ExpIntW + 2)'(inv_trace_q3.exponent);
    limit_mant_q4 <= {1'b1, limit_q3[9:0]};
    limit_zero_q4 <= limit_q3[15:10] == '0;
    bad_q4 <= bad_q3;
    active_q4 <= active_q3;
  end

  // Compare the product with the limit exactly
  always_ff @(posedge clk) begin
    if (!active_q4) ill_cond_q5_o <= 1'b0;
    else if (bad_q4 || limit_zero_q4) ill_cond_q5_o <= 1'b1;
    else if (gap_q4 > 21) ill_cond_q5_o <= 1'b0;
    else if (gap_q4 < 20) ill_cond_q5_o <= 1'b1;
    else ill_cond_q5_o <= product_q4 >= (ProductW'(limit_mant_q4) << gap_q4);
  end

endmodule
