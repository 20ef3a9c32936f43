// Weight product lane
module lgm_wgen_lane
  import lgm_pkg::*;
  import lgm_wgen_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned PART        = 0
) (
    input  logic                     clk,
    input  cplx24_t [MaxStreams-1:0] r_q1_i,
    input  cplx16_t [MaxStreams-1:0] h_q1_i,
    output logic    [     GSumW-1:0] sum_q6_o
);

  // Partial product widths
  localparam int unsigned HiW = InvW - RSplitW;
  localparam int unsigned PartHiW = HiW + SampleW;
  localparam int unsigned PartLoW = RSplitW + 1 + SampleW;
  localparam int unsigned MergeW = PartHiW + 4;

  // Check configuration
  if (PART > 1) begin : g_bad_part
    $error("lgm_wgen_lane: PART must be 0 (real) or 1 (imaginary)");
  end
  if (MergeW > 32 || PartLoW + 3 > 32) begin : g_bad_add_width
    $error("lgm_wgen_lane: an add of the weight sums is wider than 32 bits");
  end
  if (GSumW > MergeW + RSplitW) begin : g_bad_sum_width
    $error("lgm_wgen_lane: GSumW exceeds the merged sum");
  end

  logic [MaxStreams-1:0][1:0][PartHiW-1:0] hi_q2;
  logic [MaxStreams-1:0][1:0][PartLoW-1:0] lo_q2;

  // Multiply both halves of R
  for (genvar l = 0; l < MaxStreams; l++) begin : g_term
    if (l < NUM_STREAMS) begin : g_built
      logic signed [InvW-1:0] r_term0;
      logic signed [InvW-1:0] r_term1;
      logic signed [SampleW-1:0] h_term0;
      logic signed [SampleW-1:0] h_term1;
      logic [1:0][PartHiW-1:0] term_hi_q2;
      logic [1:0][PartLoW-1:0] term_lo_q2;

      assign r_term0 = (PART == 0) ? r_q1_i[l].i : r_q1_i[l].q;
      assign r_term1 = (PART == 0) ? r_q1_i[l].q : r_q1_i[l].i;
      assign h_term0 = h_q1_i[l].i;
      assign h_term1 = h_q1_i[l].q;

      always_ff @(posedge clk) begin
        term_hi_q2[0] <= PartHiW'($signed(r_term0[InvW-1:RSplitW]) * h_term0);
        term_hi_q2[1] <= PartHiW'($signed(r_term1[InvW-1:RSplitW]) * h_term1);
        term_lo_q2[0] <= PartLoW'($signed({1'b0, r_term0[RSplitW-1:0]}) * h_term0);
        term_lo_q2[1] <= PartLoW'($signed({1'b0, r_term1[RSplitW-1:0]}) * h_term1);
      end

      assign hi_q2[l] = term_hi_q2;
      assign lo_q2[l] = term_lo_q2;
    end else begin : g_zero
      logic unused_entry;

      assign unused_entry = ^{r_q1_i[l], h_q1_i[l]};
      assign hi_q2[l] = '0;
      assign lo_q2[l] = '0;
    end
  end

  logic [MaxStreams-1:0][PartHiW:0] hi_q3;
  logic [MaxStreams-1:0][PartLoW:0] lo_q3;

  // Combine the two terms
  always_ff @(posedge clk) begin
    for (int l = 0; l < MaxStreams; l++) begin
      if (PART == 0) begin
        hi_q3[l] <= (PartHiW + 1)'($signed(hi_q2[l][0])) + (PartHiW + 1)'($signed(hi_q2[l][1]));
        lo_q3[l] <= (PartLoW + 1)'($signed(lo_q2[l][0])) + (PartLoW + 1)'($signed(lo_q2[l][1]));
      end else begin
        hi_q3[l] <= (PartHiW + 1)'($signed(hi_q2[l][0])) - (PartHiW + 1)'($signed(hi_q2[l][1]));
        lo_q3[l] <= (PartLoW + 1)'($signed(lo_q2[l][0])) - (PartLoW + 1)'($signed(lo_q2[l][1]));
      end
    end
  end

  logic [1:0][PartHiW+1:0] hi_q4;
  logic [1:0][PartLoW+1:0] lo_q4;
  logic [PartHiW+2:0] hi_q5;
  logic [PartLoW+2:0] lo_q5;
  logic [MergeW-1:0] merged;

  // Sum over the streams
  always_ff @(posedge clk) begin
    for (int m = 0; m < 2; m++) begin
      hi_q4[m] <= (PartHiW + 2)'($signed(hi_q3[2*m])) + (PartHiW + 2)'($signed(hi_q3[2*m+1]));
      lo_q4[m] <= (PartLoW + 2)'($signed(lo_q3[2*m])) + (PartLoW + 2)'($signed(lo_q3[2*m+1]));
    end
    hi_q5 <= (PartHiW + 3)'($signed(hi_q4[0])) + (PartHiW + 3)'($signed(hi_q4[1]));
    lo_q5 <= (PartLoW + 3)'($signed(lo_q4[0])) + (PartLoW + 3)'($signed(lo_q4[1]));
  end

  // Merge the low carries
  assign merged = MergeW'($signed(hi_q5)) + MergeW'($signed(lo_q5) >>> RSplitW);

  always_ff @(posedge clk) begin
    sum_q6_o <= GSumW'({merged, lo_q5[RSplitW-1:0]});
  end

  // The bits above the sum width are copies of its sign.
  logic unused_merged;

  assign unused_merged = ^merged[MergeW-1:GSumW-RSplitW];

endmodule
