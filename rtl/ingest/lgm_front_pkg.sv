// Preprocessing front-end types
package lgm_front_pkg;
  import lgm_pkg::*;

  // Front-end pipeline depths in cycles
  localparam int unsigned IngestSetupLatency = 8;
  localparam int unsigned IngestTapLatency = 2;
  localparam int unsigned IngestToneLatency = 5;
  localparam int unsigned IngestBgLatency = WbufRdLat + 1;
  localparam int unsigned GramQLatency = 6;
  localparam int unsigned GramLatency = 16;

  // Gram entry widths
  localparam int unsigned GramPairs = 6;
  localparam int unsigned GramSumW = 2 * SampleW + 1 + $clog2(MaxChains);
  localparam int unsigned GramDiagW = 42;

  // Tone into the Gram unit
  typedef struct packed {
    tone_hdr_t                  hdr;
    logic signed [ToneExpW-1:0] tone_exp;
    logic [NoiseLinW-1:0]       s_ref;
    hmat_t                      h;
  } ingest_gram_t;

  // Off-diagonal chain sums, zero for pairs that are not built
  typedef struct packed {
    logic [GramPairs-1:0][GramSumW-1:0] re;
    logic [GramPairs-1:0][GramSumW-1:0] im;
  } gram_off_t;

  // Loaded diagonals P and P0, unused streams replaced
  typedef struct packed {
    logic [MaxStreams-1:0][GramDiagW-1:0] p;
    logic [MaxStreams-1:0][GramDiagW-1:0] p0;
  } gram_diag_t;

  // Linear noise variance
  function automatic logic [NoiseLinW-1:0] noise_lin(input noise_var_t noise);
    return NoiseLinW'(noise.mantissa) << (6'd30 - {1'b0, noise.exponent, 1'b0});
  endfunction

endpackage
