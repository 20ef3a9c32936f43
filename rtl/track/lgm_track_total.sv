// Detector job and cell sums
module lgm_track_total
  import lgm_pkg::*;
  import lgm_track_pkg::NumBands;
  import lgm_track_pkg::BandW;
  import lgm_track_pkg::CellW;
  import lgm_track_pkg::cell_sum_t;
  import lgm_track_pkg::NumSums;
  import lgm_track_pkg::SumCorrRe;
  import lgm_track_pkg::SumCorrIm;
  import lgm_track_pkg::SumRefEnergy;
  import lgm_track_pkg::SumNewEnergy;
  import lgm_track_pkg::TermLoW;
  import lgm_track_pkg::ColumnLoW;
  import lgm_track_pkg::ColumnHiW;
  import lgm_track_pkg::LaneLatency;
  import lgm_track_pkg::column_sum_t;
  import lgm_track_pkg::track_ctrl_t;
#(
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned ACC_W       = 44
) (
    input  logic                                                clk,
    input  logic                                                rst_ni,
    input  logic                                                ref_total_soft_reset_i,
    input  track_ctrl_t                                         ref_total_ctrl_q3_i,
    input  column_sum_t [         NumSums-1:0][NUM_STREAMS-1:0] lane_total_columns_i,
    output logic                                                valid_o,
    output logic                                                ok_o,
    output logic        [            TagW-1:0]                  tag_o,
    output logic signed [           ACC_W-1:0]                  corr_re_o,
    output logic signed [           ACC_W-1:0]                  corr_im_o,
    output logic signed [           ACC_W-1:0]                  ref_energy_o,
    output logic signed [           ACC_W-1:0]                  new_energy_o,
    output cell_sum_t   [     NUM_STREAMS-1:0][   NumBands-1:0] cell_sums_o,
    output logic        [$clog2(RefSamples):0]                  active_samples_o
);

  // Widths and stages
  localparam int unsigned SampleIndexW = $clog2(RefSamples);
  localparam int unsigned SampleCountW = SampleIndexW + 1;
  localparam int unsigned ProdW = 2 * SampleW + 1;
  localparam int unsigned ChainTreeLat = $clog2(MaxChains);
  localparam int unsigned StreamTreeLat = $clog2(MaxStreams);
  localparam int unsigned TreeLat = ChainTreeLat + StreamTreeLat;
  localparam int unsigned BuiltStreamLat = $clog2(NUM_STREAMS);
  localparam int unsigned SumW = ProdW + TreeLat;
  localparam int unsigned AccW = SumW + SampleIndexW;
  localparam int unsigned TreeLoW = ColumnLoW + StreamTreeLat;
  localparam int unsigned TreeHiW = ColumnHiW + StreamTreeLat;
  localparam int unsigned AccLoW = TreeLoW + SampleIndexW;
  localparam int unsigned AccHiW = AccW - TermLoW;
  localparam int unsigned BandSampleW = $clog2(RefSamples / NumBands);
  localparam int unsigned CellLoW = ColumnLoW + BandSampleW;
  localparam int unsigned CellHiW = ColumnHiW + BandSampleW;
  localparam int unsigned CellStage = 3 + LaneLatency;
  localparam int unsigned SumStage = CellStage + StreamTreeLat;
  localparam int unsigned ResolveStage = SumStage + 1;
  localparam int unsigned NumCellSums = 3;

  // Check configuration
  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : gen_bad_size
    $error("lgm_track_total: NUM_STREAMS out of range");
  end
  if (ResolveStage + 1 + TrackVerdictLatency != TrackLatency) begin : gen_bad_latency
    $error("lgm_track_total: stage count differs from TrackLatency");
  end
  if (ACC_W != AccW) begin : gen_bad_acc
    $error("lgm_track_total: ACC_W differs from the sum width");
  end
  if (TreeLat != $clog2(MaxChains * MaxStreams) || CellW != CellHiW + TermLoW) begin : gen_bad_tree
    $error("lgm_track_total: the chain and stream trees do not match the sum widths");
  end

  track_ctrl_t                    ctrl_q         [4:ResolveStage];
  logic        [      AccLoW-1:0] acc_lo_q       [       NumSums];
  logic signed [      AccHiW-1:0] acc_hi_q       [       NumSums];
  logic signed [        AccW-1:0] total_q        [       NumSums];
  logic                           total_valid_q;
  logic                           total_ok_q;
  logic        [        TagW-1:0] total_tag_q;
  logic signed [     TreeLoW-1:0] sample_lo      [       NumSums];
  logic signed [     TreeHiW-1:0] sample_hi      [       NumSums];
  logic        [       CellW-1:0] cell_total_q   [   NumCellSums] [NUM_STREAMS][NumBands];
  logic                           sample_active;
  logic        [SampleCountW-1:0] active_q;
  logic        [SampleCountW-1:0] active_total_q;
  logic                           total_join;

  // Step the control
  for (genvar k = 4; k <= ResolveStage; k++) begin : gen_ctrl_stage
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) ctrl_q[k] <= '0;
      else if (ref_total_soft_reset_i) ctrl_q[k] <= '0;
      else if (k == 4) ctrl_q[k] <= ref_total_ctrl_q3_i;
      else ctrl_q[k] <= ctrl_q[k-1];
    end
  end

  // Sum the lanes
  // The low and high halves go through separate trees and accumulators to keep every add
  // within 28 bits, and are joined at the end of the job. The cell sums are taken from the
  // column sums, ahead of the stream tree.
  assign total_join = ctrl_q[ResolveStage].valid && ctrl_q[ResolveStage].eoj
      && ctrl_q[ResolveStage].detect;

  for (genvar q = 0; q < NumSums; q++) begin : gen_sum
    logic        [NUM_STREAMS*ColumnLoW-1:0] stream_lo;
    logic        [NUM_STREAMS*ColumnHiW-1:0] stream_hi;
    logic signed [              TreeLoW-1:0] tree_lo;
    logic signed [              TreeHiW-1:0] tree_hi;

    for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_stream
      logic signed [ColumnLoW-1:0] column_lo;
      logic signed [ColumnHiW-1:0] column_hi;

      assign column_lo = lane_total_columns_i[q][s].lo;
      assign column_hi = lane_total_columns_i[q][s].hi;
      assign stream_lo[ColumnLoW*s+:ColumnLoW] = column_lo;
      assign stream_hi[ColumnHiW*s+:ColumnHiW] = column_hi;

      // Accumulate the cells
      // Only detecting jobs move the cell registers, so a job that follows at once cannot
      // disturb them before they are joined.
      if (q < NumCellSums) begin : gen_cell
        for (genvar b = 0; b < NumBands; b++) begin : gen_band
          logic                      in_band;
          logic        [CellLoW-1:0] cell_lo_q;
          logic signed [CellHiW-1:0] cell_hi_q;
          logic        [CellLoW-1:0] add_lo;
          logic signed [CellHiW-1:0] add_hi;
          logic        [CellLoW-1:0] base_lo;
          logic signed [CellHiW-1:0] base_hi;

          assign in_band = ctrl_q[CellStage].sampled && ctrl_q[CellStage].band == BandW'(b);
          assign add_lo  = in_band ? CellLoW'($unsigned(column_lo)) : '0;
          assign add_hi  = in_band ? CellHiW'(column_hi) : '0;
          assign base_lo = ctrl_q[CellStage].first ? '0 : cell_lo_q;
          assign base_hi = ctrl_q[CellStage].first ? '0 : cell_hi_q;

          always_ff @(posedge clk) begin
            if (ctrl_q[CellStage].valid && ctrl_q[CellStage].detect) begin
              cell_lo_q <= base_lo + add_lo;
              cell_hi_q <= base_hi + add_hi;
            end
          end

          always_ff @(posedge clk) begin
            if (total_join) begin
              cell_total_q[q][s][b] <= {
                cell_hi_q + CellHiW'(cell_lo_q[CellLoW-1:TermLoW]), cell_lo_q[TermLoW-1:0]
              };
            end
          end
        end
      end
    end

    // Sum the columns
    lgm_add_tree #(
        .N (NUM_STREAMS),
        .IW(ColumnLoW),
        .OW(TreeLoW)
    ) u_stream_lo (
        .clk  (clk),
        .in_i (stream_lo),
        .sum_o(tree_lo)
    );

    lgm_add_tree #(
        .N (NUM_STREAMS),
        .IW(ColumnHiW),
        .OW(TreeHiW)
    ) u_stream_hi (
        .clk  (clk),
        .in_i (stream_hi),
        .sum_o(tree_hi)
    );

    // Pad a shorter stream tree
    if (BuiltStreamLat < StreamTreeLat) begin : gen_pad
      localparam int unsigned PadLat = StreamTreeLat - BuiltStreamLat;

      logic [PadLat-1:0][TreeLoW-1:0] pad_lo_q;
      logic [PadLat-1:0][TreeHiW-1:0] pad_hi_q;

      always_ff @(posedge clk) begin
        pad_lo_q[0] <= tree_lo;
        pad_hi_q[0] <= tree_hi;
        for (int d = 1; d < PadLat; d++) begin
          pad_lo_q[d] <= pad_lo_q[d-1];
          pad_hi_q[d] <= pad_hi_q[d-1];
        end
      end

      assign sample_lo[q] = pad_lo_q[PadLat-1];
      assign sample_hi[q] = pad_hi_q[PadLat-1];
    end else begin : gen_no_pad
      assign sample_lo[q] = tree_lo;
      assign sample_hi[q] = tree_hi;
    end

    logic        [AccLoW-1:0] sum_lo;
    logic signed [AccHiW-1:0] sum_hi;
    logic        [AccLoW-1:0] base_lo;
    logic signed [AccHiW-1:0] base_hi;

    assign sum_lo  = ctrl_q[SumStage].sampled ? AccLoW'($unsigned(sample_lo[q])) : '0;
    assign sum_hi  = ctrl_q[SumStage].sampled ? AccHiW'(sample_hi[q]) : '0;
    assign base_lo = ctrl_q[SumStage].first ? '0 : acc_lo_q[q];
    assign base_hi = ctrl_q[SumStage].first ? '0 : acc_hi_q[q];

    // Accumulate the samples
    always_ff @(posedge clk) begin
      if (ctrl_q[SumStage].valid) begin
        acc_lo_q[q] <= base_lo + sum_lo;
        acc_hi_q[q] <= base_hi + sum_hi;
      end
    end

    // Join the halves
    // Only detecting jobs load the totals, which therefore hold until the next verdict.
    always_ff @(posedge clk) begin
      if (total_join) begin
        total_q[q] <= {
          acc_hi_q[q] + AccHiW'(acc_lo_q[q][AccLoW-1:TermLoW]), acc_lo_q[q][TermLoW-1:0]
        };
      end
    end
  end

  // Count the samples that carry an estimate
  // Both energies are sums of squares, so a sample is active when either is nonzero.
  assign sample_active = sample_lo[SumRefEnergy] != '0 || sample_hi[SumRefEnergy] != '0
      || sample_lo[SumNewEnergy] != '0 || sample_hi[SumNewEnergy] != '0;

  always_ff @(posedge clk) begin
    if (ctrl_q[SumStage].valid) begin
      active_q <= (ctrl_q[SumStage].first ? '0 : active_q)
          + SampleCountW'(ctrl_q[SumStage].sampled && sample_active);
    end
  end

  always_ff @(posedge clk) begin
    if (total_join) active_total_q <= active_q;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      total_valid_q <= 1'b0;
      total_ok_q    <= 1'b0;
      total_tag_q   <= '0;
    end else if (ref_total_soft_reset_i) begin
      total_valid_q <= 1'b0;
      total_ok_q    <= 1'b0;
      total_tag_q   <= '0;
    end else begin
      total_valid_q <= total_join;
      total_ok_q <= ctrl_q[ResolveStage].ok;
      total_tag_q <= ctrl_q[ResolveStage].tag;
    end
  end

  // Drive the verdict inputs
  assign valid_o          = total_valid_q;
  assign ok_o             = total_ok_q;
  assign tag_o            = total_tag_q;
  assign corr_re_o        = total_q[SumCorrRe];
  assign corr_im_o        = total_q[SumCorrIm];
  assign ref_energy_o     = total_q[SumRefEnergy];
  assign new_energy_o     = total_q[SumNewEnergy];
  assign active_samples_o = active_total_q;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_cell_out
    for (genvar b = 0; b < NumBands; b++) begin : gen_band
      assign cell_sums_o[s][b] = '{
              corr_re: cell_total_q[SumCorrRe][s][b],
              corr_im: cell_total_q[SumCorrIm][s][b],
              ref_energy: cell_total_q[SumRefEnergy][s][b]
          };
    end
  end

endmodule
