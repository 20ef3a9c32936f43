// Background build read-back
module lgm_ingest_bg
  import lgm_pkg::*;
  import lgm_front_pkg::*;
#(
    parameter int unsigned NUM_CHAINS    = 8,
    parameter int unsigned NUM_STREAMS   = 4,
    parameter int unsigned WRITE_LATENCY = 64
) (
    input  logic                        clk,
    input  logic                        rst_ni,
    input  logic                        soft_reset_i,
    input  logic                        allow_i,
    input  logic                        bg_valid_i,
    output logic                        bg_ready_o,
    input  bg_job_t                     bg_job_i,
    input  logic                        abort_i,
    output logic                        bg_done_o,
    output logic                        busy_o,
    input  bank_tag_t    [NumBanks-1:0] tag_i,
    output logic                        rd_valid_o,
    output logic         [         0:0] rd_bank_o,
    output logic         [   ToneW-1:0] rd_addr_o,
    input  logic         [   WordW-1:0] rd_data_i,
    output logic                        slot_valid_o,
    output ingest_gram_t                slot_o
);

  localparam int unsigned SetupStages = 4;
  localparam int unsigned Nodes2 = (NUM_CHAINS + 1) / 2;
  localparam int unsigned Nodes3 = (NUM_CHAINS + 3) / 4;
  localparam logic [IntervalW-1:0] MinInterval = IntervalW'(2);
  localparam logic [NoiseLinW-1:0] LinNone = '1;

  typedef enum logic [1:0] {
    BgIdle,
    BgSetup,
    BgRun,
    BgStop
  } bg_state_e;

  // Read in flight
  typedef struct packed {
    logic             valid;
    logic             eoj;
    logic [ToneW-1:0] tone;
  } read_meta_t;

  // Check configuration
  if (WRITE_LATENCY < 2) begin : g_bad_latency
    $error("lgm_ingest_bg: WRITE_LATENCY must be at least 2");
  end

  function automatic logic [NoiseLinW-1:0] lin_min(input logic [NoiseLinW-1:0] left,
                                                   input logic [NoiseLinW-1:0] right);
    return (right < left) ? right : left;
  endfunction

  bg_state_e                                                       state_q;
  logic         [                              0:0]                job_bank_q;
  logic         [                         TagW-1:0]                job_tag_q;
  logic         [                   ToneCountW-1:0]                job_tone_count_q;
  logic         [                    IntervalW-1:0]                job_interval_q;
  logic         [                  SetupStages-1:0]                setup_q;
  logic         [                   ToneCountW-1:0]                next_tone_q;
  logic         [                    IntervalW-1:0]                gap_q;
  logic         [                WRITE_LATENCY-1:0]                issued_q;
  read_meta_t   [                    WbufRdLat-1:0]                meta_q;
  logic                                                            dummy_pending;
  logic                                                            eoj_sent_q;
  logic                                                            abort_q;

  logic         [                   NUM_CHAINS-1:0][NoiseLinW-1:0] lin_q1;
  logic         [                       Nodes2-1:0][NoiseLinW-1:0] node_q2;
  logic         [                       Nodes3-1:0][NoiseLinW-1:0] node_q3;
  logic         [                    NoiseLinW-1:0]                lin_least;
  logic         [                    NoiseLinW-1:0]                s_ref_q;

  logic                                                            take_job;
  logic                                                            meta_next_eoj;
  logic                                                            issue;
  logic                                                            collide;
  logic                                                            reads_left;
  logic                                                            read_back_in_flight;
  read_meta_t                                                      meta_next;
  logic         [                    IntervalW-1:0]                interval;
  bank_tag_t                                                       bank_tag;
  hword_t                                                          word;
  logic         [2*MaxChains*MaxStreams*HwordW-1:0]                word_h;
  ingest_gram_t                                                    slot_next;
  logic                                                            slot_next_valid;
  logic                                                            slot_valid_q;
  tone_hdr_t                                                       slot_hdr_q;
  logic signed  [                     ToneExpW-1:0]                slot_tone_exp_q;
  logic         [                    NoiseLinW-1:0]                slot_s_ref_q;
  hmat_t                                                           slot_h_q;

  assign take_job = bg_valid_i && bg_ready_o;
  assign bg_ready_o = (state_q == BgIdle) && allow_i && !soft_reset_i;
  assign busy_o = state_q != BgIdle;
  assign interval = (job_interval_q < MinInterval) ? MinInterval : job_interval_q;
  assign reads_left = next_tone_q < job_tone_count_q;
  assign meta_next_eoj = next_tone_q == job_tone_count_q - 1'b1;
  assign bank_tag = tag_i[job_bank_q];

  // Skip slots of weight writes
  assign collide = issued_q[WRITE_LATENCY-1];

  assign issue = (state_q == BgRun) && reads_left && (gap_q == '0) && !collide && !abort_i
      && !abort_q;

  assign rd_valid_o = issue;
  assign rd_bank_o = job_bank_q;
  assign rd_addr_o = next_tone_q[ToneW-1:0];
  assign meta_next = '{valid: issue, eoj: meta_next_eoj, tone: rd_addr_o};

  // Sequence the build
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= BgIdle;
      setup_q     <= '0;
      next_tone_q <= '0;
      gap_q       <= '0;
      issued_q    <= '0;
      meta_q      <= '0;
      eoj_sent_q  <= 1'b0;
      abort_q     <= 1'b0;
    end else if (soft_reset_i) begin
      state_q     <= BgIdle;
      setup_q     <= '0;
      next_tone_q <= '0;
      gap_q       <= '0;
      issued_q    <= '0;
      meta_q      <= '0;
      eoj_sent_q  <= 1'b0;
      abort_q     <= 1'b0;
    end else begin
      setup_q  <= {setup_q[SetupStages-2:0], take_job};
      issued_q <= {issued_q[WRITE_LATENCY-2:0], issue};
      meta_q   <= {meta_q[WbufRdLat-2:0], meta_next};

      if (issue) gap_q <= interval - IntervalW'(1);
      else if (gap_q != '0) gap_q <= gap_q - IntervalW'(1);
      if (issue) next_tone_q <= next_tone_q + 1'b1;

      // Hold an abort
      if (take_job) abort_q <= 1'b0;
      else if (abort_i && (state_q == BgSetup || state_q == BgRun)) abort_q <= 1'b1;

      if (take_job) eoj_sent_q <= 1'b0;
      else if ((issue && meta_next_eoj) || dummy_pending) eoj_sent_q <= 1'b1;

      unique case (state_q)
        BgIdle: begin
          if (take_job) begin
            state_q     <= BgSetup;
            next_tone_q <= '0;
            gap_q       <= '0;
          end
        end
        BgSetup: begin
          if (setup_q[SetupStages-1]) state_q <= BgRun;
        end
        BgRun: begin
          if (abort_i || abort_q || !reads_left) state_q <= BgStop;
          else if (issue && meta_next_eoj) state_q <= BgStop;
        end
        BgStop: begin
          if (bg_done_o) state_q <= BgIdle;
        end
        default: state_q <= BgIdle;
      endcase
    end
  end

  // Capture the job
  always_ff @(posedge clk) begin
    if (take_job) begin
      job_bank_q       <= bg_job_i.bank;
      job_tag_q        <= bg_job_i.tag;
      job_tone_count_q <= bg_job_i.tone_count;
      job_interval_q   <= bg_job_i.interval;
    end
  end

  // Find the loading reference
  // The tree has three stages at every chain count.
  always_ff @(posedge clk) begin
    if (setup_q[0]) begin
      for (int r = 0; r < NUM_CHAINS; r++) begin
        lin_q1[r] <= bank_tag.chain_mask[r] ? noise_lin(bank_tag.noise_eff[r]) : LinNone;
      end
    end
  end

  for (genvar j = 0; j < Nodes2; j++) begin : g_node
    if (2 * j + 1 < NUM_CHAINS) begin : g_pair
      always_ff @(posedge clk) begin
        if (setup_q[1]) node_q2[j] <= lin_min(lin_q1[2*j], lin_q1[2*j+1]);
      end
    end else begin : g_single
      always_ff @(posedge clk) begin
        if (setup_q[1]) node_q2[j] <= lin_q1[2*j];
      end
    end
  end

  for (genvar j = 0; j < Nodes3; j++) begin : g_upper
    if (2 * j + 1 < Nodes2) begin : g_pair
      always_ff @(posedge clk) begin
        if (setup_q[2]) node_q3[j] <= lin_min(node_q2[2*j], node_q2[2*j+1]);
      end
    end else begin : g_single
      always_ff @(posedge clk) begin
        if (setup_q[2]) node_q3[j] <= node_q2[2*j];
      end
    end
  end

  if (Nodes3 > 1) begin : g_root_pair
    assign lin_least = lin_min(node_q3[0], node_q3[1]);
  end else begin : g_root_single
    assign lin_least = node_q3[0];
  end

  always_ff @(posedge clk) begin
    if (setup_q[3]) s_ref_q <= (lin_least == LinNone) ? NoiseLinW'(1) : lin_least;
  end

  // Send the end-of-job slot
  always_comb begin
    read_back_in_flight = 1'b0;
    for (int i = 0; i < WbufRdLat; i++) begin
      read_back_in_flight = read_back_in_flight || meta_q[i].valid;
    end
  end

  assign dummy_pending = (state_q == BgStop) && !eoj_sent_q && !read_back_in_flight
                       && !slot_valid_q;

  // Expand the stored word
  assign word = hword_t'(rd_data_i);
  assign word_h = word.h;

  always_comb begin
    slot_next          = '0;
    slot_next.hdr.bg   = 1'b1;
    slot_next.hdr.ctx  = CtxW'(BgCtx);
    slot_next.hdr.bank = job_bank_q;
    slot_next.hdr.tag  = job_tag_q;
    slot_next_valid    = 1'b0;
    if (meta_q[WbufRdLat-1].valid) begin
      slot_next_valid        = 1'b1;
      slot_next.hdr.eoj      = meta_q[WbufRdLat-1].eoj;
      slot_next.hdr.tone     = meta_q[WbufRdLat-1].tone;
      slot_next.hdr.nstreams = word.nstreams;
      slot_next.s_ref        = s_ref_q;
      if (word.valid) begin
        slot_next.hdr.reason = word.reason;
        slot_next.tone_exp   = word.tone_exp;
        for (int r = 0; r < NUM_CHAINS; r++) begin
          for (int s = 0; s < NUM_STREAMS; s++) begin
            slot_next.h[MaxStreams*r+s].i =
                SampleW'($signed(word_h[HwordW*(2*(MaxStreams*r+s))+:HwordW]));
            slot_next.h[MaxStreams*r+s].q =
                SampleW'($signed(word_h[HwordW*(2*(MaxStreams*r+s)+1)+:HwordW]));
          end
        end
      end else begin
        slot_next.hdr.reason = reason_merge(word.reason, ReasonEstMissing);
      end
    end else if (dummy_pending) begin
      slot_next_valid     = 1'b1;
      slot_next.hdr.eoj   = 1'b1;
      slot_next.hdr.dummy = 1'b1;
      slot_next.hdr.tone  = next_tone_q[ToneW-1:0];
    end
  end

  // Register the slot
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
    end else if (soft_reset_i) begin
      slot_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= slot_next_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_next_valid) begin
      slot_hdr_q      <= slot_next.hdr;
      slot_tone_exp_q <= slot_next.tone_exp;
      slot_s_ref_q    <= slot_next.s_ref;
    end
  end

  // Register the built lanes
  for (genvar r = 0; r < MaxChains; r++) begin : g_chain
    for (genvar s = 0; s < MaxStreams; s++) begin : g_stream
      if (r < NUM_CHAINS && s < NUM_STREAMS) begin : g_built
        always_ff @(posedge clk) begin
          if (slot_next_valid) slot_h_q[MaxStreams*r+s] <= slot_next.h[MaxStreams*r+s];
        end
      end else begin : g_absent
        assign slot_h_q[MaxStreams*r+s] = '0;
      end
    end
  end

  // Sink unused fields
  logic unused_fields;
  assign unused_fields = ^{word.pad, bank_tag.clean, bank_tag.src_tag,
                           bank_tag.tone_count, bank_tag.ru_sel, bank_tag.policy,
                           bank_tag.nw_code, bank_tag.scale};

  assign slot_valid_o = slot_valid_q;
  assign bg_done_o = slot_valid_q && slot_hdr_q.eoj;

  always_comb begin
    slot_o          = '0;
    slot_o.hdr      = slot_hdr_q;
    slot_o.tone_exp = slot_tone_exp_q;
    slot_o.s_ref    = slot_s_ref_q;
    slot_o.h        = slot_h_q;
  end

endmodule
