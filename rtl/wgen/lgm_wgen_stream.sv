// Per-stream MSE, SINR and gain
module lgm_wgen_stream
  import lgm_pkg::*;
  import lgm_wgen_pkg::*;
(
    input  logic                        clk,
    input  logic signed [     InvW-1:0] diag_i,
    input  logic        [     InvW-1:0] load_i,
    input  logic signed [    WExpW-1:0] exp_sum_i,
    output logic        [    SinrW-1:0] sinr_q11_o,
    output logic        [GainCodeW-1:0] c_code_q11_o,
    output logic                        c_sat_q11_o
);

  localparam int unsigned MantW = 16;
  localparam int unsigned CountW = 5;
  localparam int unsigned HalfW = InvW / 2;
  localparam int unsigned ProdW = 2 * InvW;
  localparam int unsigned FracW = 40;
  localparam int unsigned LowW = 12;
  localparam int unsigned MidW = 18;
  localparam int unsigned TopW = ProdW - LowW - MidW;
  localparam int unsigned UpperW = InvW + HalfW - LowW;
  localparam int unsigned RestLoW = 21;
  localparam int unsigned RestHiW = FracW + 1 - RestLoW;
  localparam int unsigned DropW = $clog2(ProdW);
  localparam int unsigned FactorW = 10;
  localparam int unsigned CodeMax = 2 ** SinrW - 1;
  localparam int signed CodeExpMax = 2 ** SinrExpW - 1;
  localparam int unsigned CCodeMax = 2 ** GainCodeW - 1;
  localparam int unsigned CCodeMin = 2 ** GainFracW;
  localparam int signed CExpMax = 2 ** GainExpW - 1;
  localparam int signed CExpBias = 16;

  // Count leading zeros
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

  // Multiply in two halves
  always_ff @(posedge clk) begin
    part_hi_q2 <= diag_norm_q1 * load_norm_q1[InvW-1:HalfW];
    part_lo_q2 <= diag_norm_q1 * load_norm_q1[HalfW-1:0];
    exp_q2     <= exp_q1;
    drop_q2    <= WExpW'(6) - exp_q1;
    zero_q2    <= zero_q1;
  end

  logic        [   MidW:0] mid_sum_q3;
  logic        [ TopW-1:0] top_hi_q3;
  logic        [ TopW-1:0] top_lo_q3;
  logic        [ LowW-1:0] low_q3;
  logic signed [WExpW-1:0] exp_q3;
  logic        [DropW-1:0] drop_q3;
  logic                    flush_q3;
  logic                    zero_q3;

  // Merge the halves
  always_ff @(posedge clk) begin
    mid_sum_q3 <= (MidW + 1)'(part_hi_q2[MidW-1:0]) + (MidW + 1)'(part_lo_q2[LowW+:MidW]);
    top_hi_q3  <= part_hi_q2[MidW+:TopW];
    top_lo_q3  <= TopW'(part_lo_q2[LowW+MidW+:UpperW-MidW]);
    low_q3     <= part_lo_q2[LowW-1:0];
    exp_q3     <= exp_q2;
    drop_q3    <= drop_q2[DropW-1:0];
    flush_q3   <= drop_q2 >= WExpW'(ProdW);
    zero_q3    <= zero_q2;
  end

  logic        [ProdW-1:0] prod_q4;
  logic signed [WExpW-1:0] exp_q4;
  logic        [DropW-1:0] drop_q4;
  logic                    flush_q4;
  logic                    zero_q4;

  always_ff @(posedge clk) begin
    prod_q4  <= {top_hi_q3 + top_lo_q3 + TopW'(mid_sum_q3[MidW]), mid_sum_q3[MidW-1:0], low_q3};
    exp_q4   <= exp_q3;
    drop_q4  <= drop_q3;
    flush_q4 <= flush_q3;
    zero_q4  <= zero_q3;
  end

  logic        [  MantW-1:0] mse_mant_q5;
  logic signed [  WExpW-1:0] mse_exp_q5;
  logic        [    FracW:0] mse_scaled;
  logic        [  RestLoW:0] rest_lo_q5;
  logic        [RestHiW-1:0] scaled_hi_q5;
  logic                      zero_q5;
  logic                      big_q5;

  // Align the MSE fraction
  always_comb begin
    mse_scaled = (FracW + 1)'(prod_q4 >> drop_q4);
    if (zero_q4 || flush_q4) mse_scaled = '0;
  end

  // Split the MSE
  always_ff @(posedge clk) begin
    zero_q5 <= zero_q4;
    big_q5  <= !zero_q4 && (exp_q4 >= 0 || (exp_q4 == -1 && prod_q4[ProdW-1]));
    if (prod_q4[ProdW-1]) begin
      mse_mant_q5 <= prod_q4[ProdW-1-:MantW];
      mse_exp_q5  <= exp_q4 + WExpW'(2);
    end else begin
      mse_mant_q5 <= prod_q4[ProdW-2-:MantW];
      mse_exp_q5  <= exp_q4 + WExpW'(1);
    end
    rest_lo_q5   <= '0 - (RestLoW + 1)'(mse_scaled[RestLoW-1:0]);
    scaled_hi_q5 <= mse_scaled[FracW-:RestHiW];
  end

  logic        [MantW-1:0] mse_mant_q6;
  logic signed [WExpW-1:0] mse_exp_q6;
  logic        [  FracW:0] one_minus_q6;
  logic                    zero_q6;
  logic                    big_q6;

  // Subtract the high bits
  always_ff @(posedge clk) begin
    mse_mant_q6 <= mse_mant_q5;
    mse_exp_q6 <= mse_exp_q5;
    zero_q6 <= zero_q5;
    big_q6 <= big_q5;
    one_minus_q6 <= {
      RestHiW'(2 ** (RestHiW - 1)) - scaled_hi_q5 - RestHiW'(rest_lo_q5[RestLoW]),
      rest_lo_q5[RestLoW-1:0]
    };
  end

  logic        [  MantW-1:0] rest_mant_q7;
  logic signed [  WExpW-1:0] rest_exp_q7;
  logic signed [  WExpW-1:0] mse_exp_q7;
  logic        [FactorW-1:0] mse_top_q7;
  logic                      zero_q7;
  logic                      big_q7;
  logic        [ CountW+1:0] rest_zeros;
  logic        [    FracW:0] rest_norm;

  assign rest_zeros = lead_zeros_rest(one_minus_q6);
  assign rest_norm  = one_minus_q6 << rest_zeros;

  // Normalize one minus the MSE
  always_ff @(posedge clk) begin
    rest_mant_q7 <= rest_norm[FracW-:MantW];
    rest_exp_q7  <= WExpW'(1) - WExpW'(rest_zeros);
    mse_exp_q7   <= mse_exp_q6;
    mse_top_q7   <= mse_mant_q6[MantW-1-:FactorW];
    zero_q7      <= zero_q6;
    big_q7       <= big_q6;
  end

  logic [MantW-1:0] mse_recip_q10;
  logic [MantW-1:0] rest_recip_q11;

  // Take 1/MSE and 1/(1 - MSE)
  lgm_recip #(
      .IW   (MantW),
      .OW   (MantW),
      .SEEDW(10)
  ) u_recip_mse (
      .clk(clk),
      .x_i(mse_mant_q6),
      .r_o(mse_recip_q10)
  );

  lgm_recip #(
      .IW   (MantW),
      .OW   (MantW),
      .SEEDW(10)
  ) u_recip_rest (
      .clk(clk),
      .x_i(rest_mant_q7),
      .r_o(rest_recip_q11)
  );

  logic [       10:8][  MantW-1:0] rest_mant_q;
  logic [       11:8][  WExpW-1:0] rest_exp_q;
  logic [       11:8][  WExpW-1:0] mse_exp_q;
  logic [       11:8][FactorW-1:0] mse_top_q;
  logic [       11:8]              zero_q;
  logic [       11:8]              big_q;
  logic [2*MantW-1:0]              sinr_prod_q11;

  // Delay exponents and flags
  always_ff @(posedge clk) begin
    rest_mant_q[8] <= rest_mant_q7;
    rest_exp_q[8]  <= rest_exp_q7;
    mse_exp_q[8]   <= mse_exp_q7;
    mse_top_q[8]   <= mse_top_q7;
    zero_q[8]      <= zero_q7;
    big_q[8]       <= big_q7;
    for (int s = 9; s <= 11; s++) begin
      rest_exp_q[s] <= rest_exp_q[s-1];
      mse_exp_q[s]  <= mse_exp_q[s-1];
      mse_top_q[s]  <= mse_top_q[s-1];
      zero_q[s]     <= zero_q[s-1];
      big_q[s]      <= big_q[s-1];
    end
    for (int s = 9; s <= 10; s++) rest_mant_q[s] <= rest_mant_q[s-1];
  end

  // Multiply 1 - MSE by 1/MSE
  always_ff @(posedge clk) begin
    sinr_prod_q11 <= rest_mant_q[10] * mse_recip_q10;
  end

  logic signed [   WExpW-1:0] sinr_exp;
  logic signed [   WExpW-1:0] c_exp;
  logic        [GainExpW-1:0] c_exp_low_q11;
  logic        [GainExpW-1:0] c_exp_high_q11;
  logic                       c_over_low_q11;
  logic                       c_over_high_q11;
  logic                       c_under_low_q11;
  logic                       c_under_high_q11;

  assign sinr_exp = $signed(
      rest_exp_q[11]
  ) - $signed(
      mse_exp_q[11]
  ) + WExpW'(10) + WExpW'(sinr_prod_q11[2*MantW-1]);
  assign c_exp = $signed(mse_exp_q[10]) - $signed(rest_exp_q[10]) + WExpW'(CExpBias);

  // Prepare both c exponents
  // The product of the c mantissas is formed only in the last stage, so its range tests are
  // made here for either position of its leading bit. An MSE of one or more forces the top
  // code and a zero MSE the bottom code through the same tests.
  always_ff @(posedge clk) begin
    c_exp_low_q11    <= GainExpW'(c_exp);
    c_exp_high_q11   <= GainExpW'(c_exp + WExpW'(1));
    c_over_low_q11   <= !zero_q[10] && (big_q[10] || c_exp > WExpW'(CExpMax));
    c_over_high_q11  <= !zero_q[10] && (big_q[10] || c_exp >= WExpW'(CExpMax));
    c_under_low_q11  <= zero_q[10] || c_exp <= 0;
    c_under_high_q11 <= zero_q[10] || c_exp < 0;
  end

  // Encode the SINR
  always_comb begin
    if (big_q[11]) begin
      sinr_q11_o = '0;
    end else if (zero_q[11] || sinr_exp > WExpW'(CodeExpMax)) begin
      sinr_q11_o = SinrW'(CodeMax);
    end else if (sinr_exp <= 0) begin
      sinr_q11_o = '0;
    end else if (sinr_prod_q11[2*MantW-1]) begin
      sinr_q11_o = {SinrExpW'(sinr_exp), sinr_prod_q11[2*MantW-2-:SinrFracW]};
    end else begin
      sinr_q11_o = {SinrExpW'(sinr_exp), sinr_prod_q11[2*MantW-3-:SinrFracW]};
    end
  end

  logic [  FactorW-1:0] recip_top;
  logic [2*FactorW-1:0] c_prod;
  logic                 c_high;

  // Multiply the tops of the MSE and of 1/(1 - MSE)
  // The reciprocal of a normalized input is never below 2^15, so no floor is applied to it.
  assign recip_top = rest_recip_q11[MantW-1-:FactorW];
  assign c_prod = mse_top_q[11] * recip_top;
  assign c_high = c_prod[2*FactorW-1];

  // Encode c
  always_comb begin
    c_sat_q11_o = 1'b0;
    if (c_high ? c_over_high_q11 : c_over_low_q11) begin
      c_code_q11_o = GainCodeW'(CCodeMax);
      c_sat_q11_o  = 1'b1;
    end else if (c_high ? c_under_high_q11 : c_under_low_q11) begin
      c_code_q11_o = GainCodeW'(CCodeMin);
    end else if (c_high) begin
      c_code_q11_o = {c_exp_high_q11, c_prod[2*FactorW-2-:GainFracW]};
    end else begin
      c_code_q11_o = {c_exp_low_q11, c_prod[2*FactorW-3-:GainFracW]};
    end
  end

  // Sink truncated bits
  logic unused_truncated;

  assign unused_truncated = ^{
      rest_norm[FracW-MantW:0],
      rest_recip_q11[MantW-FactorW-1:0],
      c_prod[2*FactorW-GainFracW-3:0]
  };

endmodule
