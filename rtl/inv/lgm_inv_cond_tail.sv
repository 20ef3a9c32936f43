// Trace product and limit compare of the condition estimate
module lgm_inv_cond_tail
  import lgm_pkg::*;
  import lgm_inv_pkg::*;
(
    input  logic       clk,
    input  cond_diag_t diag_i,
    output logic       ill_cond_q5_o
);

  localparam int unsigned W = CondW;
  localparam int unsigned ProductW = 2 * W;
  localparam int unsigned TraceW = CondTraceW;
  localparam int unsigned ShiftW = $clog2(W + 1);
  localparam int unsigned GapW = ExpIntW + 2;

  // Limit as a uf16 with its hidden bit, and its exponent against the 2W-bit product
  localparam int unsigned LimitFracW = 10;
  localparam int unsigned LimitMantW = LimitFracW + 1;
  localparam int unsigned LimitBias = 42;
  localparam int unsigned LimitOffset = LimitBias - ProductW;

  // The product lies in [2^(ProductW-2), 2^ProductW), so beyond these gaps the compare is
  // decided without the product
  localparam int GapNeverAbove = ProductW - LimitMantW;
  localparam int GapAlwaysBelow = ProductW - 1 - LimitMantW;

  // Check the stage count
  if (CondTailLatency != 5) begin : g_bad_latency
    $error("lgm_inv_cond_tail: stage count differs from CondTailLatency");
  end

  // Positive value u / 2^W * 2^exponent with the top bit of u set
  typedef struct packed {
    logic signed [ExpIntW-1:0] exponent;
    logic [W-1:0]              mant;
  } float_t;

  logic signed [         W-1:0] first_diag          [DiagWords];
  logic signed [         W-1:0] second_diag         [DiagWords];
  logic                         first_bad;
  logic                         second_bad;
  logic        [         W-1:0] inv_first_sum;
  logic        [         W-1:0] inv_second_sum;
  logic signed [     ExpIntW:0] inv_exp_gap;
  logic        [         W-1:0] inv_first_q1;
  logic        [         W-1:0] inv_second_q1;
  logic signed [   ExpIntW-1:0] inv_first_exp_q1;
  logic signed [   ExpIntW-1:0] inv_second_exp_q1;
  logic                         inv_second_first_q1;
  logic        [    ShiftW-1:0] inv_shift_q1;
  float_t                       trace_q1;
  logic                         second_active_q1;
  logic                         bad_q1;
  logic                         active_q1;
  logic        [     Uf16W-1:0] limit_q1;

  logic        [         W-1:0] inv_kept;
  logic        [         W-1:0] inv_aligned;
  logic        [    TraceW-1:0] inv_trace_q2;
  logic signed [   ExpIntW-1:0] inv_trace_exp_q2;
  float_t                       trace_q2;
  logic                         bad_q2;
  logic                         active_q2;
  logic        [     Uf16W-1:0] limit_q2;

  float_t                       inv_trace_q3;
  float_t                       trace_q3;
  logic                         bad_q3;
  logic                         active_q3;
  logic        [     Uf16W-1:0] limit_q3;

  logic        [  ProductW-1:0] product_q4;
  logic signed [      GapW-1:0] gap_q4;
  logic        [LimitMantW-1:0] limit_mant_q4;
  logic                         limit_zero_q4;
  logic                         bad_q4;
  logic                         active_q4;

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

  // Mark the tone bad on an invalid inverse or on an active diagonal of P0 or of the inverse
  // blocks that is not positive
  assign first_diag = '{diag_i.f0[0+:W], diag_i.f0[W+:W]};
  assign second_diag = '{diag_i.s0i[0+:W], diag_i.s0i[W+:W]};

  assign first_bad = diag_i.tail.diag_bad || diag_i.a0i_invalid || first_diag[0] <= 0
      || (diag_i.tail.active > 1 && first_diag[1] <= 0);
  assign second_bad = (diag_i.tail.active > 2 && (diag_i.s0i_invalid || second_diag[0] <= 0))
      || (diag_i.tail.active > 3 && second_diag[1] <= 0);

  // Register the block sums, the trace and the flags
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
    bad_q1 <= first_bad || second_bad;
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
    gap_q4 <= GapW'(limit_q3[Uf16W-1:LimitFracW]) - GapW'(LimitOffset) - GapW'(trace_q3.exponent)
        - GapW'(inv_trace_q3.exponent);
    limit_mant_q4 <= {1'b1, limit_q3[LimitFracW-1:0]};
    limit_zero_q4 <= limit_q3[Uf16W-1:LimitFracW] == '0;
    bad_q4 <= bad_q3;
    active_q4 <= active_q3;
  end

  // Compare the product with the limit exactly
  always_ff @(posedge clk) begin
    if (!active_q4) ill_cond_q5_o <= 1'b0;
    else if (bad_q4 || limit_zero_q4) ill_cond_q5_o <= 1'b1;
    else if (gap_q4 > GapW'(GapNeverAbove)) ill_cond_q5_o <= 1'b0;
    else if (gap_q4 < GapW'(GapAlwaysBelow)) ill_cond_q5_o <= 1'b1;
    else ill_cond_q5_o <= product_q4 >= (ProductW'(limit_mant_q4) << gap_q4);
  end

endmodule
