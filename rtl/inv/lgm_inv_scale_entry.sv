// One complex entry scaled by a reciprocal
module lgm_inv_scale_entry
  import lgm_inv_pkg::*;
#(
    parameter int unsigned W = 24
) (
    input  logic           clk,
    input  logic [2*W-1:0] k_i,
    input  logic [  W-1:0] recip_i,
    output logic [4*W-1:0] m_o
);

  localparam int unsigned MulStages = mul_stages(W);
  localparam int unsigned ProdW = 2 * W + 2;
  localparam int unsigned ScaledW = 2 * W;

  logic signed [ProdW-1:0] prod_re;
  logic signed [ProdW-1:0] prod_im;
  logic                    unused_bits;

  lgm_cmul #(
      .AW    (W),
      .BW    (W + 1),
      .STAGES(MulStages),
      .CONJ_B(1'b0)
  ) u_mul (
      .clk   (clk),
      .a_re_i(k_i[0+:W]),
      .a_im_i(k_i[W+:W]),
      .b_re_i({1'b0, recip_i}),
      .b_im_i('0),
      .p_re_o(prod_re),
      .p_im_o(prod_im)
  );

  // Keep 2W bits, enough for a normalized entry times a reciprocal below two
  assign m_o         = {prod_im[ScaledW-1:0], prod_re[ScaledW-1:0]};
  assign unused_bits = ^{prod_re[ProdW-1:ScaledW], prod_im[ProdW-1:ScaledW]};

endmodule
