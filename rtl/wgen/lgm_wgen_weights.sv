// Weight product and quantization
module lgm_wgen_weights
  import lgm_pkg::*;
  import lgm_wgen_pkg::*;
(
    input  logic                                        clk,
    input  cplx24_t     [          MaxStreams-1:0][3:0] r_q1_i,
    input  cplx16_t     [           MaxChains-1:0][3:0] h_q1_i,
    input  logic signed [               WExpW-1:0]      exp_base_q1_i,
    output cplxw_t      [MaxStreams*MaxChains-1:0]      w_q9_o,
    output logic signed [                ExpW-1:0]      exponent_q9_o,
    output logic                                        exp_sat_q9_o
);

  localparam int unsigned NumParts = 2 * MaxStreams * MaxChains;
  localparam int unsigned ShiftW = WeightW + 1;
  localparam int signed WeightMax = 2 ** (WeightW - 1) - 1;
  localparam int signed ExpMax = 2 ** (ExpW - 1) - 1;
  localparam int signed ExpMin = -(2 ** (ExpW - 1));

  // Bring the sign count to exactly 14 significant bits for the largest part
  localparam int signed ScaleBase = GSumW - WeightW;
  localparam int unsigned ShiftAmountW = SignCountW + 1;

  logic [NumParts-1:0][GSumW-1:0] sum_q6;

  // Form the weights of every stream and chain
  for (genvar k = 0; k < MaxStreams; k++) begin : g_stream
    for (genvar r = 0; r < MaxChains; r++) begin : g_chain
      logic [4*GProdW-1:0] prod_re_q4;
      logic [4*GProdW-1:0] prod_im_q4;

      for (genvar l = 0; l < 4; l++) begin : g_term
        logic signed [GProdW-1:0] p_re;
        logic signed [GProdW-1:0] p_im;

        lgm_cmul #(
            .AW    (InvW),
            .BW    (SampleW),
            .STAGES(3),
            .CONJ_B(1'b1)
        ) u_cmul (
            .clk   (clk),
            .en_i  (1'b1),
            .a_re_i(r_q1_i[k][l].i),
            .a_im_i(r_q1_i[k][l].q),
            .b_re_i(h_q1_i[r][l].i),
            .b_im_i(h_q1_i[r][l].q),
            .p_re_o(p_re),
            .p_im_o(p_im)
        );

        assign prod_re_q4[GProdW*l+:GProdW] = p_re;
        assign prod_im_q4[GProdW*l+:GProdW] = p_im;
      end

      // Sum the four terms
      lgm_add_tree #(
          .N (4),
          .IW(GProdW)
      ) u_tree_re (
          .clk  (clk),
          .en_i (1'b1),
          .in_i (prod_re_q4),
          .sum_o(sum_q6[2*(MaxChains*k+r)])
      );

      lgm_add_tree #(
          .N (4),
          .IW(GProdW)
      ) u_tree_im (
          .clk  (clk),
          .en_i (1'b1),
          .in_i (prod_im_q4),
          .sum_o(sum_q6[2*(MaxChains*k+r)+1])
      );
    end
  end

  logic [     GSumW-2:0]            differ;
  logic                             all_zero;
  logic [SignCountW-1:0]            sign_count;
  logic [  NumParts-1:0][GSumW-1:0] sum_q7;
  logic [SignCountW-1:0]            sign_count_q7;
  logic                             zero_q7;
  logic [           7:2][WExpW-1:0] exp_base_q;

  // Delay the exponent base to the scale stage
  always_ff @(posedge clk) begin
    exp_base_q[2] <= exp_base_q1_i;
    for (int s = 3; s <= 7; s++) exp_base_q[s] <= exp_base_q[s-1];
  end

  // Merge the bits that differ from each sign
  always_comb begin
    differ   = '0;
    all_zero = 1'b1;
    for (int n = 0; n < NumParts; n++) begin
      differ |= sum_q6[n][GSumW-2:0] ^ {(GSumW - 1) {sum_q6[n][GSumW-1]}};
      if (sum_q6[n] != '0) all_zero = 1'b0;
    end
  end

  // Count redundant sign bits of the largest part
  always_comb begin
    sign_count = SignCountW'(GSumW - 1);
    for (int b = 0; b < GSumW - 1; b++) begin
      if (differ[b]) sign_count = SignCountW'(GSumW - 2 - b);
    end
  end

  always_ff @(posedge clk) begin
    sum_q7        <= sum_q6;
    sign_count_q7 <= sign_count;
    zero_q7       <= all_zero;
  end

  logic signed [ShiftAmountW-1:0]             scale;
  logic        [    NumParts-1:0][ShiftW-1:0] shifted_q8;
  logic                                       round_q8;
  logic                                       zero_q8;
  logic signed [       WExpW-1:0]             exponent;

  assign scale    = ShiftAmountW'(ScaleBase) - $signed({1'b0, sign_count_q7});
  assign exponent = $signed(exp_base_q[7]) - WExpW'($signed({1'b0, sign_count_q7}));

  // Shift to 15 bits ahead of rounding, or left into place
  always_ff @(posedge clk) begin
    round_q8 <= (scale > 0);
    zero_q8  <= zero_q7;
    for (int n = 0; n < NumParts; n++) begin
      if (scale > 0) begin
        shifted_q8[n] <= ShiftW'($signed(sum_q7[n]) >>> (scale - 1));
      end else begin
        shifted_q8[n] <= ShiftW'($signed(sum_q7[n]) <<< (-scale));
      end
    end
  end

  logic signed [ExpW-1:0] exponent_q8;
  logic                   exp_sat_q8;

  // Clip the exponent
  always_ff @(posedge clk) begin
    exp_sat_q8 <= 1'b0;
    if (zero_q7) begin
      exponent_q8 <= '0;
    end else if (exponent > WExpW'(ExpMax)) begin
      exponent_q8 <= ExpW'(ExpMax);
      exp_sat_q8  <= 1'b1;
    end else if (exponent < WExpW'(ExpMin)) begin
      exponent_q8 <= ExpW'(ExpMin);
      exp_sat_q8  <= 1'b1;
    end else begin
      exponent_q8 <= ExpW'(exponent);
    end
  end

  always_ff @(posedge clk) begin
    exponent_q9_o <= exponent_q8;
    exp_sat_q9_o  <= exp_sat_q8;
  end

  // Round half up, a carry to 8192 stays at 8191
  always_ff @(posedge clk) begin
    for (int n = 0; n < NumParts; n++) begin
      logic signed [ShiftW:0] rounded;
      logic signed [WeightW-1:0] part;
      rounded = ($signed({shifted_q8[n][ShiftW-1], shifted_q8[n]}) + (ShiftW + 1)'(1)) >>> 1;
      if (zero_q8) part = '0;
      else if (!round_q8) part = WeightW'(shifted_q8[n]);
      else if (rounded > (ShiftW + 1)'(WeightMax)) part = WeightW'(WeightMax);
      else part = WeightW'(rounded);
      if (n % 2 == 0) w_q9_o[n/2].i <= part;
      else w_q9_o[n/2].q <= part;
    end
  end

endmodule
