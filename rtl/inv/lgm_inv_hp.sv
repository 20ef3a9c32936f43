// Hermitian part of a block product U V
module lgm_inv_hp
  import lgm_inv_pkg::*;
#(
    parameter int unsigned W = 24
) (
    input  logic                      clk,
    input  logic        [    8*W-1:0] u_i,
    input  logic signed [ExpIntW-1:0] u_exp_i,
    input  logic        [    8*W-1:0] v_i,
    input  logic signed [ExpIntW-1:0] v_exp_i,
    output logic        [    4*W-1:0] h_o,
    output logic signed [ExpIntW-1:0] exp_o,
    output logic                      zero_o
);

  localparam int unsigned MulStages = mul_stages(W);
  localparam int unsigned SumStages = sum_stages(W);
  localparam int unsigned ProdW = 2 * W + 1;
  localparam int unsigned SumW = 2 * W;
  localparam int unsigned LowW = W + 2;
  localparam int unsigned NumProducts = 6;

  // Operand entries of each product: U00 V00, U01 V10, U10 V01, U11 V11, U00 V01, U01 V11
  localparam int unsigned UEntry[NumProducts] = '{0, 1, 2, 3, 0, 1};
  localparam int unsigned VEntry[NumProducts] = '{0, 2, 1, 3, 1, 3};

  logic signed [  ProdW-1:0] prod_re [NumProducts];
  logic signed [  ProdW-1:0] prod_im [NumProducts];
  logic signed [  ProdW-1:0] first   [          4];
  logic signed [  ProdW-1:0] second  [          4];
  logic        [ 4*SumW-1:0] sum_q;
  logic signed [ExpIntW-1:0] exp_sum;

  for (genvar p = 0; p < NumProducts; p++) begin : g_prod
    lgm_cmul #(
        .AW    (W),
        .BW    (W),
        .STAGES(MulStages),
        .CONJ_B(1'b0)
    ) u_mul (
        .clk   (clk),
        .en_i  (1'b1),
        .a_re_i(u_i[(2*UEntry[p])*W+:W]),
        .a_im_i(u_i[(2*UEntry[p]+1)*W+:W]),
        .b_re_i(v_i[(2*VEntry[p])*W+:W]),
        .b_im_i(v_i[(2*VEntry[p]+1)*W+:W]),
        .p_re_o(prod_re[p]),
        .p_im_o(prod_im[p])
    );
  end

  // Pair the terms of h11, h22 and h12
  assign first[0]  = prod_re[0];
  assign first[1]  = prod_re[2];
  assign first[2]  = prod_re[4];
  assign first[3]  = prod_im[4];
  assign second[0] = prod_re[1];
  assign second[1] = prod_re[3];
  assign second[2] = prod_re[5];
  assign second[3] = prod_im[5];

  for (genvar s = 0; s < 4; s++) begin : g_sum
    if (SumStages == 1) begin : g_whole
      always_ff @(posedge clk) begin
        sum_q[s*SumW+:SumW] <= SumW'(first[s] + second[s]);
      end
    end else begin : g_halves
      logic signed [LowW-1:0] low_q;
      logic        [   W-1:0] high_q;

      // Add the halves apart, the low one with room for its carry
      always_ff @(posedge clk) begin
        low_q  <= LowW'(first[s][W-1:0]) + LowW'(second[s][W-1:0]);
        high_q <= first[s][SumW-1:W] + second[s][SumW-1:W];
      end

      // Carry the low half into the high half
      always_ff @(posedge clk) begin
        sum_q[s*SumW+:SumW] <= {high_q + W'(low_q >>> W), low_q[W-1:0]};
      end
    end
  end

  lgm_inv_delay #(
      .WIDTH(ExpIntW),
      .DEPTH(MulStages + SumStages)
  ) u_delay_exp (
      .clk(clk),
      .d_i(u_exp_i + v_exp_i),
      .q_o(exp_sum)
  );

  lgm_inv_norm #(
      .N (4),
      .WI(SumW),
      .FI(2 * W - 2),
      .W (W)
  ) u_norm (
      .clk   (clk),
      .x_i   (sum_q),
      .exp_i (exp_sum),
      .y_o   (h_o),
      .exp_o (exp_o),
      .zero_o(zero_o)
  );

endmodule
