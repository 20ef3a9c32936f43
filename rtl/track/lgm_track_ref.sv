// Detector reference capture
module lgm_track_ref
  import lgm_pkg::*;
  import lgm_track_pkg::NumBands;
  import lgm_track_pkg::BandW;
  import lgm_track_pkg::track_ctrl_t;
#(
    parameter int unsigned NUM_CHAINS  = 8,
    parameter int unsigned NUM_STREAMS = 4
) (
    input  logic                                                    clk,
    input  logic                                                    rst_ni,
    input  logic                                                    soft_reset_i,
    input  cfg_t        [           NumCtxSlots-1:0]                seq_all_ctx_cfg_i,
    input  logic                                                    ingest_track_valid_i,
    input  track_tap_t                                              ingest_track_tap_i,
    input  bank_tag_t   [              NumBanks-1:0]                wbuf_track_tag_i,
    output logic                                                    ref_total_soft_reset_o,
    output track_ctrl_t                                             ref_total_ctrl_q3_o,
    output logic        [NUM_CHAINS*NUM_STREAMS-1:0][2*SampleW-1:0] ref_lane_new_q3_o,
    output logic        [NUM_CHAINS*NUM_STREAMS-1:0][2*SampleW-1:0] ref_lane_ref_q3_o,
    output logic        [                      15:0]                corr_thresh_o,
    output logic        [                      15:0]                gain_min_o,
    output logic        [                      15:0]                gain_max_o,
    output logic        [                      15:0]                snr_window_o,
    output noise_var_t  [             MaxChains-1:0]                noise_new_o,
    output noise_var_t  [             MaxChains-1:0]                noise_ref_o,
    output logic        [             MaxChains-1:0]                chain_mask_o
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

  // Check configuration
  if (NUM_CHAINS < 1 || NUM_CHAINS > MaxChains || NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams)
  begin : gen_bad_size
    $error("lgm_track_ref: NUM_CHAINS or NUM_STREAMS out of range");
  end
  if (RefSamples != 64 || ToneCountW != 13) begin : gen_bad_samples
    $error("lgm_track_ref: the stride rule assumes 64 samples and 13-bit tone counts");
  end
  if (SoftResetCycles < 2) begin : gen_bad_soft_reset
    $error("lgm_track_ref: a soft reset shorter than 2 cycles would let a cut job's verdict out");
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

  logic                           tap_valid_q1;
  logic                           soft_reset_q1;
  tap_ctrl_t                      tap_q1;
  window_t                        window_q1;
  logic        [  NUM_CHAINS-1:0] ref_mask_q1;
  logic        [        CtxW-1:0] tap_ctx;
  logic        [             0:0] tap_ref_bank;

  track_ctrl_t                    ctrl_q2;
  track_ctrl_t                    ctrl_q3;
  track_ctrl_t                    ctrl_s1;

  logic                           in_job_q;
  logic        [  ToneCountW-1:0] expected_q;
  logic        [SampleCountW-1:0] taken_q;
  logic                           incomplete_q;
  logic        [     StrideW-1:0] stride_q;
  logic        [SampleCountW-1:0] samples_q;
  logic        [    NumBanks-1:0] ref_valid_q;

  logic                           job_start;
  logic        [     StrideW-1:0] stride_job;
  logic        [SampleCountW-1:0] samples_job;
  logic                           role_capture;
  logic                           detect_job;
  logic        [             0:0] ref_bank;
  logic        [     StrideW-1:0] stride_now;
  logic        [SampleCountW-1:0] samples_now;
  logic                           wanted;
  logic                           take;
  logic                           miss;
  logic        [  ToneCountW-1:0] expected_next;
  logic        [SampleCountW-1:0] taken_next;
  logic                           incomplete_next;
  logic                           complete;
  logic        [        RefW-1:0] tap_entries;
  logic        [        RefW-1:0] ref_rdata            [NumBanks];

  logic        [        RefW-1:0] new_entries_q1;
  logic        [        RefW-1:0] new_entries_q2;
  logic        [        RefW-1:0] new_entries_q3;
  logic        [        RefW-1:0] ref_entries_q3;

  logic        [            15:0] detect_corr_thresh_q;
  logic        [            15:0] detect_gain_min_q;
  logic        [            15:0] detect_gain_max_q;
  logic        [            15:0] detect_snr_window_q;
  noise_var_t  [   MaxChains-1:0] detect_noise_new;
  noise_var_t  [   MaxChains-1:0] detect_noise_ref;
  logic        [   MaxChains-1:0] detect_chain_mask_q;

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

  // Step the control
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q2 <= '0;
      ctrl_q3 <= '0;
    end else if (soft_reset_q1) begin
      ctrl_q2 <= '0;
      ctrl_q3 <= '0;
    end else begin
      ctrl_q2 <= ctrl_s1;
      ctrl_q3 <= ctrl_q2;
    end
  end

  // Register both samples
  // These registers have no enable, because at 8 chains an enable would load the tap valid
  // with 1,024 pins and the stage valid with 2,048. The later stages use valid beats only.
  always_ff @(posedge clk) begin
    new_entries_q2 <= new_entries_q1;
    new_entries_q3 <= new_entries_q2;
    ref_entries_q3 <= ref_rdata[ctrl_q2.bank];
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

  // Drive the lane and verdict inputs
  assign ref_total_soft_reset_o = soft_reset_q1;
  assign ref_total_ctrl_q3_o    = ctrl_q3;
  assign ref_lane_new_q3_o      = new_entries_q3;
  assign ref_lane_ref_q3_o      = ref_entries_q3;
  assign corr_thresh_o          = detect_corr_thresh_q;
  assign gain_min_o             = detect_gain_min_q;
  assign gain_max_o             = detect_gain_max_q;
  assign snr_window_o           = detect_snr_window_q;
  assign noise_new_o            = detect_noise_new;
  assign noise_ref_o            = detect_noise_ref;
  assign chain_mask_o           = detect_chain_mask_q;

endmodule
