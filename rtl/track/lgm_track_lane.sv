// Detector lane products
module lgm_track_lane
  import lgm_pkg::*;
  import lgm_track_pkg::NumSums;
  import lgm_track_pkg::SumCorrRe;
  import lgm_track_pkg::SumCorrIm;
  import lgm_track_pkg::SumRefEnergy;
  import lgm_track_pkg::SumNewEnergy;
  import lgm_track_pkg::TermLoW;
  import lgm_track_pkg::ColumnLoW;
  import lgm_track_pkg::ColumnHiW;
  import lgm_track_pkg::LaneMulLatency;
  import lgm_track_pkg::column_sum_t;
#(
    parameter int unsigned NUM_CHAINS  = 8,
    parameter int unsigned NUM_STREAMS = 4
) (
    input  logic                                                      clk,
    input  logic        [NUM_CHAINS*NUM_STREAMS-1:0][  2*SampleW-1:0] ref_lane_new_q3_i,
    input  logic        [NUM_CHAINS*NUM_STREAMS-1:0][  2*SampleW-1:0] ref_lane_ref_q3_i,
    output column_sum_t [               NumSums-1:0][NUM_STREAMS-1:0] lane_total_columns_o
);

  // Widths and stages
  localparam int unsigned NumLanes = NUM_CHAINS * NUM_STREAMS;
  localparam int unsigned ProdW = 2 * SampleW + 1;
  localparam int unsigned ChainTreeLat = $clog2(MaxChains);
  localparam int unsigned BuiltChainLat = $clog2(NUM_CHAINS);
  localparam int unsigned TermHiW = ProdW - TermLoW;

  // Check configuration
  if (NUM_CHAINS < 1 || NUM_CHAINS > MaxChains || NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams)
  begin : gen_bad_size
    $error("lgm_track_lane: NUM_CHAINS or NUM_STREAMS out of range");
  end
  if (ColumnLoW != TermLoW + 1 + ChainTreeLat || ColumnHiW != TermHiW + ChainTreeLat)
  begin : gen_bad_tree
    $error("lgm_track_lane: the chain tree does not match the column widths");
  end
  if (LaneMulLatency != 2) begin : gen_bad_latency
    $error("lgm_track_lane: the squares assume a two-stage multiply");
  end

  logic [NumSums-1:0][NumLanes*ProdW-1:0] tree_in;

  // Per-entry products
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    cplx16_t new_entry;
    cplx16_t ref_entry;
    logic signed [ProdW-1:0] corr_re;
    logic signed [ProdW-1:0] corr_im;
    logic signed [2*SampleW-1:0] ref_sq_re_q4;
    logic signed [2*SampleW-1:0] ref_sq_im_q4;
    logic signed [2*SampleW-1:0] new_sq_re_q4;
    logic signed [2*SampleW-1:0] new_sq_im_q4;
    logic signed [ProdW-1:0] ref_energy_q5;
    logic signed [ProdW-1:0] new_energy_q5;

    assign new_entry = ref_lane_new_q3_i[lane];
    assign ref_entry = ref_lane_ref_q3_i[lane];

    // Correlate the samples
    lgm_cmul #(
        .AW    (SampleW),
        .BW    (SampleW),
        .STAGES(LaneMulLatency),
        .CONJ_B(1'b1)
    ) u_corr_mul (
        .clk   (clk),
        .a_re_i(new_entry.i),
        .a_im_i(new_entry.q),
        .b_re_i(ref_entry.i),
        .b_im_i(ref_entry.q),
        .p_re_o(corr_re),
        .p_im_o(corr_im)
    );

    // Square both samples
    always_ff @(posedge clk) begin
      ref_sq_re_q4 <= ref_entry.i * ref_entry.i;
      ref_sq_im_q4 <= ref_entry.q * ref_entry.q;
      new_sq_re_q4 <= new_entry.i * new_entry.i;
      new_sq_im_q4 <= new_entry.q * new_entry.q;
    end

    // Add the squares
    always_ff @(posedge clk) begin
      ref_energy_q5 <= ProdW'(ref_sq_re_q4) + ProdW'(ref_sq_im_q4);
      new_energy_q5 <= ProdW'(new_sq_re_q4) + ProdW'(new_sq_im_q4);
    end

    assign tree_in[SumCorrRe][ProdW*lane+:ProdW] = corr_re;
    assign tree_in[SumCorrIm][ProdW*lane+:ProdW] = corr_im;
    assign tree_in[SumRefEnergy][ProdW*lane+:ProdW] = ref_energy_q5;
    assign tree_in[SumNewEnergy][ProdW*lane+:ProdW] = new_energy_q5;
  end

  // Sum each column over the chains
  // The low and high halves go through separate trees to keep every add within 28 bits.
  for (genvar q = 0; q < NumSums; q++) begin : gen_sum
    for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_stream
      logic        [NUM_CHAINS*(TermLoW+1)-1:0] terms_lo;
      logic        [    NUM_CHAINS*TermHiW-1:0] terms_hi;
      logic signed [             ColumnLoW-1:0] chain_lo;
      logic signed [             ColumnHiW-1:0] chain_hi;

      for (genvar r = 0; r < NUM_CHAINS; r++) begin : gen_split
        localparam int unsigned Lane = r * NUM_STREAMS + s;

        assign terms_lo[(TermLoW+1)*r+:TermLoW+1] = {1'b0, tree_in[q][ProdW*Lane+:TermLoW]};
        assign terms_hi[TermHiW*r+:TermHiW] = tree_in[q][ProdW*Lane+TermLoW+:TermHiW];
      end

      lgm_add_tree #(
          .N (NUM_CHAINS),
          .IW(TermLoW + 1),
          .OW(ColumnLoW)
      ) u_chain_lo (
          .clk  (clk),
          .in_i (terms_lo),
          .sum_o(chain_lo)
      );

      lgm_add_tree #(
          .N (NUM_CHAINS),
          .IW(TermHiW),
          .OW(ColumnHiW)
      ) u_chain_hi (
          .clk  (clk),
          .in_i (terms_hi),
          .sum_o(chain_hi)
      );

      // Pad a shorter chain tree
      if (BuiltChainLat < ChainTreeLat) begin : gen_pad
        localparam int unsigned PadLat = ChainTreeLat - BuiltChainLat;

        logic [PadLat-1:0][ColumnLoW-1:0] pad_lo_q;
        logic [PadLat-1:0][ColumnHiW-1:0] pad_hi_q;

        always_ff @(posedge clk) begin
          pad_lo_q[0] <= chain_lo;
          pad_hi_q[0] <= chain_hi;
          for (int d = 1; d < PadLat; d++) begin
            pad_lo_q[d] <= pad_lo_q[d-1];
            pad_hi_q[d] <= pad_hi_q[d-1];
          end
        end

        assign lane_total_columns_o[q][s] = '{hi: pad_hi_q[PadLat-1], lo: pad_lo_q[PadLat-1]};
      end else begin : gen_no_pad
        assign lane_total_columns_o[q][s] = '{hi: chain_hi, lo: chain_lo};
      end
    end
  end

endmodule
