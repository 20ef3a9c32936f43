// Detector cell test checker
module lgm_track_cells_checker
  import lgm_track_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input logic                                         clk,
    input logic                                         rst_ni,
    input logic                                         cut_valid_i,
    input logic        [$clog2(AccW)-1:0]               cut_v2,
    input logic signed [        AccW-1:0]               corr_re_i,
    input logic signed [        AccW-1:0]               corr_im_i,
    input logic signed [        AccW-1:0]               ref_energy_i,
    input cell_sum_t   [ NUM_STREAMS-1:0][NumBands-1:0] cell_sums_i
);

  localparam logic signed [AccW-1:0] CutLimit = AccW'(1) << (ManW - 1);

  // Test one value under a cut
  function automatic logic fits(input logic signed [AccW-1:0] value, input int cut);
    logic signed [AccW-1:0] shifted;
    shifted = value >>> cut;
    return shifted >= -CutLimit && shifted < CutLimit;
  endfunction

  // Test every sum under a cut
  function automatic logic all_fit(input int cut);
    logic result;
    result = fits(corr_re_i, cut) && fits(corr_im_i, cut) && fits(ref_energy_i, cut);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int b = 0; b < NumBands; b++) begin
        result = result && fits(AccW'(cell_sums_i[s][b].corr_re), cut) &&
            fits(AccW'(cell_sums_i[s][b].corr_im), cut);
      end
    end
    return result;
  endfunction

  // Cut every sum to 18 signed bits, by the least shift that does so
  assert property (@(posedge clk) disable iff (!rst_ni) cut_valid_i |-> all_fit(
      int'(cut_v2)
  ) && (cut_v2 == '0 || !all_fit(
      int'(cut_v2) - 1
  )))
  else $error("lgm_track_cells_checker: cut %0d is not the least that fits every sum", cut_v2);

endmodule
