// Weight generator constants
package lgm_wgen_pkg;

  // Inverse latency
  localparam int unsigned InvLatency = 62;

  // Q delay to the join
  localparam int unsigned QDelay = lgm_front_pkg::GramLatency - lgm_front_pkg::GramQLatency
      + InvLatency;
  localparam int unsigned QDelayBudget = 256;

  // Weight generator latency
  localparam int unsigned WgenLatency = 12;

  // Weight path widths
  localparam int unsigned RSplitW = lgm_pkg::InvW / 2;
  localparam int unsigned GSumW = lgm_pkg::InvW + lgm_pkg::SampleW + 3;
  localparam int unsigned SignCountW = 6;
  localparam int unsigned WExpW = 11;

  // Row shift of a stream
  localparam int unsigned RowShiftW = 4;
  localparam int unsigned RowShiftMax = 9;

endpackage
