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
  localparam int unsigned SumW = 2 * W;

  logic        [      W-1:0] adj11;
  logic        [      W-1:0] adj22;
  logic        [    2*W-1:0] g12;
  logic        [ 8*SumW-1:0] sum_q;
  logic signed [ExpIntW-1:0] exp_sum;

  // Take adj(G) = (g22, g11, -g12), its off-diagonal sign applied in the entries
  assign adj11 = g_i[1*W+:W];
  assign adj22 = g_i[0*W+:W];
  assign g12   = g_i[2*W+:2*W];

  // Form row i of M = K^H adj(G) from K(0,i) and K(1,i)
  for (genvar i = 0; i < 2; i++) begin : g_row
    logic [2*W-1:0] k0;
    logic [2*W-1:0] k1;

    assign k0 = k_i[(2*i)*W+:2*W];
    assign k1 = k_i[(2*(2+i))*W+:2*W];

    // M(i,0) = adj11 conj(K0i) - conj(g12 K1i)
    lgm_inv_kg_entry #(
        .W         (W),
        .NEGATE    (NEGATE),
        .CONJ_OFF  (1'b0),
        .NEG_OFF_IM(1'b0)
    ) u_entry_0 (
        .clk     (clk),
        .diag_i  (adj11),
        .diag_k_i(k0),
        .off_g_i (g12),
        .off_k_i (k1),
        .sum_o   (sum_q[(4*i)*SumW+:2*SumW])
    );

    // M(i,1) = adj22 conj(K1i) - g12 conj(K0i)
    lgm_inv_kg_entry #(
        .W         (W),
        .NEGATE    (NEGATE),
        .CONJ_OFF  (1'b1),
        .NEG_OFF_IM(1'b1)
    ) u_entry_1 (
        .clk     (clk),
        .diag_i  (adj22),
        .diag_k_i(k1),
        .off_g_i (g12),
        .off_k_i (k0),
        .sum_o   (sum_q[(4*i+2)*SumW+:2*SumW])
    );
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
