// Channel-estimate ingest
module lgm_ingest
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_CHAINS    = 8,
    parameter int unsigned NUM_STREAMS   = 4,
    parameter int unsigned MAX_TONES     = 4096,
    parameter int unsigned NUM_RUS       = 16,
    parameter int unsigned WRITE_LATENCY = 64
) (
    input  logic                                                      clk,
    input  logic                                                      rst_ni,
    input  logic                                                      rst_ready_ni,
    input  logic                                                      soft_reset_i,
    input  logic                                                      s_axis_chest_tvalid,
    output logic                                                      s_axis_chest_tready,
    input  logic                        [ ChestDataW-1:0]             s_axis_chest_tdata,
    input  logic                        [ ChestUserW-1:0]             s_axis_chest_tuser,
    input  logic                                                      s_axis_chest_tlast,
    input  cfg_t                        [NumCtxSlots-1:0]             seq_all_ctx_cfg_i,
    input  logic                                                      seq_ingest_job_valid_i,
    output logic                                                      ingest_seq_job_ready_o,
    input  chest_job_t                                                seq_ingest_job_i,
    input  logic                        [    NumTags-1:0]             seq_ingest_later_tags_i,
    input  logic                                                      seq_ingest_desc_pending_i,
    input  logic                                                      seq_ingest_flush_i,
    output logic                                                      ingest_seq_done_o,
    output chest_status_t                                             ingest_seq_status_o,
    input  logic                                                      seq_ingest_bg_valid_i,
    output logic                                                      ingest_seq_bg_ready_o,
    input  bg_job_t                                                   seq_ingest_bg_job_i,
    input  logic                                                      seq_ingest_bg_abort_i,
    output logic                                                      ingest_seq_bg_done_o,
    output logic                                                      ingest_gram_valid_o,
    output lgm_front_pkg::ingest_gram_t                               ingest_gram_tone_o,
    output logic                                                      ingest_track_valid_o,
    output track_tap_t                                                ingest_track_tap_o,
    output logic                                                      ingest_wbuf_wr_valid_o,
    output logic                        [            0:0]             ingest_wbuf_wr_bank_o,
    output logic                        [      ToneW-1:0]             ingest_wbuf_wr_addr_o,
    output hword_t                                                    ingest_wbuf_wr_data_o,
    output logic                                                      ingest_wbuf_wr_eoj_o,
    output logic                                                      ingest_wbuf_rd_valid_o,
    output logic                        [            0:0]             ingest_wbuf_rd_bank_o,
    output logic                        [      ToneW-1:0]             ingest_wbuf_rd_addr_o,
    input  logic                        [      WordW-1:0]             wbuf_ingest_rd_data_i,
    input  bank_tag_t                   [   NumBanks-1:0]             wbuf_ingest_tag_i,
    output logic                                                      ingest_wbuf_tag_valid_o,
    output logic                        [            0:0]             ingest_wbuf_tag_bank_o,
    output logic                        [  MaxChains-1:0][ScaleW-1:0] ingest_wbuf_tag_scale_o,
    output noise_var_t                  [  MaxChains-1:0]             ingest_wbuf_tag_noise_o,
    output events_t                                                   ingest_events_o
);

  localparam int unsigned NumEntries = MaxChains * MaxStreams;
  localparam int unsigned NumLanes = NUM_CHAINS * NUM_STREAMS;
  localparam int unsigned ProductW = SampleW + ScaleW + 1;
  localparam int unsigned NormShiftW = 6;
  localparam logic [ToneCountW-1:0] ToneLimit = ToneCountW'(MAX_TONES);

  typedef enum logic [1:0] {
    StIdle,
    StSetup,
    StOpen,
    StExtra
  } state_e;

  // Slot fields
  typedef struct packed {
    logic                    detect;
    logic [BankW-1:0]        detect_bank;
    role_e                   role;
    logic [BankW-1:0]        bank;
    logic [CtxW-1:0]         ctx;
    logic [TagW-1:0]         tag;
    logic [ToneW-1:0]        tone;
    logic [ToneCountW-1:0]   tone_count;
    logic                    eoj;
    logic                    dummy;
    logic [ReasonCodeW-1:0]  reason;
    logic [StreamCountW-1:0] nstreams;
    logic [NoiseLinW-1:0]    s_ref;
  } slot_meta_t;

  // Check configuration
  if (NUM_CHAINS < 1 || NUM_CHAINS > MaxChains) begin : g_bad_chains
    $error("lgm_ingest: NUM_CHAINS must lie in 1..MaxChains");
  end
  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : g_bad_streams
    $error("lgm_ingest: NUM_STREAMS must lie in 1..MaxStreams");
  end

  // Round a product to Q15
  function automatic logic signed [SampleW-1:0] round_q15(input logic signed [ProductW-1:0] x);
    logic signed [ProductW-1:0] half;
    half = x >>> (SampleW - 2);
    return SampleW'((half + ProductW'(1)) >>> 1);
  endfunction

  state_e                                                state_q;
  chest_job_t                                            job_q;
  logic                        [         ToneCountW-1:0] pos_q;
  logic                                                  order_q;
  logic                                                  range_q;
  logic                                                  extra_q;
  logic                                                  eoj_sent_q;
  logic                                                  setup_start_q;

  logic                        [               TagW-1:0] beat_tag;
  logic                        [              ToneW-1:0] beat_index;
  logic                                                  job_tag_hit;
  logic                                                  later_hit;
  logic                                                  own_hit;
  logic                                                  successor_hit;
  logic                                                  compute_blocked;
  logic                                                  open_now;
  logic                                                  active_now;
  logic                        [         ToneCountW-1:0] tone_limit;
  logic                                                  is_tone;

  logic                                                  take_open;
  logic                                                  take_close;
  logic                                                  accept_own;
  logic                                                  drop_beat;
  logic                                                  close_by_tag;
  logic                                                  flush_close;
  logic                                                  finish;
  logic                                                  inject_tone;
  logic                                                  inject_dummy;
  chest_status_t                                         status_next;
  role_e                                                 finish_role;

  noise_var_t                                            noise_floor;
  logic                                                  setup_done;
  logic                        [          NoiseLinW-1:0] setup_s_ref;
  logic                        [   MaxChains*ScaleW-1:0] setup_scale;
  noise_var_t                  [          MaxChains-1:0] setup_noise_eff;

  logic                                                  slot_valid;
  slot_meta_t                                            slot_meta;
  hmat_t                                                 chest_h;

  logic                                                  valid_q1;
  slot_meta_t                                            meta_q1;
  logic                                                  valid_q2;
  slot_meta_t                                            meta_q2;
  hmat_t                                                 h_q2;
  logic                                                  valid_q3;
  slot_meta_t                                            meta_q3;
  logic                                                  valid_q4;
  slot_meta_t                                            meta_q4;
  logic                                                  valid_q5;
  // The verdict request fields are used only at the tap.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_meta_t                                            meta_q5;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                                  ru_hit;
  logic                        [                RuW-1:0] ru_index;
  ru_entry_t                                             ru_entry;
  logic                        [       StreamCountW-1:0] ru_streams;
  logic                        [        NUM_STREAMS-1:0] stream_keep_q2;

  logic                        [ 2*NumLanes*SampleW-1:0] norm_in;
  logic                        [ 2*NumLanes*SampleW-1:0] norm_out;
  logic signed                 [         NormShiftW-1:0] norm_shift;
  logic                                                  norm_zero;
  hmat_t                                                 hn;
  logic signed                 [           ToneExpW-1:0] tone_exp;
  logic                        [2*NumEntries*HwordW-1:0] hword_h;
  hword_t                                                hword;

  logic                                                  compute_in_flight;
  logic                                                  bg_allow;
  logic                                                  bg_busy;
  logic                                                  bg_slot_valid;
  lgm_front_pkg::ingest_gram_t                           bg_slot;
  lgm_front_pkg::ingest_gram_t                           main_slot;

  logic                                                  done_q;
  chest_status_t                                         status_q;
  logic                                                  dropped_q;
  logic                        [       NumMalformed-1:0] malformed_q;

  // Classify the presented beat
  assign beat_tag        = s_axis_chest_tuser[ToneW+:TagW];
  assign beat_index      = s_axis_chest_tuser[ToneW-1:0];
  assign job_tag_hit     = seq_ingest_job_valid_i && (beat_tag == seq_ingest_job_i.tag);
  assign later_hit       = seq_ingest_later_tags_i[beat_tag];
  assign own_hit         = beat_tag == job_q.tag;
  assign successor_hit   = !own_hit && (job_tag_hit || later_hit);
  assign compute_blocked = bg_busy && (seq_ingest_job_i.role == RoleCompute);

  assign open_now        = (state_q == StOpen) || ((state_q == StSetup) && setup_done);
  assign active_now      = open_now || (state_q == StExtra);
  assign tone_limit      = (job_q.tone_count > ToneLimit) ? ToneLimit : job_q.tone_count;
  assign is_tone         = open_now && (pos_q < tone_limit);

  // Decide the action
  always_comb begin
    take_open    = 1'b0;
    take_close   = 1'b0;
    accept_own   = 1'b0;
    drop_beat    = 1'b0;
    close_by_tag = 1'b0;
    if (s_axis_chest_tvalid && !soft_reset_i) begin
      if (state_q == StIdle) begin
        if (seq_ingest_job_valid_i) begin
          if (job_tag_hit) take_open = !compute_blocked;
          else if (later_hit) take_close = !compute_blocked;
          else drop_beat = !seq_ingest_desc_pending_i;
        end else if (!later_hit) begin
          drop_beat = !seq_ingest_desc_pending_i;
        end
      end else if (active_now && !seq_ingest_flush_i) begin
        if (own_hit) accept_own = 1'b1;
        else if (successor_hit) close_by_tag = 1'b1;
        else drop_beat = !seq_ingest_desc_pending_i;
      end
    end
  end

  // Close a flushed job
  assign flush_close = seq_ingest_flush_i && active_now && !soft_reset_i;

  assign inject_tone = accept_own && is_tone;
  assign finish = take_close || close_by_tag || flush_close || (accept_own && s_axis_chest_tlast);

  // Close with a dummy slot
  assign inject_dummy = take_close || (finish && !take_close && !eoj_sent_q && !inject_tone);

  // Hold TREADY low in reset, because the idle state would drop a presented beat.
  assign s_axis_chest_tready = rst_ready_ni && (accept_own || drop_beat);
  assign ingest_seq_job_ready_o = take_open || take_close;

  // Collect the framing status
  always_comb begin
    status_next               = '0;
    status_next.closed_by_tag = take_close || close_by_tag;
    if (!take_close && !flush_close) begin
      status_next.order_error = order_q;
      status_next.range_error = range_q;
      status_next.extra_beats = extra_q || (accept_own && !is_tone);
      status_next.watermark   = pos_q;
      if (inject_tone) begin
        status_next.watermark = pos_q + 1'b1;
        if (beat_index != pos_q[ToneW-1:0]) begin
          if ({1'b0, beat_index} < job_q.tone_count) status_next.order_error = 1'b1;
          else status_next.range_error = 1'b1;
        end
        status_next.early_last = s_axis_chest_tlast && (pos_q + 1'b1 < tone_limit);
      end
    end
  end

  assign finish_role = take_close ? seq_ingest_job_i.role : job_q.role;

  // Run the job state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      pos_q         <= '0;
      order_q       <= 1'b0;
      range_q       <= 1'b0;
      extra_q       <= 1'b0;
      eoj_sent_q    <= 1'b0;
      setup_start_q <= 1'b0;
      done_q        <= 1'b0;
      status_q      <= '0;
      dropped_q     <= 1'b0;
      malformed_q   <= '0;
    end else if (soft_reset_i) begin
      state_q       <= StIdle;
      pos_q         <= '0;
      order_q       <= 1'b0;
      range_q       <= 1'b0;
      extra_q       <= 1'b0;
      eoj_sent_q    <= 1'b0;
      setup_start_q <= 1'b0;
      done_q        <= 1'b0;
      status_q      <= '0;
      dropped_q     <= 1'b0;
      malformed_q   <= '0;
    end else begin
      setup_start_q <= take_open;
      done_q        <= finish;
      dropped_q     <= drop_beat;
      malformed_q   <= '0;

      if (finish) begin
        status_q <= status_next;
        if (finish_role != RoleDrop) begin
          malformed_q[MalChestOrder]  <= status_next.order_error;
          malformed_q[MalChestRange]  <= status_next.range_error;
          malformed_q[MalChestEarly]  <= status_next.early_last;
          malformed_q[MalChestExtra]  <= status_next.extra_beats;
          malformed_q[MalChestNoLast] <= status_next.closed_by_tag;
        end
      end

      if (take_open) begin
        state_q    <= StSetup;
        pos_q      <= '0;
        order_q    <= 1'b0;
        range_q    <= 1'b0;
        extra_q    <= 1'b0;
        eoj_sent_q <= 1'b0;
      end else if (finish) begin
        state_q <= StIdle;
      end else begin
        if (open_now && state_q == StSetup) state_q <= StOpen;
        if (accept_own) begin
          order_q <= status_next.order_error;
          range_q <= status_next.range_error;
          extra_q <= status_next.extra_beats;
        end
        if (inject_tone) begin
          pos_q <= pos_q + 1'b1;
          if (pos_q + 1'b1 == tone_limit) state_q <= StExtra;
        end
      end

      if (inject_tone && slot_meta.eoj) eoj_sent_q <= 1'b1;
    end
  end

  // Capture the job
  always_ff @(posedge clk) begin
    if (take_open || take_close) job_q <= seq_ingest_job_i;
  end

  // Compute the whitening constants
  always_comb begin
    noise_floor = '0;
    for (int slot = 0; slot < NumCtxSlots; slot++) begin
      if (job_q.ctx == CtxW'(slot)) noise_floor = seq_all_ctx_cfg_i[slot].noise_floor;
    end
  end

  lgm_ingest_setup #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_setup (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .soft_reset_i (soft_reset_i),
      .start_i      (setup_start_q),
      .chain_mask_i (job_q.chain_mask),
      .noise_var_i  (job_q.noise_var),
      .noise_floor_i(noise_floor),
      .done_o       (setup_done),
      .s_ref_o      (setup_s_ref),
      .scale_o      (setup_scale),
      .noise_eff_o  (setup_noise_eff)
  );

  // Write the bank tag
  assign ingest_wbuf_tag_valid_o = setup_done && (state_q == StSetup)
                                && (job_q.role == RoleCompute || job_q.role == RoleStoreH);
  assign ingest_wbuf_tag_bank_o = job_q.bank;
  assign ingest_wbuf_tag_scale_o = setup_scale;
  assign ingest_wbuf_tag_noise_o = setup_noise_eff;

  // Form the pipeline slot
  always_comb begin
    slot_valid            = inject_tone || inject_dummy;
    slot_meta             = '0;
    slot_meta.detect      = take_close ? seq_ingest_job_i.detect : job_q.detect;
    slot_meta.detect_bank = take_close ? seq_ingest_job_i.detect_bank : job_q.detect_bank;
    slot_meta.role        = take_close ? seq_ingest_job_i.role : job_q.role;
    slot_meta.bank        = take_close ? seq_ingest_job_i.bank : job_q.bank;
    slot_meta.ctx         = take_close ? seq_ingest_job_i.ctx : job_q.ctx;
    slot_meta.tag         = take_close ? seq_ingest_job_i.tag : job_q.tag;
    slot_meta.tone_count  = take_close ? seq_ingest_job_i.tone_count : job_q.tone_count;
    slot_meta.tone        = take_close ? '0 : pos_q[ToneW-1:0];
    slot_meta.eoj         = 1'b1;
    slot_meta.dummy       = 1'b1;
    if (inject_tone) begin
      slot_meta.eoj    = s_axis_chest_tlast || (pos_q + 1'b1 == tone_limit);
      slot_meta.dummy  = 1'b0;
      slot_meta.reason = (beat_index != pos_q[ToneW-1:0]) ? ReasonEstIndex : ReasonOk;
      slot_meta.s_ref  = setup_s_ref;
    end
  end

  assign chest_h = hmat_t'(s_axis_chest_tdata);

  // Look up the RU
  lgm_ru_lookup #(
      .NUM_RUS(NUM_RUS)
  ) u_ru_lookup (
      .clk    (clk),
      .en_i   (1'b1),
      .table_i(job_q.ru_table),
      .tone_i (pos_q[ToneW-1:0]),
      .hit_o  (ru_hit),
      .ru_o   (ru_index),
      .entry_o(ru_entry)
  );

  // Clamp the RU stream count
  // Compare after the increment, because at one stream a compare of streams_m1 with zero is
  // constant and fails lint.
  logic [StreamCountW-1:0] ru_streams_raw;

  assign ru_streams_raw = StreamCountW'(ru_entry.streams_m1) + StreamCountW'(1);
  assign ru_streams = (ru_streams_raw > StreamCountW'(NUM_STREAMS)) ? StreamCountW'(NUM_STREAMS)
      : ru_streams_raw;

  // Keep the streams of the tone's RU
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      stream_keep_q2[s] = ru_hit && !meta_q2.dummy && (StreamCountW'(s) < ru_streams);
    end
  end

  // Track pipeline valids
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      valid_q4 <= 1'b0;
      valid_q5 <= 1'b0;
    end else if (soft_reset_i) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      valid_q4 <= 1'b0;
      valid_q5 <= 1'b0;
    end else begin
      valid_q1 <= slot_valid;
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
      valid_q4 <= valid_q3;
      valid_q5 <= valid_q4;
    end
  end

  // Register the slot fields
  always_ff @(posedge clk) begin
    if (slot_valid) meta_q1 <= slot_meta;
    if (valid_q1) meta_q2 <= meta_q1;
  end

  // Count the RU streams
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      meta_q3 <= meta_q2;
      if (!meta_q2.dummy) begin
        meta_q3.nstreams <= ru_hit ? ru_streams : '0;
        meta_q3.reason   <= reason_merge(meta_q2.reason, ru_hit ? ReasonOk : ReasonNoRu);
      end
    end
  end

  // Build the chain and stream lanes
  // Entries that are not built are zero, which never limits the normalizer shift.
  for (genvar r = 0; r < MaxChains; r++) begin : g_chain
    for (genvar s = 0; s < MaxStreams; s++) begin : g_stream
      if (r < NUM_CHAINS && s < NUM_STREAMS) begin : g_built
        localparam int unsigned Entry = MaxStreams * r + s;
        localparam int unsigned Lane = NUM_STREAMS * r + s;

        cplx16_t                     h_lane_q1;
        cplx16_t                     h_lane_q2;
        logic    [1:0][ProductW-1:0] product_q2;
        cplx16_t                     hw_q3;

        // Register the entry
        always_ff @(posedge clk) begin
          if (slot_valid) h_lane_q1 <= (inject_tone && job_q.chain_mask[r]) ? chest_h[Entry] : '0;
        end

        // Hold the raw entry for the tap
        always_ff @(posedge clk) begin
          if (valid_q1) h_lane_q2 <= h_lane_q1;
        end

        // Whiten the entry
        always_ff @(posedge clk) begin
          if (valid_q1) begin
            product_q2[0] <= h_lane_q1.i * $signed({1'b0, setup_scale[ScaleW*r+:ScaleW]});
            product_q2[1] <= h_lane_q1.q * $signed({1'b0, setup_scale[ScaleW*r+:ScaleW]});
          end
        end

        // Round and mask streams
        always_ff @(posedge clk) begin
          if (valid_q2) begin
            if (stream_keep_q2[s]) begin
              hw_q3.i <= round_q15(product_q2[0]);
              hw_q3.q <= round_q15(product_q2[1]);
            end else begin
              hw_q3 <= '0;
            end
          end
        end

        assign h_q2[Entry]                        = stream_keep_q2[s] ? h_lane_q2 : '0;
        assign norm_in[2*SampleW*Lane+:2*SampleW] = hw_q3;
        assign hn[Entry]                          = norm_out[2*SampleW*Lane+:2*SampleW];
      end else begin : g_absent
        assign h_q2[MaxStreams*r+s] = '0;
        assign hn[MaxStreams*r+s]   = '0;
      end
    end
  end

  // Normalize the tone
  lgm_normalize #(
      .N (2 * NumLanes),
      .W (SampleW),
      .SW(NormShiftW)
  ) u_normalize (
      .clk    (clk),
      .x_i    (norm_in),
      .y_o    (norm_out),
      .shift_o(norm_shift),
      .zero_o (norm_zero)
  );

  always_ff @(posedge clk) begin
    if (valid_q3) meta_q4 <= meta_q3;
    if (valid_q4) meta_q5 <= meta_q4;
  end

  assign tone_exp = -ToneExpW'(norm_shift);

  // Assemble the Gram tone
  always_comb begin
    main_slot              = '0;
    main_slot.hdr.eoj      = meta_q5.eoj;
    main_slot.hdr.dummy    = meta_q5.dummy;
    main_slot.hdr.ctx      = meta_q5.ctx;
    main_slot.hdr.bank     = meta_q5.bank;
    main_slot.hdr.tag      = meta_q5.tag;
    main_slot.hdr.tone     = meta_q5.tone;
    main_slot.hdr.nstreams = meta_q5.nstreams;
    main_slot.hdr.reason   = meta_q5.reason;
    main_slot.tone_exp     = tone_exp;
    main_slot.s_ref        = meta_q5.s_ref;
    main_slot.h            = hn;
  end

  // Pack the long-delay word
  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      hword_h[HwordW*(2*e)+:HwordW]   = hn[e].i[HwordW-1:0];
      hword_h[HwordW*(2*e+1)+:HwordW] = hn[e].q[HwordW-1:0];
    end
    hword          = '0;
    hword.nstreams = meta_q5.nstreams;
    hword.reason   = meta_q5.reason;
    hword.valid    = !meta_q5.dummy;
    hword.tone_exp = tone_exp;
    hword.h        = hword_h;
  end

  assign ingest_wbuf_wr_valid_o = valid_q5 && (meta_q5.role == RoleStoreH) && !meta_q5.dummy;
  assign ingest_wbuf_wr_bank_o  = meta_q5.bank;
  assign ingest_wbuf_wr_addr_o  = meta_q5.tone;
  assign ingest_wbuf_wr_data_o  = hword;
  assign ingest_wbuf_wr_eoj_o   = valid_q5 && (meta_q5.role == RoleStoreH) && meta_q5.eoj;

  // Tap the masked raw channel after the RU lookup
  // The effective noise is read straight from the setup, which the next job changes no earlier
  // than seven cycles after this job's last tap beat.
  always_comb begin
    ingest_track_tap_o             = '0;
    ingest_track_tap_o.eoj         = meta_q2.eoj;
    ingest_track_tap_o.dummy       = meta_q2.dummy;
    ingest_track_tap_o.detect      = meta_q2.detect;
    ingest_track_tap_o.detect_bank = meta_q2.detect_bank;
    ingest_track_tap_o.role        = meta_q2.role;
    ingest_track_tap_o.bank        = meta_q2.bank;
    ingest_track_tap_o.ctx         = meta_q2.ctx;
    ingest_track_tap_o.tag         = meta_q2.tag;
    ingest_track_tap_o.tone        = meta_q2.tone;
    ingest_track_tap_o.tone_count  = meta_q2.tone_count;
    ingest_track_tap_o.h           = h_q2;
    if (!meta_q2.dummy) ingest_track_tap_o.noise_eff = setup_noise_eff;
  end

  assign ingest_track_valid_o = valid_q2 && (meta_q2.role != RoleDrop);

  // Hold off the background build
  assign compute_in_flight = (valid_q1 && meta_q1.role == RoleCompute)
                          || (valid_q2 && meta_q2.role == RoleCompute)
                          || (valid_q3 && meta_q3.role == RoleCompute)
                          || (valid_q4 && meta_q4.role == RoleCompute)
                          || (valid_q5 && meta_q5.role == RoleCompute);
  assign bg_allow = !compute_in_flight
                 && !(state_q != StIdle && job_q.role == RoleCompute)
                 && !(ingest_seq_job_ready_o && seq_ingest_job_i.role == RoleCompute);

  lgm_ingest_bg #(
      .NUM_CHAINS   (NUM_CHAINS),
      .NUM_STREAMS  (NUM_STREAMS),
      .WRITE_LATENCY(WRITE_LATENCY)
  ) u_bg (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .soft_reset_i(soft_reset_i),
      .allow_i     (bg_allow),
      .bg_valid_i  (seq_ingest_bg_valid_i),
      .bg_ready_o  (ingest_seq_bg_ready_o),
      .bg_job_i    (seq_ingest_bg_job_i),
      .abort_i     (seq_ingest_bg_abort_i),
      .bg_done_o   (ingest_seq_bg_done_o),
      .busy_o      (bg_busy),
      .tag_i       (wbuf_ingest_tag_i),
      .rd_valid_o  (ingest_wbuf_rd_valid_o),
      .rd_bank_o   (ingest_wbuf_rd_bank_o),
      .rd_addr_o   (ingest_wbuf_rd_addr_o),
      .rd_data_i   (wbuf_ingest_rd_data_i),
      .slot_valid_o(bg_slot_valid),
      .slot_o      (bg_slot)
  );

  // Merge compute and background tones
  assign ingest_gram_valid_o = (valid_q5 && meta_q5.role == RoleCompute) || bg_slot_valid;
  assign ingest_gram_tone_o  = bg_slot_valid ? bg_slot : main_slot;

  // Report framing and events
  assign ingest_seq_done_o   = done_q;
  assign ingest_seq_status_o = status_q;

  // Sink unused fields
  logic unused_inputs;
  assign unused_inputs = ^{ru_index, ru_entry.valid, ru_entry.reserved, ru_entry.bits_m1,
                           ru_entry.length_m1, ru_entry.start, norm_zero, meta_q5.tone_count};

  always_comb begin
    ingest_events_o               = '0;
    ingest_events_o.chest_dropped = dropped_q;
    ingest_events_o.malformed     = malformed_q;
  end

endmodule
