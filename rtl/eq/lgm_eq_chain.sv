// Equalizer chain lane
module lgm_eq_chain
  import lgm_pkg::*;
  import lgm_eq_pkg::*;
(
    input  logic                        clk,
    input  logic       [WhiteStage-1:0] stage_valid_i,
    input  cplx16_t                     y_i,
    input  chain_val_t                  rot_re_q3_i,
    input  chain_val_t                  rot_im_q3_i,
    input  logic       [    ScaleW-1:0] scale_i,
    input  logic                        chain_mask_i,
    output chain_val_t                  white_re_q8_o,
    output chain_val_t                  white_im_q8_o,
    output logic       [ChainClipW-1:0] clip_o
);

  // Round half up and clip to the chain width
  // Adding the last dropped bit to the shifted value keeps the add at RoundW bits.
  function automatic chain_val_t round_clip_chain(input logic signed [ChainProdW-1:0] value,
                                                  input int unsigned shift, output logic clipped);
    logic signed [RoundW-1:0] rounded;
    rounded = RoundW'(value >>> shift) + RoundW'($signed({1'b0, value[shift-1]}));
    return clip_chain(rounded, clipped);
  endfunction

  cplx16_t     [    RotStage:1] y_q;
  logic        [    ScaleW-1:0] scale_q6;
  logic signed [ChainProdW-1:0] chain_prod_re_q5;
  logic signed [ChainProdW-1:0] chain_prod_im_q5;
  chain_val_t                   rotated_re;
  chain_val_t                   rotated_im;
  chain_val_t                   rotated_re_q6;
  chain_val_t                   rotated_im_q6;
  logic signed [ScaleProdW-1:0] white_prod_re_q7;
  logic signed [ScaleProdW-1:0] white_prod_im_q7;
  chain_val_t                   white_re;
  chain_val_t                   white_im;
  chain_clip_t                  clip;

  // Delay the sample to meet the rotation factor
  always_ff @(posedge clk) begin
    if (stage_valid_i[0]) y_q[1] <= y_i;
  end

  for (genvar s = 2; s <= RotStage; s++) begin : g_y_delay
    always_ff @(posedge clk) begin
      if (stage_valid_i[s-1]) y_q[s] <= y_q[s-1];
    end
  end

  lgm_cmul #(
      .AW    (SampleW),
      .BW    (RotW),
      .STAGES(MulStages),
      .CONJ_B(1'b0)
  ) u_chain_mul (
      .clk   (clk),
      .a_re_i(y_q[RotStage].i),
      .a_im_i(y_q[RotStage].q),
      .b_re_i(rot_re_q3_i),
      .b_im_i(rot_im_q3_i),
      .p_re_o(chain_prod_re_q5),
      .p_im_o(chain_prod_im_q5)
  );

  // Round the rotated sample, zero a masked chain
  always_comb begin
    logic [1:0] clipped;
    rotated_re  = round_clip_chain(chain_prod_re_q5, ChainCut, clipped[0]);
    rotated_im  = round_clip_chain(chain_prod_im_q5, ChainCut, clipped[1]);
    clip.rotate = (stage_valid_i[ChainStage-1] && chain_mask_i) ? clipped : 2'b00;
    if (!chain_mask_i) begin
      rotated_re = '0;
      rotated_im = '0;
    end
  end

  // Register the chain sample and its scale
  always_ff @(posedge clk) begin
    if (stage_valid_i[ChainStage-1]) begin
      rotated_re_q6 <= rotated_re;
      rotated_im_q6 <= rotated_im;
      scale_q6      <= scale_i;
    end
  end

  // Multiply by the whitening scale
  always_ff @(posedge clk) begin
    if (stage_valid_i[ChainStage]) begin
      white_prod_re_q7 <= rotated_re_q6 * $signed({1'b0, scale_q6});
      white_prod_im_q7 <= rotated_im_q6 * $signed({1'b0, scale_q6});
    end
  end

  // Round the whitened sample
  always_comb begin
    logic [1:0] clipped;
    white_re   = round_clip_chain(white_prod_re_q7, ChainCut, clipped[0]);
    white_im   = round_clip_chain(white_prod_im_q7, ChainCut, clipped[1]);
    clip.white = stage_valid_i[WhiteStage-1] ? clipped : 2'b00;
  end

  assign clip_o = clip;

  always_ff @(posedge clk) begin
    if (stage_valid_i[WhiteStage-1]) begin
      white_re_q8_o <= white_re;
      white_im_q8_o <= white_im;
    end
  end

  // Tie off the stage valids of the multiply, which runs on every cycle
  logic unused_valid;
  assign unused_valid = ^stage_valid_i[ChainStage-2:RotStage];

endmodule
