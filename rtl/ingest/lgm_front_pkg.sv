// Preprocessing front-end types
package lgm_front_pkg;
  import lgm_pkg::*;

  // Whitened, normalized tone from ingest into the Gram unit
  typedef struct packed {
    tone_hdr_t                  hdr;
    logic signed [ToneExpW-1:0] tone_exp;
    logic [NoiseLinW-1:0]       s_ref;
    hmat_t                      h;
  } ingest_gram_t;

endpackage
