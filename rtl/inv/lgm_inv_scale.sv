// Block scaled by a reciprocal
module lgm_inv_scale
  import lgm_inv_pkg::*;
#(
    parameter int unsigned W = 24
) (
    input  logic                      clk,
    input  logic        [    8*W-1:0] k_i,
    input  logic signed [ExpIntW-1:0] k_exp_i,
    input  logic        [      W-1:0] recip_i,
    input  logic signed [ExpIntW-1:0] recip_exp_i,
    output logic        [    8*W-1:0] m_o,
    output logic signed [ExpIntW-1:0] exp_o,
    output logic                      zero_o
);

  localparam int unsigned MulStages = mul_stages(W);
  localparam int unsigned ScaledW = 2 * W;

  logic        [8*ScaledW-1:0] scaled;
  logic signed [  ExpIntW-1:0] exp_scaled;

  // Multiply every entry by the reciprocal
  for (genvar k = 0; k < 4; k++) begin : g_entry
    lgm_inv_scale_entry #(
        .W(W)
    ) u_entry (
        .clk    (clk),
        .k_i    (k_i[(2*k)*W+:2*W]),
        .recip_i(recip_i),
        .m_o    (scaled[(2*k)*ScaledW+:2*ScaledW])
    );
  end

  lgm_inv_delay #(
      .WIDTH(ExpIntW),
      .DEPTH(MulStages)
  ) u_delay_exp (
      .clk(clk),
      .d_i(k_exp_i + recip_exp_i),
      .q_o(exp_scaled)
  );

  lgm_inv_norm #(
      .N (8),
      .WI(ScaledW),
      .FI(2 * W - 2),
      .W (W)
  ) u_norm (
      .clk   (clk),
      .x_i   (scaled),
      .exp_i (exp_scaled),
      .y_o   (m_o),
      .exp_o (exp_o),
      .zero_o(zero_o)
  );

endmodule
