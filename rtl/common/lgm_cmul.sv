// Pipelined complex multiplier
module lgm_cmul #(
    parameter int unsigned AW = 16,
    parameter int unsigned BW = 16,
    parameter int unsigned STAGES = 2,
    parameter bit CONJ_B = 1'b0
) (
    input  logic                  clk,
    input  logic                  en_i,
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
  if (STAGES == 3 && BW < 4) begin : g_bad_split
    $error("lgm_cmul: a split multiply needs BW of at least 4");
  end

  // Real products, rr = a_re*b_re, ii = a_im*b_im, ri = a_re*b_im, ir = a_im*b_re
  logic signed [PW-1:0] prod_rr;
  logic signed [PW-1:0] prod_ii;
  logic signed [PW-1:0] prod_ri;
  logic signed [PW-1:0] prod_ir;

  if (STAGES == 2) begin : g_direct

    logic signed [PW-1:0] prod_rr_q1;
    logic signed [PW-1:0] prod_ii_q1;
    logic signed [PW-1:0] prod_ri_q1;
    logic signed [PW-1:0] prod_ir_q1;

    // Multiply
    always_ff @(posedge clk) begin
      if (en_i) begin
        prod_rr_q1 <= a_re_i * b_re_i;
        prod_ii_q1 <= a_im_i * b_im_i;
        prod_ri_q1 <= a_re_i * b_im_i;
        prod_ir_q1 <= a_im_i * b_re_i;
      end
    end

    assign prod_rr = prod_rr_q1;
    assign prod_ii = prod_ii_q1;
    assign prod_ri = prod_ri_q1;
    assign prod_ir = prod_ir_q1;

  end else begin : g_split

    // B splits into a signed upper part and an unsigned lower part of LoW bits
    localparam int unsigned LoW = BW / 2;
    localparam int unsigned HiW = BW - LoW;

    logic signed [AW+HiW-1:0] part_rr_hi_q1;
    logic signed [AW+HiW-1:0] part_ii_hi_q1;
    logic signed [AW+HiW-1:0] part_ri_hi_q1;
    logic signed [AW+HiW-1:0] part_ir_hi_q1;
    logic signed [  AW+LoW:0] part_rr_lo_q1;
    logic signed [  AW+LoW:0] part_ii_lo_q1;
    logic signed [  AW+LoW:0] part_ri_lo_q1;
    logic signed [  AW+LoW:0] part_ir_lo_q1;
    logic signed [    PW-1:0] prod_rr_q2;
    logic signed [    PW-1:0] prod_ii_q2;
    logic signed [    PW-1:0] prod_ri_q2;
    logic signed [    PW-1:0] prod_ir_q2;

    logic signed [   HiW-1:0] b_re_hi;
    logic signed [   HiW-1:0] b_im_hi;
    logic signed [     LoW:0] b_re_lo;
    logic signed [     LoW:0] b_im_lo;

    assign b_re_hi = b_re_i[BW-1:LoW];
    assign b_im_hi = b_im_i[BW-1:LoW];
    assign b_re_lo = {1'b0, b_re_i[LoW-1:0]};
    assign b_im_lo = {1'b0, b_im_i[LoW-1:0]};

    // Form partial products
    always_ff @(posedge clk) begin
      if (en_i) begin
        part_rr_hi_q1 <= a_re_i * b_re_hi;
        part_ii_hi_q1 <= a_im_i * b_im_hi;
        part_ri_hi_q1 <= a_re_i * b_im_hi;
        part_ir_hi_q1 <= a_im_i * b_re_hi;
        part_rr_lo_q1 <= a_re_i * b_re_lo;
        part_ii_lo_q1 <= a_im_i * b_im_lo;
        part_ri_lo_q1 <= a_re_i * b_im_lo;
        part_ir_lo_q1 <= a_im_i * b_re_lo;
      end
    end

    // Merge partial products
    always_ff @(posedge clk) begin
      if (en_i) begin
        prod_rr_q2 <= (PW'(part_rr_hi_q1) <<< LoW) + PW'(part_rr_lo_q1);
        prod_ii_q2 <= (PW'(part_ii_hi_q1) <<< LoW) + PW'(part_ii_lo_q1);
        prod_ri_q2 <= (PW'(part_ri_hi_q1) <<< LoW) + PW'(part_ri_lo_q1);
        prod_ir_q2 <= (PW'(part_ir_hi_q1) <<< LoW) + PW'(part_ir_lo_q1);
      end
    end

    assign prod_rr = prod_rr_q2;
    assign prod_ii = prod_ii_q2;
    assign prod_ri = prod_ri_q2;
    assign prod_ir = prod_ir_q2;

  end

  // Combine into real and imaginary parts
  always_ff @(posedge clk) begin
    if (en_i) begin
      if (CONJ_B) begin
        p_re_o <= (PW + 1)'(prod_rr) + (PW + 1)'(prod_ii);
        p_im_o <= (PW + 1)'(prod_ir) - (PW + 1)'(prod_ri);
      end else begin
        p_re_o <= (PW + 1)'(prod_rr) - (PW + 1)'(prod_ii);
        p_im_o <= (PW + 1)'(prod_ir) + (PW + 1)'(prod_ri);
      end
    end
  end

endmodule
