// Detector residual checker
module lgm_track_residual_checker (
    input logic               clk,
    input logic               rst_ni,
    input logic        [ 9:0] stage_valid_i,
    input logic        [27:0] ref_cut_v1,
    input logic        [27:0] new_cut_v1,
    input logic signed [28:0] corr_re_cut_v1,
    input logic signed [28:0] corr_im_cut_v1,
    input logic signed [31:0] residual_hi_v6,
    input logic        [27:0] residual_lo_v6
);

  localparam int ResidualLowest = -6;
  localparam int ResidualCeiling = 1 << 28;

  logic unchanged_v1;

  assign unchanged_v1 = ref_cut_v1 == new_cut_v1 && corr_re_cut_v1 == $signed(
      {1'b0, ref_cut_v1}
  ) && corr_im_cut_v1 == '0;

  // Bound the residual
  // The floor cut lowers D by less than 3 * 2^29 from its exact value, which is never negative.
  assert property (@(posedge clk) disable iff (!rst_ni) stage_valid_i[5]
      |-> residual_hi_v6 >= ResidualLowest && residual_hi_v6 < ResidualCeiling)
  else
    $error(
        "lgm_track_residual_checker: residual %0d * 2^28 + %0d out of range",
        residual_hi_v6,
        residual_lo_v6
    );

  // Leave no residual for an unchanged channel
  assert property (@(posedge clk) disable iff (!rst_ni) stage_valid_i[0] && unchanged_v1
      |-> ##5 residual_hi_v6 == '0 && residual_lo_v6 == '0)
  else $error("lgm_track_residual_checker: residual of an unchanged channel");

endmodule
