// Equalizer widths and stages
package lgm_eq_pkg;
  import lgm_pkg::*;

  // Datapath widths
  localparam int unsigned RotW = 18;
  localparam int unsigned RotProdW = 2 * SampleW;
  localparam int unsigned RotSumW = RotProdW + 1;
  localparam int unsigned RotCut = 14;
  localparam int unsigned ChainW = 18;
  localparam int unsigned ChainProdW = SampleW + RotW + 1;
  localparam int unsigned RoundW = ChainProdW - 13;
  localparam int unsigned ChainCut = 15;
  localparam int unsigned ScaleProdW = ChainW + ScaleW + 1;
  localparam int unsigned WeightReadW = WeightW + 1;
  localparam int unsigned MacProdW = WeightReadW + ChainW + 1;
  localparam int unsigned TermW = 32;
  localparam int unsigned AccW = TermW + 3;
  localparam int unsigned TermLoW = TermW / 2;
  localparam int unsigned TermHiW = TermW - TermLoW;
  localparam int unsigned TreeLevels = $clog2(MaxChains);
  localparam int unsigned SumLoW = TermLoW + 1 + TreeLevels;
  localparam int unsigned SumHiW = TermHiW + TreeLevels;
  localparam int unsigned AccLoW = 17;
  localparam int unsigned AccHiW = AccW - AccLoW;

  // Unbiasing factor M = (1 + c) * 2^(GainFactorFracW - t), with c = m_c * 2^(e_c - 24)
  localparam int unsigned GainCodeBias = 17;
  localparam int unsigned GainFactorFracW = 16;
  localparam int unsigned GainFactorW = GainFactorFracW + 1;
  localparam int unsigned GainTopExp = GainCodeBias - 1;
  localparam int unsigned GainTopW = GainExpW - 1;
  localparam int unsigned GainLiftW = GainFracW + GainTopExp;
  localparam int unsigned GainCut = GainCodeBias + GainFracW - GainFactorFracW;
  localparam int unsigned GainLoProdW = AccLoW + GainFactorW;
  localparam int unsigned GainHiProdW = AccHiW + GainFactorW;
  localparam int unsigned GainProdW = AccW + GainFactorW;
  localparam int unsigned XhatClipW = lgm_back_pkg::XhatW + 2;
  localparam int unsigned ScaledW = GainProdW + XhatClipW;
  localparam int unsigned ShiftW = $clog2(ScaledW + 1);

  // Pipeline stages
  localparam int unsigned MulStages = 2;
  localparam int unsigned LastStage = lgm_back_pkg::EqLatency;
  localparam int unsigned RotStage = 3;
  localparam int unsigned ChainStage = RotStage + MulStages + 1;
  localparam int unsigned WhiteStage = ChainStage + 2;
  localparam int unsigned MacStage = WhiteStage + MulStages;
  localparam int unsigned SumStage = MacStage + TreeLevels + 1;
  localparam int unsigned GainStage = SumStage + 1;
  localparam int unsigned ProductStage = GainStage + 1;
  localparam int unsigned ScaleStage = ProductStage + 1;
  localparam int unsigned RoundStage = ScaleStage + 1;

  // Exponent offset of the combined scaling, x = acc * M * 2^(E + t - delta - ScaleOffset)
  localparam int ScaleOffset = 16 + GainFactorFracW;

  typedef logic signed [ChainW-1:0] chain_val_t;

  // Scaling of one stream, taken from its gain field
  typedef struct packed {
    logic [GainShiftW-1:0]  row_shift;
    logic [GainTopW-1:0]    exponent;
    logic [GainFactorW-1:0] factor;
  } gain_scale_t;

  // Clip flags, real part in bit 0 of each pair
  typedef struct packed {
    logic [1:0] white;
    logic [1:0] rotate;
  } chain_clip_t;

  typedef struct packed {
    logic [1:0] xhat;
    logic [1:0] scale;
  } stream_clip_t;

  localparam int unsigned ChainClipW = $bits(chain_clip_t);
  localparam int unsigned StreamClipW = $bits(stream_clip_t);

  // Clip a rounded value to the chain width
  function automatic chain_val_t clip_chain(input logic signed [RoundW-1:0] rounded,
                                            output logic clipped);
    chain_val_t result;
    clipped = 1'b1;
    if (rounded > RoundW'(2 ** (ChainW - 1) - 1)) begin
      result = chain_val_t'(2 ** (ChainW - 1) - 1);
    end else if (rounded < -RoundW'(2 ** (ChainW - 1))) begin
      result = chain_val_t'(-(2 ** (ChainW - 1)));
    end else begin
      result  = rounded[ChainW-1:0];
      clipped = 1'b0;
    end
    return result;
  endfunction

endpackage
