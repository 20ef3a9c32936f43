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

  // Cell sums of stream column and quarter band
  localparam int unsigned NumBands = 4;
  localparam int unsigned BandW = $clog2(NumBands);
  localparam int unsigned CellW = 2 * SampleW + 1 + $clog2(
      MaxChains
  ) + $clog2(
      RefSamples / NumBands
  );

  typedef struct packed {
    logic signed [CellW-1:0] corr_re;
    logic signed [CellW-1:0] corr_im;
    logic [CellW-1:0]        ref_energy;
  } cell_sum_t;

  // Column sums over the chains
  // Each sum of a lane product is split at bit 16 into a low and a high half, which keep
  // their own trees and accumulators up to the end of the job.
  localparam int unsigned NumSums = 4;
  localparam int unsigned SumCorrRe = 0;
  localparam int unsigned SumCorrIm = 1;
  localparam int unsigned SumRefEnergy = 2;
  localparam int unsigned SumNewEnergy = 3;
  localparam int unsigned TermLoW = 16;
  localparam int unsigned ColumnLoW = TermLoW + 1 + $clog2(MaxChains);
  localparam int unsigned ColumnHiW = 2 * SampleW + 1 - TermLoW + $clog2(MaxChains);
  localparam int unsigned LaneMulLatency = 2;
  localparam int unsigned LaneLatency = LaneMulLatency + $clog2(MaxChains);

  typedef struct packed {
    logic signed [ColumnHiW-1:0] hi;
    logic [ColumnLoW-1:0]        lo;
  } column_sum_t;

  // Sample control of the detector sums
  typedef struct packed {
    logic             valid;
    logic             first;
    logic             sampled;
    logic             eoj;
    logic             detect;
    logic             ok;
    logic [BandW-1:0] band;
    logic [BankW-1:0] bank;
    logic [TagW-1:0]  tag;
  } track_ctrl_t;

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

  // Compare two floats
  function automatic logic less_than(input tfloat_t a, input tfloat_t b);
    logic result;
    result = 1'b0;
    if (a.zero) result = !b.zero;
    else if (b.zero) result = 1'b0;
    else if (a.exponent != b.exponent) result = a.exponent < b.exponent;
    else result = a.mantissa < b.mantissa;
    return result;
  endfunction

  // Split a square
  function automatic sq_parts_t square_parts(input logic signed [ManW-1:0] value);
    sq_parts_t               result;
    logic signed [HalfW-1:0] upper;
    logic signed [  HalfW:0] lower;
    upper = value[ManW-1:HalfW];
    lower = {1'b0, value[HalfW-1:0]};
    result.hi = (PartW + 1)'(value) * (PartW + 1)'(upper);
    result.lo = (PartW + 1)'(value) * (PartW + 1)'(lower);
    return result;
  endfunction

  // Pair two squares
  function automatic sq_pair_t square_pair(input sq_parts_t first, input sq_parts_t second);
    sq_pair_t result;
    result.hi = (PartW + 2)'(first.hi) + (PartW + 2)'(second.hi);
    result.lo = (PartW + 2)'(first.lo) + (PartW + 2)'(second.lo);
    return result;
  endfunction

  // Merge a pair
  // Only bits HalfW and up take a carry, so the add is PartW + 2 bits wide.
  function automatic logic [RawW-1:0] square_merge(input sq_pair_t pair);
    return (RawW'($signed(pair.hi)) << HalfW) + RawW'($signed(pair.lo));
  endfunction

endpackage
