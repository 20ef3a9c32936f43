// Detector verdict float format
package lgm_track_pkg;
  import lgm_pkg::*;

  // Job sum width
  // The sums take the width of the largest build at every size.
  localparam int unsigned AccW = 2 * SampleW + 1 + $clog2(
      MaxChains * MaxStreams
  ) + $clog2(
      RefSamples
  );

  // Sample count width
  localparam int unsigned SampleCountW = $clog2(RefSamples) + 1;

  // Verdict float format
  localparam int unsigned ManW = 18;
  localparam int unsigned FexpW = 10;
  localparam int unsigned RawW = 2 * ManW;
  localparam int unsigned HalfW = ManW / 2;
  localparam int unsigned PartW = ManW + HalfW;

  // Normalized positive float
  // The value is mantissa * 2^exponent, with the mantissa in [2^17, 2^18) unless zero.
  typedef struct packed {
    logic                    zero;
    logic signed [FexpW-1:0] exponent;
    logic [ManW-1:0]         mantissa;
  } tfloat_t;

  // Unnormalized product
  typedef struct packed {
    logic                    zero;
    logic signed [FexpW-1:0] exponent;
    logic [RawW-1:0]         mantissa;
  } tprod_t;

  // Split mantissa product
  typedef struct packed {
    logic                    zero;
    logic signed [FexpW-1:0] exponent;
    logic [PartW-1:0]        hi;
    logic [PartW-1:0]        lo;
  } tparts_t;

  // Split mantissa square
  typedef struct packed {
    logic signed [PartW:0] hi;
    logic signed [PartW:0] lo;
  } sq_parts_t;

  // Split sum of squares
  typedef struct packed {
    logic signed [PartW+1:0] hi;
    logic signed [PartW+1:0] lo;
  } sq_pair_t;

  // Count significant bits
  function automatic int unsigned bit_length(input logic [AccW-1:0] value);
    int unsigned length;
    length = 0;
    for (int b = 0; b < AccW; b++) begin
      if (value[b]) length = b + 1;
    end
    return length;
  endfunction

  // Normalize an integer
  function automatic tfloat_t to_float(input logic [AccW-1:0] value,
                                       input logic signed [FexpW-1:0] exponent);
    tfloat_t result;
    int unsigned length;
    result = '0;
    length = bit_length(value);
    result.zero = length == 0;
    if (length == 0) begin
      result.exponent = '0;
      result.mantissa = '0;
    end else if (length >= ManW) begin
      result.exponent = exponent + FexpW'(length - ManW);
      result.mantissa = ManW'(value >> (length - ManW));
    end else begin
      result.exponent = exponent - FexpW'(ManW - length);
      result.mantissa = ManW'(value << (ManW - length));
    end
    return result;
  endfunction

  // Two-stage multiply
  function automatic tparts_t multiply_parts(input tfloat_t a, input tfloat_t b);
    tparts_t result;
    result.zero = a.zero | b.zero;
    result.exponent = a.exponent + b.exponent;
    result.hi = PartW'(a.mantissa) * PartW'(b.mantissa[ManW-1:HalfW]);
    result.lo = PartW'(a.mantissa) * PartW'(b.mantissa[HalfW-1:0]);
    return result;
  endfunction

  function automatic tprod_t multiply_sum(input tparts_t parts);
    tprod_t result;
    result.zero = parts.zero;
    result.exponent = parts.exponent;
    result.mantissa = (RawW'(parts.hi) << HalfW) + RawW'(parts.lo);
    return result;
  endfunction

  function automatic tfloat_t normalize(input tprod_t product);
    tfloat_t result;
    result = to_float(AccW'(product.mantissa), product.exponent);
    result.zero = result.zero | product.zero;
    return result;
  endfunction

  // Normalize a product
  // A product of two normalized mantissas lies in [2^34, 2^36), so only two shifts can occur
  // and the full priority encoder of normalize is not needed.
  function automatic tfloat_t normalize_product(input tprod_t product);
    tfloat_t result;
    result = '0;
    if (product.mantissa[RawW-1]) begin
      result.exponent = product.exponent + FexpW'(ManW);
      result.mantissa = product.mantissa[RawW-1-:ManW];
    end else if (product.mantissa[RawW-2]) begin
      result.exponent = product.exponent + FexpW'(ManW - 1);
      result.mantissa = product.mantissa[RawW-2-:ManW];
    end else begin
      result.zero = 1'b1;
    end
    result.zero = result.zero | product.zero;
    return result;
  endfunction

endpackage
