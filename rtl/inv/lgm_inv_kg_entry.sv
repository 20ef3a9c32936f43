// One entry of the block product K^H adj(G)
module lgm_inv_kg_entry
  import lgm_inv_pkg::*;
#(
    parameter int unsigned W          = 24,
    parameter bit          NEGATE     = 1'b0,
    parameter bit          CONJ_OFF   = 1'b0,
    parameter bit          NEG_OFF_IM = 1'b0
) (
    input  logic                  clk,
    input  logic signed [  W-1:0] diag_i,
    input  logic        [2*W-1:0] diag_k_i,
    input  logic        [2*W-1:0] off_g_i,
    input  logic        [2*W-1:0] off_k_i,
    output logic        [4*W-1:0] sum_o
);

  localparam int unsigned MulStages = mul_stages(W);
  localparam int unsigned SumStages = sum_stages(W);
  localparam int unsigned ProdW = 2 * W + 1;
  localparam int unsigned SumW = 2 * W;
  localparam int unsigned LowW = W + 2;

  // The entry is diag conj(k) minus the off product, or minus its conjugate. Both terms of the
  // sums are negated by NEGATE.
  localparam bit NegDiag[2] = '{NEGATE, NEGATE};
  localparam bit NegOff[2] = '{!NEGATE, NEGATE ^ NEG_OFF_IM};

  logic signed [ProdW-1:0] diag_re;
  logic signed [ProdW-1:0] diag_im;
  logic signed [ProdW-1:0] off_re;
  logic signed [ProdW-1:0] off_im;
  logic signed [ProdW-1:0] first[2];
  logic signed [ProdW-1:0] second[2];

  // Multiply the real diagonal term by conj(k)
  lgm_cmul #(
      .AW    (W),
      .BW    (W),
      .STAGES(MulStages),
      .CONJ_B(1'b1)
  ) u_mul_diag (
      .clk   (clk),
      .a_re_i(diag_i),
      .a_im_i('0),
      .b_re_i(diag_k_i[0+:W]),
      .b_im_i(diag_k_i[W+:W]),
      .p_re_o(diag_re),
      .p_im_o(diag_im)
  );

  // Multiply the off-diagonal term by k or conj(k)
  lgm_cmul #(
      .AW    (W),
      .BW    (W),
      .STAGES(MulStages),
      .CONJ_B(CONJ_OFF)
  ) u_mul_off (
      .clk   (clk),
      .a_re_i(off_g_i[0+:W]),
      .a_im_i(off_g_i[W+:W]),
      .b_re_i(off_k_i[0+:W]),
      .b_im_i(off_k_i[W+:W]),
      .p_re_o(off_re),
      .p_im_o(off_im)
  );

  assign first[0]  = diag_re;
  assign first[1]  = diag_im;
  assign second[0] = off_re;
  assign second[1] = off_im;

  // Add the real and the imaginary terms
  for (genvar s = 0; s < 2; s++) begin : g_sum
    localparam bit NegFirst = NegDiag[s];
    localparam bit NegLast = NegOff[s];

    if (SumStages == 1) begin : g_whole
      always_ff @(posedge clk) begin
        sum_o[s*SumW+:SumW] <= SumW'((NegFirst ? -first[s] : first[s]) +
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
        sum_o[s*SumW+:SumW] <= {high_q + W'(low_q >>> W), low_q[W-1:0]};
      end
    end
  end

endmodule
