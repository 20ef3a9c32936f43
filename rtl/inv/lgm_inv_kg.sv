// Block product K^H adj(G) with Hermitian G
module lgm_inv_kg
  import lgm_inv_pkg::*;
#(
    parameter int unsigned W      = 24,
    parameter bit          NEGATE = 1'b0
) (
    input  logic                      clk,
    input  logic        [    8*W-1:0] k_i,
    input  logic signed [ExpIntW-1:0] k_exp_i,
    input  logic        [    4*W-1:0] g_i,
    input  logic signed [ExpIntW-1:0] g_exp_i,
    output logic        [    8*W-1:0] m_o,
    output logic signed [ExpIntW-1:0] exp_o,
    output logic                      zero_o
);

  localparam int unsigned MulStages = mul_stages(W);
  localparam int unsigned SumStages = sum_stages(W);
  localparam int unsigned ProdW = 2 * W + 1;
  localparam int unsigned SumW = 2 * W;
  localparam int unsigned LowW = W + 2;

  // Sums of a row are re0 - re1, im0 + im1, re3 - re2 and im3 - im2, all negated by NEGATE.
  // Products 1 and 2 take g12 rather than the -g12 of adj(G) and are negated in the exact sums,
  // which gives the same bits and keeps the negation off the path into the multipliers.
  localparam bit NegFirstTerm[4] = '{1'b0, 1'b0, 1'b1, 1'b1};
  localparam bit NegSecondTerm[4] = '{1'b1, 1'b0, 1'b0, 1'b0};

  logic signed [      W-1:0] adj11;
  logic signed [      W-1:0] adj22;
  logic signed [      W-1:0] g12_re;
  logic signed [      W-1:0] g12_im;

  // Product p of row i: 0 adj11 conj(K0i), 1 g12 K1i, 2 g12 conj(K0i), 3 adj22 conj(K1i)
  logic signed [  ProdW-1:0] prod_re [2][4];
  logic signed [  ProdW-1:0] prod_im [2][4];
  logic        [ 8*SumW-1:0] sum_q;
  logic signed [ExpIntW-1:0] exp_sum;

  // Take adj(G) = (g22, g11, -g12), its off-diagonal sign applied in the sums
  assign adj11  = g_i[1*W+:W];
  assign adj22  = g_i[0*W+:W];
  assign g12_re = g_i[2*W+:W];
  assign g12_im = g_i[3*W+:W];

  for (genvar i = 0; i < 2; i++) begin : g_row
    logic signed [W-1:0] k0_re;
    logic signed [W-1:0] k0_im;
    logic signed [W-1:0] k1_re;
    logic signed [W-1:0] k1_im;
    logic [4*SumW-1:0] row_sum_q;

    // Entries K(0,i) and K(1,i)
    assign k0_re = k_i[(2*i)*W+:W];
    assign k0_im = k_i[(2*i+1)*W+:W];
    assign k1_re = k_i[(2*(2+i))*W+:W];
    assign k1_im = k_i[(2*(2+i)+1)*W+:W];

    lgm_cmul #(
        .AW    (W),
        .BW    (W),
        .STAGES(MulStages),
        .CONJ_B(1'b1)
    ) u_mul_adj11 (
        .clk   (clk),
        .a_re_i(adj11),
        .a_im_i('0),
        .b_re_i(k0_re),
        .b_im_i(k0_im),
        .p_re_o(prod_re[i][0]),
        .p_im_o(prod_im[i][0])
    );

    lgm_cmul #(
        .AW    (W),
        .BW    (W),
        .STAGES(MulStages),
        .CONJ_B(1'b0)
    ) u_mul_g12_k1 (
        .clk   (clk),
        .a_re_i(g12_re),
        .a_im_i(g12_im),
        .b_re_i(k1_re),
        .b_im_i(k1_im),
        .p_re_o(prod_re[i][1]),
        .p_im_o(prod_im[i][1])
    );

    lgm_cmul #(
        .AW    (W),
        .BW    (W),
        .STAGES(MulStages),
        .CONJ_B(1'b1)
    ) u_mul_g12_k0 (
        .clk   (clk),
        .a_re_i(g12_re),
        .a_im_i(g12_im),
        .b_re_i(k0_re),
        .b_im_i(k0_im),
        .p_re_o(prod_re[i][2]),
        .p_im_o(prod_im[i][2])
    );

    lgm_cmul #(
        .AW    (W),
        .BW    (W),
        .STAGES(MulStages),
        .CONJ_B(1'b1)
    ) u_mul_adj22 (
        .clk   (clk),
        .a_re_i(adj22),
        .a_im_i('0),
        .b_re_i(k1_re),
        .b_im_i(k1_im),
        .p_re_o(prod_re[i][3]),
        .p_im_o(prod_im[i][3])
    );

    logic signed [ProdW-1:0] first [4];
    logic signed [ProdW-1:0] second[4];

    assign first[0]  = prod_re[i][0];
    assign first[1]  = prod_im[i][0];
    assign first[2]  = prod_re[i][2];
    assign first[3]  = prod_im[i][2];
    assign second[0] = prod_re[i][1];
    assign second[1] = prod_im[i][1];
    assign second[2] = prod_re[i][3];
    assign second[3] = prod_im[i][3];

    // Add the two terms of M(i,0) and M(i,1)
    for (genvar s = 0; s < 4; s++) begin : g_sum
      localparam bit NegFirst = NEGATE ^ NegFirstTerm[s];
      localparam bit NegLast = NEGATE ^ NegSecondTerm[s];

      if (SumStages == 1) begin : g_whole
        always_ff @(posedge clk) begin
          row_sum_q[s*SumW+:SumW] <= SumW'((NegFirst ? -first[s] : first[s]) +
                                           (NegLast ? -second[s] : second[s]));
        end
      end else begin : g_halves
        logic signed [LowW-1:0] low_q;
        logic        [   W-1:0] high_q;

        // Add the halves apart, the low one with room for its carry
        always_ff @(posedge clk) begin
          low_q  <= (NegFirst ? -LowW'(first[s][W-1:0]) : LowW'(first[s][W-1:0])) +
              (NegLast ? -LowW'(second[s][W-1:0]) : LowW'(second[s][W-1:0]));
          high_q <= (NegFirst ? -first[s][SumW-1:W] : first[s][SumW-1:W]) +
              (NegLast ? -second[s][SumW-1:W] : second[s][SumW-1:W]);
        end

        // Carry the low half into the high half
        always_ff @(posedge clk) begin
          row_sum_q[s*SumW+:SumW] <= {high_q + W'(low_q >>> W), low_q[W-1:0]};
        end
      end
    end

    assign sum_q[4*i*SumW+:4*SumW] = row_sum_q;
  end

  lgm_inv_delay #(
      .WIDTH(ExpIntW),
      .DEPTH(MulStages + SumStages)
  ) u_delay_exp (
      .clk(clk),
      .d_i(k_exp_i + g_exp_i),
      .q_o(exp_sum)
  );

  lgm_inv_norm #(
      .N (8),
      .WI(SumW),
      .FI(2 * W - 2),
      .W (W)
  ) u_norm (
      .clk   (clk),
      .x_i   (sum_q),
      .exp_i (exp_sum),
      .y_o   (m_o),
      .exp_o (exp_o),
      .zero_o(zero_o)
  );

endmodule
