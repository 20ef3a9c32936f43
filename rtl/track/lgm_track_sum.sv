// Detector lane sums
module lgm_track_sum
  import lgm_pkg::*;
  import lgm_track_pkg::NumBands;
  import lgm_track_pkg::BandW;
  import lgm_track_pkg::CellW;
  import lgm_track_pkg::cell_sum_t;
#(
    parameter int unsigned NUM_CHAINS  = 8,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned ACC_W       = 44
) (
    input  logic                                             clk,
    input  logic                                             rst_ni,
    input  logic                                             soft_reset_i,
    input  cfg_t        [     NumCtxSlots-1:0]               seq_all_ctx_cfg_i,
    input  logic                                             ingest_track_valid_i,
    input  track_tap_t                                       ingest_track_tap_i,
    input  bank_tag_t   [        NumBanks-1:0]               wbuf_track_tag_i,
    output logic                                             soft_reset_o,
    output logic                                             valid_o,
    output logic                                             ok_o,
    output logic        [            TagW-1:0]               tag_o,
    output logic signed [           ACC_W-1:0]               corr_re_o,
    output logic signed [           ACC_W-1:0]               corr_im_o,
    output logic signed [           ACC_W-1:0]               ref_energy_o,
    output logic signed [           ACC_W-1:0]               new_energy_o,
    output cell_sum_t   [     NUM_STREAMS-1:0][NumBands-1:0] cell_sums_o,
    output logic        [                15:0]               corr_thresh_o,
    output logic        [                15:0]               gain_min_o,
    output logic        [                15:0]               gain_max_o,
    output logic        [                15:0]               snr_window_o,
    output noise_var_t  [       MaxChains-1:0]               noise_new_o,
    output noise_var_t  [       MaxChains-1:0]               noise_ref_o,
    output logic        [       MaxChains-1:0]               chain_mask_o,
    output logic        [$clog2(RefSamples):0]               active_samples_o
);

  // Sample geometry
  localparam int unsigned NumLanes = NUM_CHAINS * NUM_STREAMS;
  localparam int unsigned RefW = NumLanes * 2 * SampleW;
  localparam int unsigned SampleIndexW = $clog2(RefSamples);
  localparam int unsigned SampleCountW = SampleIndexW + 1;
  localparam int unsigned StrideW = ToneCountW - SampleIndexW;

  // Reference RAM slices
  // A slice holds at most 8 lanes and a whole number of 64-bit macro columns.
  localparam int unsigned SliceMaxLanes = 8;
  localparam int unsigned NumSlices = (NumLanes + SliceMaxLanes - 1) / SliceMaxLanes;
  localparam int unsigned SliceLanes = (NumSlices == 1) ? NumLanes
      : ((NumLanes + NumSlices - 1) / NumSlices + 1) / 2 * 2;

  // Widths and stages
  localparam int unsigned ProdW = 2 * SampleW + 1;
  localparam int unsigned MulLat = 2;
  localparam int unsigned ChainTreeLat = $clog2(MaxChains);
  localparam int unsigned StreamTreeLat = $clog2(MaxStreams);
  localparam int unsigned TreeLat = ChainTreeLat + StreamTreeLat;
  localparam int unsigned BuiltChainLat = $clog2(NUM_CHAINS);
  localparam int unsigned BuiltStreamLat = $clog2(NUM_STREAMS);
  localparam int unsigned SumW = ProdW + TreeLat;
  localparam int unsigned AccW = SumW + SampleIndexW;
  localparam int unsigned TermLoW = 16;
  localparam int unsigned TermHiW = ProdW - TermLoW;
  localparam int unsigned ChainLoW = TermLoW + 1 + ChainTreeLat;
  localparam int unsigned ChainHiW = TermHiW + ChainTreeLat;
  localparam int unsigned TreeLoW = ChainLoW + StreamTreeLat;
  localparam int unsigned TreeHiW = ChainHiW + StreamTreeLat;
  localparam int unsigned AccLoW = TreeLoW + SampleIndexW;
  localparam int unsigned AccHiW = AccW - TermLoW;
  localparam int unsigned BandSampleW = $clog2(RefSamples / NumBands);
  localparam int unsigned CellLoW = ChainLoW + BandSampleW;
  localparam int unsigned CellHiW = ChainHiW + BandSampleW;
  localparam int unsigned CellStage = 3 + MulLat + ChainTreeLat;
  localparam int unsigned SumStage = CellStage + StreamTreeLat;
  localparam int unsigned ResolveStage = SumStage + 1;
  localparam int unsigned NumSums = 4;
  localparam int unsigned NumCellSums = 3;
  localparam int unsigned SumCorrRe = 0;
  localparam int unsigned SumCorrIm = 1;
  localparam int unsigned SumRefEnergy = 2;
  localparam int unsigned SumNewEnergy = 3;

  // Check configuration
  if (NUM_CHAINS < 1 || NUM_CHAINS > MaxChains || NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams)
  begin : gen_bad_size
    $error("lgm_track_sum: NUM_CHAINS or NUM_STREAMS out of range");
  end
  if (ResolveStage + 1 + TrackVerdictLatency != TrackLatency) begin : gen_bad_latency
    $error("lgm_track_sum: stage count differs from TrackLatency");
  end
  if (ACC_W != AccW) begin : gen_bad_acc
    $error("lgm_track_sum: ACC_W differs from the sum width");
  end
  if (TreeLat != $clog2(MaxChains * MaxStreams) || CellW != CellHiW + TermLoW) begin : gen_bad_tree
    $error("lgm_track_sum: the chain and stream trees do not match the sum widths");
  end
  if (RefSamples != 64 || ToneCountW != 13) begin : gen_bad_samples
    $error("lgm_track_sum: the stride rule assumes 64 samples and 13-bit tone counts");
  end
  if (SoftResetCycles < 2) begin : gen_bad_soft_reset
    $error("lgm_track_sum: a soft reset shorter than 2 cycles would let a cut job's verdict out");
  end

  // Registered tap fields
  typedef struct packed {
    logic                  detect;
    logic [BankW-1:0]      detect_bank;
    logic                  eoj;
    logic                  dummy;
    role_e                 role;
    logic [BankW-1:0]      bank;
    logic [TagW-1:0]       tag;
    logic [ToneW-1:0]      tone;
    logic [ToneCountW-1:0] tone_count;
  } tap_ctrl_t;

  // Detection windows
  typedef struct packed {
    logic [ThresholdW-1:0] corr_thresh;
    logic [ThresholdW-1:0] gain_min;
    logic [ThresholdW-1:0] gain_max;
    logic [ThresholdW-1:0] snr_window;
  } window_t;

  // Per-beat control
  typedef struct packed {
    logic             valid;
    logic             first;
    logic             sampled;
    logic             eoj;
    logic             detect;
    logic             ok;
    logic [BandW-1:0] band;
    logic [BankW-1:0] bank;
    logic [TagW-1:0]  tag;
  } track_ctrl_t;

  // Band of a sample
  // The band is floor(4 j / S), found by compares with S, 2 S and 3 S, so no divide is needed.
  function automatic logic [BandW-1:0] band_of(input logic [SampleCountW-1:0] index,
                                               input logic [SampleCountW-1:0] count);
    logic [SampleCountW+BandW-1:0] position;
    logic [BandW-1:0] band;
    position = {index, BandW'(0)};
    band = '0;
    for (int b = 1; b < NumBands; b++) begin
      if (position >= (SampleCountW + BandW)'(b) * (SampleCountW + BandW)'(count)) band = BandW'(b);
    end
    return band;
  endfunction

  logic                                               tap_valid_q1;
  logic                                               soft_reset_q1;
  tap_ctrl_t                                          tap_q1;
  window_t                                            window_q1;
  logic        [  NUM_CHAINS-1:0]                     ref_mask_q1;
  logic        [        CtxW-1:0]                     tap_ctx;
  logic        [             0:0]                     tap_ref_bank;

  track_ctrl_t                                        ctrl_q               [2:ResolveStage];
  track_ctrl_t                                        ctrl_s1;

  logic                                               in_job_q;
  logic        [  ToneCountW-1:0]                     expected_q;
  logic        [SampleCountW-1:0]                     taken_q;
  logic                                               incomplete_q;
  logic        [     StrideW-1:0]                     stride_q;
  logic        [SampleCountW-1:0]                     samples_q;
  logic        [    NumBanks-1:0]                     ref_valid_q;

  logic                                               job_start;
  logic        [     StrideW-1:0]                     stride_job;
  logic        [SampleCountW-1:0]                     samples_job;
  logic                                               role_capture;
  logic                                               detect_job;
  logic        [             0:0]                     ref_bank;
  logic        [     StrideW-1:0]                     stride_now;
  logic        [SampleCountW-1:0]                     samples_now;
  logic                                               wanted;
  logic                                               take;
  logic                                               miss;
  logic        [  ToneCountW-1:0]                     expected_next;
  logic        [SampleCountW-1:0]                     taken_next;
  logic                                               incomplete_next;
  logic                                               complete;
  logic        [        RefW-1:0]                     tap_entries;
  logic        [        RefW-1:0]                     ref_rdata            [      NumBanks];

  logic        [        RefW-1:0]                     new_entries_q1;
  logic        [        RefW-1:0]                     new_entries_q2;
  logic        [        RefW-1:0]                     new_entries_q3;
  logic        [        RefW-1:0]                     ref_entries_q3;

  logic        [     NumSums-1:0][NumLanes*ProdW-1:0] tree_in;
  logic        [      AccLoW-1:0]                     acc_lo_q             [       NumSums];
  logic signed [      AccHiW-1:0]                     acc_hi_q             [       NumSums];
  logic signed [        AccW-1:0]                     total_q              [       NumSums];
  logic                                               total_valid_q;
  logic                                               total_ok_q;
  logic        [        TagW-1:0]                     total_tag_q;

  logic        [            15:0]                     detect_corr_thresh_q;
  logic        [            15:0]                     detect_gain_min_q;
  logic        [            15:0]                     detect_gain_max_q;
  logic        [            15:0]                     detect_snr_window_q;
  noise_var_t  [   MaxChains-1:0]                     detect_noise_new;
  noise_var_t  [   MaxChains-1:0]                     detect_noise_ref;
  logic        [   MaxChains-1:0]                     detect_chain_mask_q;

  // Input stage

  // Register the tap and the soft reset
  // The detector runs one cycle behind its ports, because the tap valid drives most of the
  // job state and left too little of the cycle from the port.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q1  <= 1'b0;
      soft_reset_q1 <= 1'b0;
      tap_q1        <= '0;
    end else begin
      tap_valid_q1 <= ingest_track_valid_i;
      soft_reset_q1 <= soft_reset_i;
      tap_q1 <= '{
          detect: ingest_track_tap_i.detect,
          detect_bank: ingest_track_tap_i.detect_bank,
          eoj: ingest_track_tap_i.eoj,
          dummy: ingest_track_tap_i.dummy,
          role: ingest_track_tap_i.role,
          bank: ingest_track_tap_i.bank,
          tag: ingest_track_tap_i.tag,
          tone: ingest_track_tap_i.tone,
          tone_count: ingest_track_tap_i.tone_count
      };
    end
  end

  // Pack the active entries
  for (genvar r = 0; r < NUM_CHAINS; r++) begin : gen_pack_chain
    for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_pack_stream
      assign tap_entries[2*SampleW*(r*NUM_STREAMS+s)+:2*SampleW] =
          ingest_track_tap_i.h[MaxStreams*r+s];
    end
  end

  // Select windows and reference bank
  assign tap_ctx = (ingest_track_tap_i.ctx < CtxW'(NumCtxSlots)) ? ingest_track_tap_i.ctx : '0;
  assign tap_ref_bank = ingest_track_tap_i.detect ? ingest_track_tap_i.detect_bank
                                                  : ingest_track_tap_i.bank;

  always_ff @(posedge clk) begin
    new_entries_q1 <= tap_entries;
    window_q1 <= '{
        corr_thresh: seq_all_ctx_cfg_i[tap_ctx].corr_thresh,
        gain_min: seq_all_ctx_cfg_i[tap_ctx].gain_min,
        gain_max: seq_all_ctx_cfg_i[tap_ctx].gain_max,
        snr_window: seq_all_ctx_cfg_i[tap_ctx].snr_window
    };
    ref_mask_q1 <= wbuf_track_tag_i[tap_ref_bank].chain_mask[NUM_CHAINS-1:0];
  end

  // Classify the beat
  assign job_start = tap_valid_q1 & !in_job_q;
  assign role_capture = tap_q1.role == RoleCompute || tap_q1.role == RoleStoreH;
  assign detect_job = tap_q1.role != RoleDrop && (tap_q1.detect || tap_q1.role == RoleDetect);
  assign ref_bank = tap_q1.detect ? tap_q1.detect_bank : tap_q1.bank;

  // Derive the stride
  always_comb begin
    if (tap_q1.tone_count >= ToneCountW'(RefSamples)) begin
      stride_now  = tap_q1.tone_count[ToneCountW-1:SampleIndexW];
      samples_now = SampleCountW'(RefSamples);
    end else begin
      stride_now  = StrideW'(1);
      samples_now = tap_q1.tone_count[SampleCountW-1:0];
    end
  end

  // Pick the samples
  assign stride_job = job_start ? stride_now : stride_q;
  assign samples_job = job_start ? samples_now : samples_q;
  assign wanted = tap_valid_q1 && !tap_q1.dummy && (role_capture || detect_job)
      && !incomplete_q && taken_q < samples_job;
  assign take = wanted && ToneCountW'(tap_q1.tone) == expected_q;
  assign miss = wanted && ToneCountW'(tap_q1.tone) > expected_q;

  assign expected_next = expected_q + (take ? ToneCountW'(stride_job) : '0);
  assign taken_next = taken_q + SampleCountW'(take);
  assign incomplete_next = incomplete_q | miss;
  assign complete = !incomplete_next && taken_next == samples_job;

  // Track the open job
  // The sample count, the expected tone and the miss flag are cleared at the last beat, so the
  // RAM address needs no gating by the job start.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_job_q     <= 1'b0;
      expected_q   <= '0;
      taken_q      <= '0;
      incomplete_q <= 1'b0;
      stride_q     <= '0;
      samples_q    <= '0;
    end else if (soft_reset_q1) begin
      in_job_q     <= 1'b0;
      expected_q   <= '0;
      taken_q      <= '0;
      incomplete_q <= 1'b0;
      stride_q     <= '0;
      samples_q    <= '0;
    end else if (tap_valid_q1) begin
      in_job_q     <= !tap_q1.eoj;
      expected_q   <= tap_q1.eoj ? '0 : expected_next;
      taken_q      <= tap_q1.eoj ? '0 : taken_next;
      incomplete_q <= !tap_q1.eoj && incomplete_next;
      if (job_start) begin
        stride_q  <= stride_now;
        samples_q <= samples_now;
      end
    end
  end

  // Validate the reference
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= '0;
    end else if (soft_reset_q1) begin
      ref_valid_q <= '0;
    end else if (tap_valid_q1 && role_capture) begin
      if (tap_q1.eoj) ref_valid_q[tap_q1.bank] <= complete;
      else if (job_start) ref_valid_q[tap_q1.bank] <= 1'b0;
    end
  end

  // Reference RAMs
  // Each slice keeps its own copy of the sample index and bank decodes beside its macros, so
  // that no unbuffered net drives more than 8 macro pins. The keep attribute stops synthesis
  // from merging the copies.
  for (genvar b = 0; b < NumBanks; b++) begin : gen_ref_ram
    for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_slice
      localparam int unsigned Lanes = (slice == NumSlices - 1)
          ? NumLanes - slice * SliceLanes : SliceLanes;
      localparam int unsigned Offset = 2 * SampleW * SliceLanes * slice;
      localparam int unsigned Width = 2 * SampleW * Lanes;

      logic                    capture_q1;
      logic                    detect_q1;
      logic [SampleIndexW-1:0] addr_q;
      logic                    write_enable;
      logic                    read_enable;

      // Decode the tap bank
      (* keep *)
      always_ff @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          capture_q1 <= 1'b0;
          detect_q1  <= 1'b0;
        end else begin
          capture_q1 <= (ingest_track_tap_i.role == RoleCompute
              || ingest_track_tap_i.role == RoleStoreH) && ingest_track_tap_i.bank == 1'(b);
          detect_q1 <= ingest_track_tap_i.role != RoleDrop
              && (ingest_track_tap_i.detect || ingest_track_tap_i.role == RoleDetect)
              && tap_ref_bank == 1'(b);
        end
      end

      // Follow the sample count
      (* keep *)
      always_ff @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          addr_q <= '0;
        end else if (soft_reset_q1) begin
          addr_q <= '0;
        end else if (tap_valid_q1) begin
          addr_q <= tap_q1.eoj ? '0 : taken_next[SampleIndexW-1:0];
        end
      end

      assign write_enable = take && capture_q1;
      assign read_enable  = take && detect_q1;

      lgm_ram_1r1w #(
          .DEPTH(RefSamples),
          .WIDTH(Width)
      ) u_ref_ram (
          .clk    (clk),
          .we_i   (write_enable),
          .waddr_i(addr_q),
          .wdata_i(new_entries_q1[Offset+:Width]),
          .re_i   (read_enable),
          .raddr_i(addr_q),
          .rdata_o(ref_rdata[b][Offset+:Width])
      );
    end
  end

  // Start the control pipeline
  always_comb begin
    ctrl_s1         = '0;
    ctrl_s1.valid   = tap_valid_q1;
    ctrl_s1.first   = job_start;
    ctrl_s1.sampled = take && detect_job;
    ctrl_s1.eoj     = tap_q1.eoj;
    ctrl_s1.detect  = detect_job;
    ctrl_s1.ok      = complete && ref_valid_q[ref_bank];
    ctrl_s1.band    = band_of(taken_q, samples_job);
    ctrl_s1.bank    = ref_bank;
    ctrl_s1.tag     = tap_q1.tag;
  end

  for (genvar k = 2; k <= ResolveStage; k++) begin : gen_ctrl_stage
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) ctrl_q[k] <= '0;
      else if (soft_reset_q1) ctrl_q[k] <= '0;
      else if (k == 2) ctrl_q[k] <= ctrl_s1;
      else ctrl_q[k] <= ctrl_q[k-1];
    end
  end

  // Register both samples
  // These registers have no enable, because at 8 chains an enable would load the tap valid
  // with 1,024 pins and the stage valid with 2,048. The later stages use valid beats only.
  always_ff @(posedge clk) begin
    new_entries_q2 <= new_entries_q1;
    new_entries_q3 <= new_entries_q2;
    ref_entries_q3 <= ref_rdata[ctrl_q[2].bank];
  end

  // Per-entry products
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    localparam int unsigned Offset = 2 * SampleW * lane;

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

    assign new_entry = new_entries_q3[Offset+:2*SampleW];
    assign ref_entry = ref_entries_q3[Offset+:2*SampleW];

    // Correlate the samples
    lgm_cmul #(
        .AW    (SampleW),
        .BW    (SampleW),
        .STAGES(MulLat),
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

  logic signed [TreeLoW-1:0] sample_lo[NumSums];
  logic signed [TreeHiW-1:0] sample_hi[NumSums];
  logic [CellW-1:0] cell_total_q[NumCellSums][NUM_STREAMS][NumBands];
  logic sample_active;
  logic [SampleCountW-1:0] active_q;
  logic [SampleCountW-1:0] active_total_q;
  logic total_join;

  // Sum the lanes
  // The low and high halves go through separate trees and accumulators to keep every add
  // within 28 bits, and are joined at the end of the job. Each stream is summed over the
  // chains first, so that its cell sums can be taken between the two trees.
  assign total_join = ctrl_q[ResolveStage].valid && ctrl_q[ResolveStage].eoj
      && ctrl_q[ResolveStage].detect;

  for (genvar q = 0; q < NumSums; q++) begin : gen_sum
    logic        [NUM_STREAMS*ChainLoW-1:0] stream_lo;
    logic        [NUM_STREAMS*ChainHiW-1:0] stream_hi;
    logic signed [             TreeLoW-1:0] tree_lo;
    logic signed [             TreeHiW-1:0] tree_hi;

    for (genvar s = 0; s < NUM_STREAMS; s++) begin : gen_stream
      logic        [NUM_CHAINS*(TermLoW+1)-1:0] terms_lo;
      logic        [    NUM_CHAINS*TermHiW-1:0] terms_hi;
      logic signed [              ChainLoW-1:0] chain_lo;
      logic signed [              ChainHiW-1:0] chain_hi;
      logic signed [              ChainLoW-1:0] column_lo;
      logic signed [              ChainHiW-1:0] column_hi;

      for (genvar r = 0; r < NUM_CHAINS; r++) begin : gen_split
        localparam int unsigned Lane = r * NUM_STREAMS + s;

        assign terms_lo[(TermLoW+1)*r+:TermLoW+1] = {1'b0, tree_in[q][ProdW*Lane+:TermLoW]};
        assign terms_hi[TermHiW*r+:TermHiW] = tree_in[q][ProdW*Lane+TermLoW+:TermHiW];
      end

      // Sum the column over the chains
      lgm_add_tree #(
          .N (NUM_CHAINS),
          .IW(TermLoW + 1),
          .OW(ChainLoW)
      ) u_chain_lo (
          .clk  (clk),
          .in_i (terms_lo),
          .sum_o(chain_lo)
      );

      lgm_add_tree #(
          .N (NUM_CHAINS),
          .IW(TermHiW),
          .OW(ChainHiW)
      ) u_chain_hi (
          .clk  (clk),
          .in_i (terms_hi),
          .sum_o(chain_hi)
      );

      // Pad a shorter chain tree
      if (BuiltChainLat < ChainTreeLat) begin : gen_pad
        localparam int unsigned PadLat = ChainTreeLat - BuiltChainLat;

        logic [PadLat-1:0][ChainLoW-1:0] pad_lo_q;
        logic [PadLat-1:0][ChainHiW-1:0] pad_hi_q;

        always_ff @(posedge clk) begin
          pad_lo_q[0] <= chain_lo;
          pad_hi_q[0] <= chain_hi;
          for (int d = 1; d < PadLat; d++) begin
            pad_lo_q[d] <= pad_lo_q[d-1];
            pad_hi_q[d] <= pad_hi_q[d-1];
          end
        end

        assign column_lo = pad_lo_q[PadLat-1];
        assign column_hi = pad_hi_q[PadLat-1];
      end else begin : gen_no_pad
        assign column_lo = chain_lo;
        assign column_hi = chain_hi;
      end

      assign stream_lo[ChainLoW*s+:ChainLoW] = column_lo;
      assign stream_hi[ChainHiW*s+:ChainHiW] = column_hi;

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
        .IW(ChainLoW),
        .OW(TreeLoW)
    ) u_stream_lo (
        .clk  (clk),
        .in_i (stream_lo),
        .sum_o(tree_lo)
    );

    lgm_add_tree #(
        .N (NUM_STREAMS),
        .IW(ChainHiW),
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
    end else if (soft_reset_q1) begin
      total_valid_q <= 1'b0;
      total_ok_q    <= 1'b0;
      total_tag_q   <= '0;
    end else begin
      total_valid_q <= total_join;
      total_ok_q <= ctrl_q[ResolveStage].ok;
      total_tag_q <= ctrl_q[ResolveStage].tag;
    end
  end

  // Capture the detection job
  always_ff @(posedge clk) begin
    if (job_start && detect_job) begin
      detect_corr_thresh_q <= window_q1.corr_thresh;
      detect_gain_min_q    <= window_q1.gain_min;
      detect_gain_max_q    <= window_q1.gain_max;
      detect_snr_window_q  <= window_q1.snr_window;
      detect_chain_mask_q  <= MaxChains'(ref_mask_q1);
    end
  end

  // Keep the chain noise
  for (genvar r = 0; r < MaxChains; r++) begin : gen_noise
    if (r < NUM_CHAINS) begin : gen_built
      noise_var_t noise_new_q1;
      noise_var_t noise_ref_q1;
      noise_var_t noise_new_q;
      noise_var_t noise_ref_q;

      always_ff @(posedge clk) begin
        noise_new_q1 <= ingest_track_tap_i.noise_eff[r];
        noise_ref_q1 <= wbuf_track_tag_i[tap_ref_bank].noise_eff[r];
      end

      always_ff @(posedge clk) begin
        if (job_start && detect_job) begin
          noise_new_q <= noise_new_q1;
          noise_ref_q <= noise_ref_q1;
        end
      end

      assign detect_noise_new[r] = noise_new_q;
      assign detect_noise_ref[r] = noise_ref_q;
    end else begin : gen_zero
      assign detect_noise_new[r] = '0;
      assign detect_noise_ref[r] = '0;
    end
  end

  // Drive the verdict inputs
  assign soft_reset_o     = soft_reset_q1;
  assign valid_o          = total_valid_q;
  assign ok_o             = total_ok_q;
  assign tag_o            = total_tag_q;
  assign corr_re_o        = total_q[SumCorrRe];
  assign corr_im_o        = total_q[SumCorrIm];
  assign ref_energy_o     = total_q[SumRefEnergy];
  assign new_energy_o     = total_q[SumNewEnergy];
  assign corr_thresh_o    = detect_corr_thresh_q;
  assign gain_min_o       = detect_gain_min_q;
  assign gain_max_o       = detect_gain_max_q;
  assign snr_window_o     = detect_snr_window_q;
  assign noise_new_o      = detect_noise_new;
  assign noise_ref_o      = detect_noise_ref;
  assign chain_mask_o     = detect_chain_mask_q;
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
