// Equalizer back-end types
package lgm_back_pkg;
  import lgm_pkg::*;

  // Unbiased symbol estimate, Q12 in unit-energy constellation units
  localparam int unsigned XhatW = 16;
  localparam int unsigned XhatFracW = 12;

  // Pipeline depths
  localparam int unsigned EqLatency = 19;
  localparam int unsigned EqReadStage = 4;
  localparam int unsigned DemapLatency = 9;
  localparam int unsigned DemapMetricStage = 7;

  typedef struct packed {
    logic signed [XhatW-1:0] q;
    logic signed [XhatW-1:0] i;
  } xhat_t;

  // Equalized tone from the equalizer into the demapper
  typedef struct packed {
    logic                             last;
    logic                             sinr_first;
    logic                             ru_last;
    logic                             pkt_last_ru;
    logic [ReasonCodeW-1:0]           reason;
    logic [CtxW-1:0]                  ctx;
    logic [RuW-1:0]                   ru;
    logic [StreamCountW-1:0]          nstreams;
    logic [BitsW-1:0]                 bits_m1;
    logic [TagW-1:0]                  tag;
    logic [SymbolW-1:0]               symbol;
    logic [ToneW-1:0]                 tone;
    logic [MaxStreams-1:0][SinrW-1:0] sinr;
    xhat_t [MaxStreams-1:0]           x_hat;
  } eq_demap_t;

  // Demapper metric and scale mantissa widths
  localparam int unsigned DemapMetricW = 22;
  localparam int unsigned DemapMantW = 12;

  // Demapper axes and constellation constant widths
  localparam int unsigned NumAxes = 2;
  localparam int unsigned AxisBits = MaxBits / NumAxes;
  localparam int unsigned AxisBitsW = $clog2(AxisBits + 1);
  localparam int unsigned InvSpacingW = 18;
  localparam int unsigned EnergyMantW = 16;
  localparam int unsigned EnergyShiftW = 4;
  localparam int unsigned ScaleShiftW = 8;

  // LLR scale ceiling of ill-conditioned tones, 2^6 in SINR times LLR_SCALE / 256
  localparam int unsigned LlrCeilingExp = 6;

  // LLR scale ceiling exponent of every tone, entry n - 1 for n bits per symbol
  localparam int unsigned CeilingExpW = 5;
  localparam logic [CeilingExpW-1:0] LlrCeilingTable[MaxBits] = '{
      5'd8,
      5'd9,
      5'd10,
      5'd11,
      5'd12,
      5'd13,
      5'd13,
      5'd14,
      5'd15,
      5'd15,
      5'd16,
      5'd16
  };

  // LLR TUSER fields
  typedef struct packed {
    logic [ToneW-1:0]       tone;
    logic [SymbolW-1:0]     symbol;
    logic [TagW-1:0]        tag;
    logic [BitsW-1:0]       bits;
    logic [ReasonCodeW-1:0] reason;
    logic [MaxStreams-1:0]  mask;
    logic [RuW-1:0]         ru;
  } llr_user_t;

endpackage
