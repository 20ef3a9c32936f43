// Pipelined complex multiplier
module lgm_cmul #(
    parameter int unsigned AW = 16,
    parameter int unsigned BW = 16,
    parameter int unsigned STAGES = 2,
    parameter bit CONJ_B = 1'b0
) (
    input  logic                  clk,
    input  logic signed [ AW-1:0] a_re_i,
    input  logic signed [ AW-1:0] a_im_i,
    input  logic signed [ BW-1:0] b_re_i,
    input  logic signed [ BW-1:0] b_im_i,
    output logic signed [AW+BW:0] p_re_o,
    output logic signed [AW+BW:0] p_im_o
);

  localparam int unsigned PW = AW + BW;

  // Check configuration
  if (STAGES != 2 && STAGES != 3) begin : g_bad_stages
    $error("lgm_cmul: STAGES must be 2 or 3");
  end
  if (STAGES == 3 && (AW < 4 || BW < 4)) begin : g_bad_split
    $error("lgm_cmul: a split multiply needs AW and BW of at least 4");
  end

  if (STAGES == 2) begin : g_direct

    // Real products
    logic signed [PW-1:0] prod_rr_q1;
    logic signed [PW-1:0] prod_ii_q1;
    logic signed [PW-1:0] prod_ri_q1;
    logic signed [PW-1:0] prod_ir_q1;

    // Multiply the operands
    always_ff @(posedge clk) begin
      prod_rr_q1 <= a_re_i * b_re_i;
      prod_ii_q1 <= a_im_i * b_im_i;
      prod_ri_q1 <= a_re_i * b_im_i;
      prod_ir_q1 <= a_im_i * b_re_i;
    end

    // Combine the products
    always_ff @(posedge clk) begin
      if (CONJ_B) begin
        p_re_o <= (PW + 1)'(prod_rr_q1) + (PW + 1)'(prod_ii_q1);
        p_im_o <= (PW + 1)'(prod_ir_q1) - (PW + 1)'(prod_ri_q1);
      end else begin
        p_re_o <= (PW + 1)'(prod_rr_q1) - (PW + 1)'(prod_ii_q1);
        p_im_o <= (PW + 1)'(prod_ir_q1) + (PW + 1)'(prod_ri_q1);
      end
    end

  end else begin : g_split

    // Operand halves
    localparam int unsigned ALoW = AW / 2;
    localparam int unsigned AHiW = AW - ALoW;
    localparam int unsigned BLoW = BW / 2;
    localparam int unsigned BHiW = BW - BLoW;

    // Result halves
    localparam int unsigned CutW = ALoW + BLoW;
    localparam int unsigned LowW = CutW + 4;
    localparam int unsigned HighW = PW + 1 - CutW;

    // Partial products
    typedef struct packed {
      logic signed [AHiW+BHiW-1:0] hi_hi;
      logic signed [AHiW+BLoW:0]   hi_lo;
      logic signed [ALoW+BHiW:0]   lo_hi;
      logic [ALoW+BLoW-1:0]        lo_lo;
    } part_t;

    part_t part_rr_q1;
    part_t part_ii_q1;
    part_t part_ri_q1;
    part_t part_ir_q1;

    // Sums around the cut
    typedef struct packed {
      logic signed [HighW-1:0] high;
      logic signed [LowW-1:0]  low;
    } sums_t;

    sums_t                   sums_rr;
    sums_t                   sums_ii;
    sums_t                   sums_ri;
    sums_t                   sums_ir;

    logic signed [ LowW-1:0] low_re_q2;
    logic signed [ LowW-1:0] low_im_q2;
    logic signed [HighW-1:0] high_re_q2;
    logic signed [HighW-1:0] high_im_q2;

    // Multiply the operand parts
    function automatic part_t split_mul(input logic signed [AW-1:0] a,
                                        input logic signed [BW-1:0] b);
      part_t                  part;
      logic signed [AHiW-1:0] a_hi;
      logic signed [BHiW-1:0] b_hi;
      logic signed [  ALoW:0] a_lo;
      logic signed [  BLoW:0] b_lo;
      a_hi       = a[AW-1:ALoW];
      b_hi       = b[BW-1:BLoW];
      a_lo       = {1'b0, a[ALoW-1:0]};
      b_lo       = {1'b0, b[BLoW-1:0]};
      part.hi_hi = a_hi * b_hi;
      part.hi_lo = a_hi * b_lo;
      part.lo_hi = a_lo * b_hi;
      part.lo_lo = a[ALoW-1:0] * b[BLoW-1:0];
      return part;
    endfunction

    always_ff @(posedge clk) begin
      part_rr_q1 <= split_mul(a_re_i, b_re_i);
      part_ii_q1 <= split_mul(a_im_i, b_im_i);
      part_ri_q1 <= split_mul(a_re_i, b_im_i);
      part_ir_q1 <= split_mul(a_im_i, b_re_i);
    end

    // Split the partial products
    function automatic sums_t split_sums(input part_t part);
      sums_t sums;
      sums.low = LowW'(part.lo_lo) + (LowW'(part.hi_lo[BLoW-1:0]) << ALoW)
          + (LowW'(part.lo_hi[ALoW-1:0]) << BLoW);
      sums.high = HighW'($signed(part.hi_hi)) + HighW'($signed(part.hi_lo) >>> BLoW) +
          HighW'($signed(part.lo_hi) >>> ALoW);
      return sums;
    endfunction

    assign sums_rr = split_sums(part_rr_q1);
    assign sums_ii = split_sums(part_ii_q1);
    assign sums_ri = split_sums(part_ri_q1);
    assign sums_ir = split_sums(part_ir_q1);

    // Add the partial sums
    always_ff @(posedge clk) begin
      if (CONJ_B) begin
        low_re_q2  <= sums_rr.low + sums_ii.low;
        low_im_q2  <= sums_ir.low - sums_ri.low;
        high_re_q2 <= sums_rr.high + sums_ii.high;
        high_im_q2 <= sums_ir.high - sums_ri.high;
      end else begin
        low_re_q2  <= sums_rr.low - sums_ii.low;
        low_im_q2  <= sums_ir.low + sums_ri.low;
        high_re_q2 <= sums_rr.high - sums_ii.high;
        high_im_q2 <= sums_ir.high + sums_ri.high;
      end
    end

    // Carry into the high sum
    always_ff @(posedge clk) begin
      p_re_o <= {high_re_q2 + HighW'(low_re_q2 >>> CutW), low_re_q2[CutW-1:0]};
      p_im_o <= {high_im_q2 + HighW'(low_im_q2 >>> CutW), low_im_q2[CutW-1:0]};
    end

  end

endmodule
