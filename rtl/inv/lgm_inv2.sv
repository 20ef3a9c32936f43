// Hermitian 2x2 inverse
module lgm_inv2
  import lgm_inv_pkg::*;
#(
    parameter int unsigned W = 24
) (
    input  logic                      clk,
    input  logic        [    4*W-1:0] herm_i,
    input  logic signed [ExpIntW-1:0] exp_i,
    input  logic        [       15:0] floor_i,
    output logic        [      W-1:0] recip_o,
    output logic signed [ExpIntW-1:0] recip_exp_o,
    output logic        [    4*W-1:0] herm_o,
    output logic signed [ExpIntW-1:0] exp_o,
    output logic                      zero_o,
    output logic                      floored_o,
    output logic                      invalid_o,
    output logic                      sat_o
);

  localparam int unsigned MulStages = mul_stages(W);
  localparam int unsigned ScaledW = 2 * W;

  // Stages from the input to the reciprocal operand, all in lgm_inv2_det
  localparam int unsigned DetLatency = MulStages + 4;

  logic        [      4*W-1:0] adj_q1;
  logic        [      4*W-1:0] herm_adj;
  logic        [        W-1:0] recip_in_q4;
  logic signed [  ExpIntW-1:0] exp_adj_q4;
  logic signed [  ExpIntW-1:0] exp_recip_q4;
  inv2_flags_t                 flags_q4;

  logic        [        W-1:0] recip;
  logic signed [  ExpIntW-1:0] exp_adj;
  inv2_flags_t                 flags_out;
  logic        [4*ScaledW-1:0] scaled;

  // Form and normalize det = a*d - |b|^2, raised to the floor
  lgm_inv2_det #(
      .W(W)
  ) u_det (
      .clk        (clk),
      .herm_i     (herm_i),
      .exp_i      (exp_i),
      .floor_i    (floor_i),
      .adj_o      (adj_q1),
      .recip_in_o (recip_in_q4),
      .exp_adj_o  (exp_adj_q4),
      .exp_recip_o(exp_recip_q4),
      .flags_o    (flags_q4)
  );

  // Take the reciprocal of the determinant
  lgm_recip #(
      .IW   (W),
      .OW   (W),
      .SEEDW(10)
  ) u_recip (
      .clk(clk),
      .x_i(recip_in_q4),
      .r_o(recip)
  );

  lgm_inv_delay #(
      .WIDTH(ExpIntW),
      .DEPTH(RecipLatency)
  ) u_delay_recip_exp (
      .clk(clk),
      .d_i(exp_recip_q4),
      .q_o(recip_exp_o)
  );

  assign recip_o = recip;

  // Delay the adjugate to the reciprocal, less the stage registered in lgm_inv2_det
  lgm_inv_delay #(
      .WIDTH(4 * W),
      .DEPTH(DetLatency + RecipLatency - 1)
  ) u_delay_adj (
      .clk(clk),
      .d_i(adj_q1),
      .q_o(herm_adj)
  );

  lgm_inv_delay #(
      .WIDTH(ExpIntW),
      .DEPTH(RecipLatency + MulStages)
  ) u_delay_exp (
      .clk(clk),
      .d_i(exp_adj_q4),
      .q_o(exp_adj)
  );

  lgm_inv_delay #(
      .WIDTH($bits(inv2_flags_t)),
      .DEPTH(RecipLatency + MulStages + NormLatency)
  ) u_delay_flags (
      .clk(clk),
      .d_i(flags_q4),
      .q_o(flags_out)
  );

  // Scale the adjugate by the reciprocal, its diagonal taken as the complex pair h22 + j h11
  lgm_inv_scale_entry #(
      .W(W)
  ) u_scale_diag (
      .clk    (clk),
      .k_i    ({herm_adj[0+:W], herm_adj[W+:W]}),
      .recip_i(recip),
      .m_o    (scaled[0+:2*ScaledW])
  );

  lgm_inv_scale_entry #(
      .W(W)
  ) u_scale_off (
      .clk    (clk),
      .k_i    (herm_adj[2*W+:2*W]),
      .recip_i(recip),
      .m_o    (scaled[2*ScaledW+:2*ScaledW])
  );

  lgm_inv_norm #(
      .N (4),
      .WI(ScaledW),
      .FI(2 * W - 2),
      .W (W)
  ) u_norm (
      .clk   (clk),
      .x_i   (scaled),
      .exp_i (exp_adj),
      .y_o   (herm_o),
      .exp_o (exp_o),
      .zero_o(zero_o)
  );

  assign {floored_o, invalid_o, sat_o} = flags_out;

endmodule
