// Block inversion constants
package lgm_inv_pkg;

  // Internal exponent width, wide enough that no stage wraps
  localparam int unsigned ExpIntW = 12;

  // Mantissa widths of the inversion path and the condition estimate
  localparam int unsigned MainW = 24;
  localparam int unsigned CondMainW = 16;

  localparam int unsigned NormLatency = 2;
  localparam int unsigned RecipLatency = 4;
  localparam int unsigned SubLatency = 3 + NormLatency;

  // Split multiplies above 18-bit operands take three stages
  function automatic int unsigned mul_stages(input int unsigned width);
    return (width + 1 > 18) ? 3 : 2;
  endfunction

  function automatic int unsigned prod_latency(input int unsigned width);
    return mul_stages(width) + 1 + NormLatency;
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

  // Condition estimate, from P0 to the ill-conditioned flag
  localparam int unsigned CondLatency = NormLatency + 2 * (recip_latency(
      CondMainW
  ) + scale_latency(
      CondMainW
  ) + prod_latency(
      CondMainW
  ) + SubLatency) + 4;

endpackage
