// One real part of a sum of two complex products
module lgm_inv_hp_part
  import lgm_inv_pkg::*;
#(
    parameter int unsigned W    = 24,
    parameter bit          IMAG = 1'b0
) (
    input  logic           clk,
    input  logic [2*W-1:0] u0_i,
    input  logic [2*W-1:0] v0_i,
    input  logic [2*W-1:0] u1_i,
    input  logic [2*W-1:0] v1_i,
    output logic [2*W-1:0] sum_o
);

  localparam int unsigned MulStages = mul_stages(W);
  localparam int unsigned SumStages = sum_stages(W);
  localparam int unsigned ProdW = 2 * W + 1;
  localparam int unsigned SumW = 2 * W;
  localparam int unsigned LowW = W + 2;

  logic signed [ProdW-1:0] prod_re[2];
  logic signed [ProdW-1:0] prod_im[2];
  logic signed [ProdW-1:0] first;
  logic signed [ProdW-1:0] second;

  // Multiply u0 v0 and u1 v1
  lgm_cmul #(
      .AW    (W),
      .BW    (W),
      .STAGES(MulStages),
      .CONJ_B(1'b0)
  ) u_mul_0 (
      .clk   (clk),
      .a_re_i(u0_i[0+:W]),
      .a_im_i(u0_i[W+:W]),
      .b_re_i(v0_i[0+:W]),
      .b_im_i(v0_i[W+:W]),
      .p_re_o(prod_re[0]),
      .p_im_o(prod_im[0])
  );

  lgm_cmul #(
      .AW    (W),
      .BW    (W),
      .STAGES(MulStages),
      .CONJ_B(1'b0)
  ) u_mul_1 (
      .clk   (clk),
      .a_re_i(u1_i[0+:W]),
      .a_im_i(u1_i[W+:W]),
      .b_re_i(v1_i[0+:W]),
      .b_im_i(v1_i[W+:W]),
      .p_re_o(prod_re[1]),
      .p_im_o(prod_im[1])
  );

  // Keep the part this sum reads. Synthesis removes the other half of each multiplier.
  if (IMAG) begin : g_imag
    logic unused_re;

    assign first     = prod_im[0];
    assign second    = prod_im[1];
    assign unused_re = ^{prod_re[0], prod_re[1]};
  end else begin : g_real
    logic unused_im;

    assign first     = prod_re[0];
    assign second    = prod_re[1];
    assign unused_im = ^{prod_im[0], prod_im[1]};
  end

  if (SumStages == 1) begin : g_whole
    always_ff @(posedge clk) begin
      sum_o <= SumW'(first + second);
    end
  end else begin : g_halves
    logic signed [LowW-1:0] low_q;
    logic        [   W-1:0] high_q;
    logic                   unused_top;

    assign unused_top = first[ProdW-1] ^ second[ProdW-1];

    // Add the halves apart, the low one with room for its carry
    always_ff @(posedge clk) begin
      low_q  <= LowW'(first[W-1:0]) + LowW'(second[W-1:0]);
      high_q <= first[SumW-1:W] + second[SumW-1:W];
    end

    // Carry the low half into the high half
    always_ff @(posedge clk) begin
      sum_o <= {high_q + W'(low_q >>> W), low_q[W-1:0]};
    end
  end

endmodule
