// Per-stream MSE, SINR and gain
module lgm_wgen_stream
  import lgm_pkg::*;
  import lgm_wgen_pkg::*;
(
    input  logic                    clk,
    input  logic signed [ InvW-1:0] diag_i,
    input  logic        [ InvW-1:0] load_i,
    input  logic signed [WExpW-1:0] exp_sum_i,
    output logic        [SinrW-1:0] sinr_q9_o,
    output logic        [GainW-1:0] gain_q9_o,
    output logic                    gain_sat_q9_o
);

  localparam int unsigned MantW = 16;
  localparam int unsigned CountW = 5;
  localparam int unsigned HalfW = InvW / 2;
  localparam int unsigned ProdW = 2 * InvW;
  localparam int unsigned FracW = 40;
  localparam int unsigned DropW = $clog2(ProdW);
  localparam int unsigned CodeMax = 2 ** SinrW - 1;
  localparam int unsigned CodeFracW = 7;
  localparam int signed CodeExpMax = 31;

  // Count leading zeros of a 24-bit value
  function automatic logic [CountW-1:0] lead_zeros24(input logic [InvW-1:0] value);
    logic [CountW-1:0] count;
    count = CountW'(InvW);
    for (int b = 0; b < InvW; b++) begin
      if (value[b]) count = CountW'(InvW - 1 - b);
    end
    return count;
  endfunction

  function automatic logic [CountW+1:0] lead_zeros_rest(input logic [FracW:0] value);
    logic [CountW+1:0] count;
    count = (CountW + 2)'(FracW + 1);
    for (int b = 0; b <= FracW; b++) begin
      if (value[b]) count = (CountW + 2)'(FracW - b);
    end
    return count;
  endfunction

  logic        [CountW-1:0] diag_zeros;
  logic        [CountW-1:0] load_zeros;
  logic        [  InvW-1:0] diag_norm_q1;
  logic        [  InvW-1:0] load_norm_q1;
  logic signed [ WExpW-1:0] exp_q1;
  logic                     zero_q1;

  assign diag_zeros = lead_zeros24(diag_i);
  assign load_zeros = lead_zeros24(load_i);

  // Normalize R_kk and the loading
  always_ff @(posedge clk) begin
    diag_norm_q1 <= diag_i << diag_zeros;
    load_norm_q1 <= load_i << load_zeros;
    exp_q1       <= exp_sum_i - WExpW'(diag_zeros) - WExpW'(load_zeros);
    zero_q1      <= (diag_i <= 0) || (load_i == '0);
  end

  logic        [InvW+HalfW-1:0] part_hi_q2;
  logic        [InvW+HalfW-1:0] part_lo_q2;
  logic signed [     WExpW-1:0] exp_q2;
  logic        [     WExpW-1:0] drop_q2;
  logic                         zero_q2;

  // Multiply in two halves to meet the clock
  always_ff @(posedge clk) begin
    part_hi_q2 <= diag_norm_q1 * load_norm_q1[InvW-1:HalfW];
    part_lo_q2 <= diag_norm_q1 * load_norm_q1[HalfW-1:0];
    exp_q2     <= exp_q1;
    drop_q2    <= WExpW'(6) - exp_q1;
    zero_q2    <= zero_q1;
  end

  logic        [ProdW-1:0] prod_q3;
  logic signed [WExpW-1:0] exp_q3;
  logic        [DropW-1:0] drop_q3;
  logic                    flush_q3;
  logic                    zero_q3;

  // Merge the halves, and find the shift of the MSE onto 40 fraction bits
  always_ff @(posedge clk) begin
    prod_q3  <= (ProdW'(part_hi_q2) << HalfW) + ProdW'(part_lo_q2);
    exp_q3   <= exp_q2;
    drop_q3  <= drop_q2[DropW-1:0];
    flush_q3 <= drop_q2 >= WExpW'(ProdW);
    zero_q3  <= zero_q2;
  end

  logic        [MantW-1:0] mse_mant_q4;
  logic signed [WExpW-1:0] mse_exp_q4;
  logic        [  FracW:0] one_minus_q4;
  logic                    zero_q4;
  logic                    big_q4;

  // Split the MSE into mantissa and exponent, and form one minus the MSE
  always_ff @(posedge clk) begin
    zero_q4 <= zero_q3;
    big_q4  <= !zero_q3 && (exp_q3 >= 0 || (exp_q3 == -1 && prod_q3[ProdW-1]));
    if (prod_q3[ProdW-1]) begin
      mse_mant_q4 <= prod_q3[ProdW-1-:MantW];
      mse_exp_q4  <= exp_q3 + WExpW'(2);
    end else begin
      mse_mant_q4 <= prod_q3[ProdW-2-:MantW];
      mse_exp_q4  <= exp_q3 + WExpW'(1);
    end
    if (zero_q3 || flush_q3) begin
      one_minus_q4 <= (FracW + 1)'(1) << FracW;
    end else begin
      one_minus_q4 <= ((FracW + 1)'(1) << FracW) - (FracW + 1)'(prod_q3 >> drop_q3);
    end
  end

  logic        [ MantW-1:0] rest_mant_q5;
  logic signed [ WExpW-1:0] rest_exp_q5;
  logic signed [ WExpW-1:0] mse_exp_q5;
  logic                     zero_q5;
  logic                     big_q5;
  logic        [CountW+1:0] rest_zeros;
  logic        [   FracW:0] rest_norm;

  assign rest_zeros = lead_zeros_rest(one_minus_q4);
  assign rest_norm  = one_minus_q4 << rest_zeros;

  // Normalize one minus the MSE
  always_ff @(posedge clk) begin
    rest_mant_q5 <= rest_norm[FracW-:MantW];
    rest_exp_q5  <= WExpW'(1) - WExpW'(rest_zeros);
    mse_exp_q5   <= mse_exp_q4;
    zero_q5      <= zero_q4;
    big_q5       <= big_q4;
  end

  logic [MantW-1:0] mse_recip_q8;
  logic [MantW-1:0] rest_recip_q9;

  // Take 1/MSE and 1/(1 - MSE)
  lgm_recip #(
      .IW   (MantW),
      .OW   (MantW),
      .SEEDW(10)
  ) u_recip_mse (
      .clk (clk),
      .en_i(1'b1),
      .x_i (mse_mant_q4),
      .r_o (mse_recip_q8)
  );

  lgm_recip #(
      .IW   (MantW),
      .OW   (MantW),
      .SEEDW(10)
  ) u_recip_rest (
      .clk (clk),
      .en_i(1'b1),
      .x_i (rest_mant_q5),
      .r_o (rest_recip_q9)
  );

  logic [        8:6][MantW-1:0] rest_mant_q;
  logic [        9:6][WExpW-1:0] rest_exp_q;
  logic [        9:6][WExpW-1:0] mse_exp_q;
  logic [        9:6]            zero_q;
  logic [        9:6]            big_q;
  logic [2*MantW-1:0]            sinr_prod_q9;

  // Carry the exponents and flags to the reciprocals
  always_ff @(posedge clk) begin
    rest_mant_q[6] <= rest_mant_q5;
    rest_exp_q[6]  <= rest_exp_q5;
    mse_exp_q[6]   <= mse_exp_q5;
    zero_q[6]      <= zero_q5;
    big_q[6]       <= big_q5;
    for (int s = 7; s <= 9; s++) begin
      rest_exp_q[s] <= rest_exp_q[s-1];
      mse_exp_q[s]  <= mse_exp_q[s-1];
      zero_q[s]     <= zero_q[s-1];
      big_q[s]      <= big_q[s-1];
    end
    for (int s = 7; s <= 8; s++) rest_mant_q[s] <= rest_mant_q[s-1];
  end

  // Multiply 1 - MSE by 1/MSE
  always_ff @(posedge clk) begin
    sinr_prod_q9 <= rest_mant_q[8] * mse_recip_q8;
  end

  logic signed [WExpW-1:0] sinr_exp;
  logic signed [WExpW-1:0] gain_exp;

  assign sinr_exp = $signed(
      rest_exp_q[9]
  ) - $signed(
      mse_exp_q[9]
  ) + WExpW'(10) + WExpW'(sinr_prod_q9[2*MantW-1]);
  assign gain_exp = WExpW'(11) - $signed(rest_exp_q[9]);

  // Encode the SINR
  always_comb begin
    if (big_q[9]) begin
      sinr_q9_o = '0;
    end else if (zero_q[9] || sinr_exp > WExpW'(CodeExpMax)) begin
      sinr_q9_o = SinrW'(CodeMax);
    end else if (sinr_exp <= 0) begin
      sinr_q9_o = '0;
    end else if (sinr_prod_q9[2*MantW-1]) begin
      sinr_q9_o = {5'(sinr_exp), sinr_prod_q9[2*MantW-2-:CodeFracW]};
    end else begin
      sinr_q9_o = {5'(sinr_exp), sinr_prod_q9[2*MantW-3-:CodeFracW]};
    end
  end

  // Encode the gain
  always_comb begin
    gain_sat_q9_o = 1'b0;
    if (big_q[9] || gain_exp > WExpW'(CodeExpMax)) begin
      gain_q9_o     = GainW'(CodeMax);
      gain_sat_q9_o = 1'b1;
    end else begin
      gain_q9_o = {5'(gain_exp), rest_recip_q9[MantW-2-:CodeFracW]};
    end
  end

  // Bits dropped by truncation
  logic unused_truncated;

  assign unused_truncated = ^{
      rest_norm[FracW-MantW:0],
      rest_recip_q9[MantW-1],
      rest_recip_q9[MantW-CodeFracW-2:0]
  };

endmodule
