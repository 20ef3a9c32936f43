// Equalizer back-end types
package lgm_back_pkg;
  import lgm_pkg::*;

  // Equalized tone from the equalizer into the demapper
  typedef struct packed {
    eq_job_t job;
  } eq_demap_t;

endpackage
