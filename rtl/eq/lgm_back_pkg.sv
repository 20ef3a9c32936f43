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

  // Tone field widths
  localparam int unsigned ReasonW = $bits(reason_e);
  localparam int unsigned StreamCountW = $clog2(MaxStreams + 1);
  localparam int unsigned BitsW = $clog2(MaxBits + 1);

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
    logic [ReasonW-1:0]               reason;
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

endpackage
