// Weight generator constants
package lgm_wgen_pkg;

  // Cycles from gram_inv_valid_o to inv_wgen_valid_o, checked in lgm_inv4
  localparam int unsigned InvLatency = 62;

  // Q delay from gram_wgen_valid_o to the join with R
  localparam int unsigned QDelay = lgm_front_pkg::GramLatency - lgm_front_pkg::GramQLatency
      + InvLatency;
  localparam int unsigned QDelayBudget = 256;

  // Cycles from inv_wgen_valid_i to wgen_wbuf_wr_valid_o
  localparam int unsigned WgenLatency = 12;

  // Widths of the weight path
  localparam int unsigned RSplitW = lgm_pkg::InvW / 2;
  localparam int unsigned GSumW = lgm_pkg::InvW + lgm_pkg::SampleW + 3;
  localparam int unsigned SignCountW = 6;
  localparam int unsigned WExpW = 11;

endpackage
