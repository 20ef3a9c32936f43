// Block inversion constants
package lgm_inv_pkg;

  // Internal exponent width, wide enough that no stage wraps
  localparam int unsigned ExpIntW = 12;

  // Mantissa widths of the inversion path and the condition estimate
  localparam int unsigned MainW = 24;
  localparam int unsigned CondMainW = 16;

  localparam int unsigned NormLatency = 2;
  localparam int unsigned RecipLatency = 4;

  // A diagonal entry of E below 2^-CancelShift of the same entry of D counts as cancelled
  localparam int unsigned CancelShift = 18;
  localparam int unsigned CancelLatency = 2;

  // Split the multiplies wider than 16 bits, which only the 24-bit path has. At 16 bits the sum
  // of two products, at most 34 bits, fits the stage after the products.
  localparam int unsigned SplitMulW = 16;

  function automatic int unsigned mul_stages(input int unsigned width);
    return (width > SplitMulW) ? 3 : 2;
  endfunction

  // Add a 2W-bit sum in halves, with the carry in a second stage, when it passes 32 bits
  function automatic int unsigned sum_stages(input int unsigned width);
    return (2 * width > 32) ? 2 : 1;
  endfunction

  function automatic int unsigned prod_latency(input int unsigned width);
    return mul_stages(width) + sum_stages(width) + NormLatency;
  endfunction

  function automatic int unsigned sub_latency(input int unsigned width);
    return 2 + sum_stages(width) + NormLatency;
  endfunction

  function automatic int unsigned scale_latency(input int unsigned width);
    return mul_stages(width) + NormLatency;
  endfunction

  // From the lgm_inv2 input to its reciprocal output
  function automatic int unsigned recip_latency(input int unsigned width);
    return mul_stages(width) + 4 + RecipLatency;
  endfunction

  function automatic int unsigned inv2_latency(input int unsigned width);
    return 2 * mul_stages(width) + 4 + RecipLatency + NormLatency;
  endfunction

  // Stages, counted from the input of the block path, at which the operands of the first block
  // difference (E = D - X B) and of the second (F = A^-1 - Z X) are ready
  function automatic int unsigned sub_e_time(input int unsigned width);
    return NormLatency + recip_latency(width) + scale_latency(width) + prod_latency(width);
  endfunction

  function automatic int unsigned sub_f_time(input int unsigned width);
    return sub_e_time(width) + sub_latency(width) + recip_latency(width) + scale_latency(width) +
        prod_latency(width);
  endfunction

  // Stages from F0 to the ill-conditioned flag
  localparam int unsigned CondTailLatency = 5;

  // Condition estimate, from P0 to the ill-conditioned flag
  localparam int unsigned CondLatency = NormLatency + 2 * (recip_latency(
      CondMainW
  ) + scale_latency(
      CondMainW
  ) + prod_latency(
      CondMainW
  ) + sub_latency(
      CondMainW
  )) + CondTailLatency;

endpackage
