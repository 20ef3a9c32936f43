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
  localparam int unsigned SumW = 2 * W;
  localparam int unsigned NumParts = 4;

  // Operand entries of each part: h11 = Re(U00 V00 + U01 V10), h22 = Re(U10 V01 + U11 V11)
  // and h12 = U00 V01 + U01 V11
  localparam int unsigned UFirst[NumParts] = '{0, 2, 0, 0};
  localparam int unsigned VFirst[NumParts] = '{0, 1, 1, 1};
  localparam int unsigned USecond[NumParts] = '{1, 3, 1, 1};
  localparam int unsigned VSecond[NumParts] = '{2, 3, 3, 3};
  localparam bit ImagPart[NumParts] = '{1'b0, 1'b0, 1'b0, 1'b1};

  logic        [ 4*SumW-1:0] sum_q;
  logic signed [ExpIntW-1:0] exp_sum;

  for (genvar s = 0; s < NumParts; s++) begin : g_part
    lgm_inv_hp_part #(
        .W   (W),
        .IMAG(ImagPart[s])
    ) u_part (
        .clk  (clk),
        .u0_i (u_i[(2*UFirst[s])*W+:2*W]),
        .v0_i (v_i[(2*VFirst[s])*W+:2*W]),
        .u1_i (u_i[(2*USecond[s])*W+:2*W]),
        .v1_i (v_i[(2*VSecond[s])*W+:2*W]),
        .sum_o(sum_q[s*SumW+:SumW])
    );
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
