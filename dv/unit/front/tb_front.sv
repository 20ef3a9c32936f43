// Front-end unit testbench
module tb_front
  import lgm_pkg::*;
  import lgm_front_pkg::*;
#(
    parameter int unsigned NUM_CHAINS  = 8,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned MAX_TONES   = 4096,
    parameter int unsigned NUM_RUS     = 16
);

  localparam int unsigned WriteLatency = 6;
  localparam int unsigned MaxItems = 16384;
  localparam int unsigned BankDepth = 4096;
  localparam int unsigned IdleLimit = 64;
  localparam int unsigned CycleLimit = 400000;
  localparam int LaterWindow = 3;

  logic clk;
  logic rst_n;
  logic soft_reset;
  int cycle;

  // Stimulus from the case folder
  string case_dir;
  int num_beats;
  int num_jobs;
  int num_bg;
  int num_direct;
  int desc_pending_until;
  int soft_reset_at;
  int restart_job;
  int reset_beat;
  int ready_in_reset;
  int ready_in_hard_reset;
  logic [ChestDataW-1:0] beat_data[MaxItems];
  logic [ChestUserW-1:0] beat_user[MaxItems];
  logic beat_last[MaxItems];
  int beat_gap[MaxItems];
  chest_job_t job_list[256];
  bg_job_t bg_list[8];
  int bg_after[8];
  int bg_abort_delay[8];
  cfg_t [NumCtxSlots-1:0] ctx_cfg;
  lgm_front_pkg::ingest_gram_t direct_list[MaxItems];
  int direct_gap[MaxItems];

  // DUT connections
  logic chest_tvalid;
  logic chest_tready;
  logic [ChestDataW-1:0] chest_tdata;
  logic [ChestUserW-1:0] chest_tuser;
  logic chest_tlast;
  logic reset_probe;
  logic [ChestUserW-1:0] probe_user;
  logic job_valid;
  logic job_ready;
  chest_job_t job;
  logic [NumTags-1:0] later_tags;
  logic desc_pending;
  logic done;
  chest_status_t status;
  logic bg_valid;
  logic bg_ready;
  bg_job_t bg_job;
  logic bg_abort;
  logic bg_done;
  logic ingest_valid;
  lgm_front_pkg::ingest_gram_t ingest_tone;
  logic gram_in_valid;
  lgm_front_pkg::ingest_gram_t gram_in_tone;
  logic tap_valid;
  track_tap_t tap;
  logic wr_valid;
  logic [0:0] wr_bank;
  logic [ToneW-1:0] wr_addr;
  hword_t wr_data;
  logic wr_eoj;
  logic rd_valid;
  logic [0:0] rd_bank;
  logic [ToneW-1:0] rd_addr;
  logic [WordW-1:0] rd_data;
  bank_tag_t [NumBanks-1:0] bank_tags;
  logic tag_valid;
  logic [0:0] tag_bank;
  logic [MaxChains-1:0][ScaleW-1:0] tag_scale;
  noise_var_t [MaxChains-1:0] tag_noise;
  events_t ingest_events;
  logic inv_valid;
  gram_inv_t inv_blocks;
  logic q_valid;
  gram_q_t q_out;
  events_t gram_events;

  // Driver state
  int beat_ptr;
  int gap_left;
  int job_ptr;
  int bg_ptr;
  int bg_busy;
  int done_count;
  int abort_at;
  int direct_ptr;
  int direct_left;
  logic direct_valid;
  int idle_cycles;
  int dropped_count;
  int sat_count;
  int malformed_count[NumMalformed];
  logic [WordW-1:0] bank_mem[NumBanks][BankDepth];
  logic rd_valid_q[1:WbufRdLat];
  logic [0:0] rd_bank_q[1:WbufRdLat];
  logic [ToneW-1:0] rd_addr_q[1:WbufRdLat];

  // Output files
  int f_accept;
  int f_handshake;
  int f_done;
  int f_tap;
  int f_gin;
  int f_inv;
  int f_q;
  int f_wr;
  int f_tag;
  int f_rd;
  int f_bg;
  int f_events;
  int f_sat;

  lgm_ingest #(
      .NUM_CHAINS   (NUM_CHAINS),
      .NUM_STREAMS  (NUM_STREAMS),
      .MAX_TONES    (MAX_TONES),
      .NUM_RUS      (NUM_RUS),
      .WRITE_LATENCY(WriteLatency)
  ) u_ingest (
      .clk                      (clk),
      .rst_ni                   (rst_n),
      .rst_ready_ni             (rst_n),
      .soft_reset_i             (soft_reset),
      .s_axis_chest_tvalid      (chest_tvalid || reset_probe),
      .s_axis_chest_tready      (chest_tready),
      .s_axis_chest_tdata       (chest_tdata),
      .s_axis_chest_tuser       (reset_probe ? probe_user : chest_tuser),
      .s_axis_chest_tlast       (chest_tlast),
      .seq_all_ctx_cfg_i        (ctx_cfg),
      .seq_ingest_job_valid_i   (job_valid),
      .ingest_seq_job_ready_o   (job_ready),
      .seq_ingest_job_i         (job),
      .seq_ingest_later_tags_i  (later_tags),
      .seq_ingest_desc_pending_i(desc_pending),
      .seq_ingest_flush_i       (1'b0),
      .ingest_seq_done_o        (done),
      .ingest_seq_status_o      (status),
      .seq_ingest_bg_valid_i    (bg_valid),
      .ingest_seq_bg_ready_o    (bg_ready),
      .seq_ingest_bg_job_i      (bg_job),
      .seq_ingest_bg_abort_i    (bg_abort),
      .ingest_seq_bg_done_o     (bg_done),
      .ingest_gram_valid_o      (ingest_valid),
      .ingest_gram_tone_o       (ingest_tone),
      .ingest_track_valid_o     (tap_valid),
      .ingest_track_tap_o       (tap),
      .ingest_wbuf_wr_valid_o   (wr_valid),
      .ingest_wbuf_wr_bank_o    (wr_bank),
      .ingest_wbuf_wr_addr_o    (wr_addr),
      .ingest_wbuf_wr_data_o    (wr_data),
      .ingest_wbuf_wr_eoj_o     (wr_eoj),
      .ingest_wbuf_rd_valid_o   (rd_valid),
      .ingest_wbuf_rd_bank_o    (rd_bank),
      .ingest_wbuf_rd_addr_o    (rd_addr),
      .wbuf_ingest_rd_data_i    (rd_data),
      .wbuf_ingest_tag_i        (bank_tags),
      .ingest_wbuf_tag_valid_o  (tag_valid),
      .ingest_wbuf_tag_bank_o   (tag_bank),
      .ingest_wbuf_tag_scale_o  (tag_scale),
      .ingest_wbuf_tag_noise_o  (tag_noise),
      .ingest_events_o          (ingest_events)
  );

  lgm_gram #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_gram (
      .clk                (clk),
      .rst_ni             (rst_n),
      .soft_reset_i       (soft_reset),
      .seq_all_ctx_cfg_i  (ctx_cfg),
      .ingest_gram_valid_i(gram_in_valid),
      .ingest_gram_tone_i (gram_in_tone),
      .gram_inv_valid_o   (inv_valid),
      .gram_inv_blocks_o  (inv_blocks),
      .gram_wgen_valid_o  (q_valid),
      .gram_wgen_q_o      (q_out),
      .gram_events_o      (gram_events)
  );

  // Bind the unit checkers
  bind lgm_ingest lgm_ingest_checker #(.WRITE_LATENCY(WRITE_LATENCY)) u_ingest_checker (.*);
  bind lgm_gram lgm_gram_checker u_gram_checker (.*);

  // Feed the Gram unit from ingest or straight from the case
  assign gram_in_valid = (num_direct > 0) ? direct_valid : ingest_valid;
  assign gram_in_tone  = (num_direct > 0) ? direct_list[direct_ptr] : ingest_tone;

  // Present jobs in order, later tags are all jobs behind the presented one
  always_comb begin
    job_valid  = 1'b0;
    job        = '0;
    later_tags = '0;
    if (job_ptr < num_jobs) begin
      job = job_list[job_ptr];
      job_valid = !(bg_busy != 0 && job_list[job_ptr].role == RoleCompute);

      // A job that is held back is still an accepted packet
      if (!job_valid) later_tags[job_list[job_ptr].tag] = 1'b1;
      for (int j = job_ptr + 1; j < num_jobs && j <= job_ptr + LaterWindow; j++) begin
        later_tags[job_list[j].tag] = 1'b1;
      end
    end
  end

  assign desc_pending = cycle < desc_pending_until;
  assign bg_valid = (bg_ptr < num_bg) && (bg_busy == 0) && (done_count > bg_after[bg_ptr]);
  assign bg_job = bg_list[bg_ptr];
  assign bg_abort = (abort_at >= 0) && (cycle == abort_at);
  assign rd_data      = rd_valid_q[WbufRdLat] ?
      bank_mem[rd_bank_q[WbufRdLat]][rd_addr_q[WbufRdLat]] : '0;

  // Load the case
  initial begin
    int fd;
    int code;
    cfg_t cfg_line;
    string name;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("tb_front: FAIL no +case given");
      $finish;
    end
    num_beats = 0;
    num_jobs = 0;
    num_bg = 0;
    num_direct = 0;
    desc_pending_until = 0;
    soft_reset_at = -1;

    fd = $fopen({case_dir, "/meta.txt"}, "r");
    code = $fscanf(fd, "%d %d %d\n", desc_pending_until, soft_reset_at, restart_job);
    $fclose(fd);

    fd = $fopen({case_dir, "/cfg.hex"}, "r");
    for (int s = 0; s < NumCtxSlots; s++) begin
      code = $fscanf(fd, "%h\n", cfg_line);
      ctx_cfg[s] = cfg_line;
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/beats.hex"}, "r");
    while ($fscanf(
        fd,
        "%d %h %d %h\n",
        beat_gap[num_beats],
        beat_user[num_beats],
        beat_last[num_beats],
        beat_data[num_beats]
    ) == 4) begin
      num_beats++;
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/jobs.hex"}, "r");
    while ($fscanf(fd, "%h\n", job_list[num_jobs]) == 1) num_jobs++;
    $fclose(fd);

    fd = $fopen({case_dir, "/bg.hex"}, "r");
    while ($fscanf(
        fd, "%d %d %h\n", bg_after[num_bg], bg_abort_delay[num_bg], bg_list[num_bg]
    ) == 3) begin
      num_bg++;
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/direct.hex"}, "r");
    if (fd != 0) begin
      while ($fscanf(
          fd, "%d %h\n", direct_gap[num_direct], direct_list[num_direct]
      ) == 2) begin
        num_direct++;
      end
      $fclose(fd);
    end

    name = case_dir;
    $display("tb_front: case %s, %0d beats, %0d jobs, %0d background jobs, %0d direct tones", name,
             num_beats, num_jobs, num_bg, num_direct);

    f_accept    = $fopen({case_dir, "/out_accept.txt"}, "w");
    f_handshake = $fopen({case_dir, "/out_handshake.txt"}, "w");
    f_done      = $fopen({case_dir, "/out_done.txt"}, "w");
    f_tap       = $fopen({case_dir, "/out_tap.txt"}, "w");
    f_gin       = $fopen({case_dir, "/out_gin.txt"}, "w");
    f_inv       = $fopen({case_dir, "/out_inv.txt"}, "w");
    f_q         = $fopen({case_dir, "/out_q.txt"}, "w");
    f_wr        = $fopen({case_dir, "/out_wr.txt"}, "w");
    f_tag       = $fopen({case_dir, "/out_tag.txt"}, "w");
    f_rd        = $fopen({case_dir, "/out_rd.txt"}, "w");
    f_bg        = $fopen({case_dir, "/out_bg.txt"}, "w");
    f_events    = $fopen({case_dir, "/out_events.txt"}, "w");
    f_sat       = $fopen({case_dir, "/out_sat.txt"}, "w");
  end

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Present a beat of no job while rst_ni is low, which the idle state would drop if it could
  initial begin
    rst_n = 1'b0;
    reset_probe = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    reset_probe <= 1'b0;
  end

  always_comb begin
    probe_user = '0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      if (!later_tags[t] && !(job_valid && (job.tag == TagW'(t)))) probe_user[ToneW+:TagW] = TagW'(t);
    end
  end

  always @(posedge clk) begin
    if (!rst_n && chest_tready) ready_in_hard_reset <= ready_in_hard_reset + 1;
  end

  assign soft_reset = (soft_reset_at >= 0) && (cycle >= soft_reset_at)
                   && (cycle < soft_reset_at + SoftResetCycles);

  // Drive the stimulus and record every output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle         <= 0;
      chest_tvalid  <= 1'b0;
      chest_tdata   <= '0;
      chest_tuser   <= '0;
      chest_tlast   <= 1'b0;
      beat_ptr      <= 0;
      gap_left      <= 0;
      job_ptr       <= 0;
      bg_ptr        <= 0;
      bg_busy       <= 0;
      done_count    <= 0;
      abort_at      <= -1;
      direct_ptr    <= 0;
      direct_left   <= 0;
      direct_valid  <= 1'b0;
      idle_cycles   <= 0;
      dropped_count <= 0;
      sat_count     <= 0;
      bank_tags     <= '0;
      for (int i = 1; i <= WbufRdLat; i++) rd_valid_q[i] <= 1'b0;
      for (int m = 0; m < NumMalformed; m++) malformed_count[m] <= 0;
    end else begin
      int   next_ptr;
      int   next_gap;
      logic next_valid;
      cycle <= cycle + 1;

      // Estimate beats
      next_ptr   = beat_ptr;
      next_gap   = gap_left;
      next_valid = chest_tvalid;
      if (chest_tvalid && chest_tready) begin
        $fdisplay(f_accept, "%0d %0d", cycle, beat_ptr);
        next_ptr   = beat_ptr + 1;
        next_valid = 1'b0;
        next_gap   = (next_ptr < num_beats) ? beat_gap[next_ptr] : 0;
      end else if (!chest_tvalid && beat_ptr == 0 && cycle == 0) begin
        next_gap = (num_beats > 0) ? beat_gap[0] : 0;
      end
      if (!next_valid && next_ptr < num_beats) begin
        if (next_gap == 0) begin
          next_valid = 1'b1;
          chest_tdata <= beat_data[next_ptr];
          chest_tuser <= beat_user[next_ptr];
          chest_tlast <= beat_last[next_ptr];
        end else begin
          next_gap = next_gap - 1;
        end
      end
      beat_ptr <= next_ptr;
      gap_left <= next_gap;
      chest_tvalid <= next_valid;

      // Restart the job list on a soft reset, as a sequencer would
      if (soft_reset && (chest_tready || job_ready || bg_ready))
        ready_in_reset <= ready_in_reset + 1;
      if (soft_reset && cycle == soft_reset_at) job_ptr <= restart_job;
      if (soft_reset) reset_beat <= next_ptr;

      // Jobs and background jobs
      if (job_valid && job_ready) begin
        $fdisplay(f_handshake, "%0d %0d", cycle, job_ptr);
        if (job.role == RoleCompute || job.role == RoleStoreH) begin
          bank_tags[job.bank] <= '0;
          bank_tags[job.bank].chain_mask <= job.chain_mask;
        end
        job_ptr <= job_ptr + 1;
      end
      if (done) begin
        $fdisplay(f_done, "%0d %h", cycle, status);
        done_count <= done_count + 1;
      end
      if (bg_valid && bg_ready) begin
        $fdisplay(f_bg, "%0d take %0d", cycle, bg_ptr);
        bg_busy  <= 1;
        abort_at <= (bg_abort_delay[bg_ptr] >= 0) ? cycle + bg_abort_delay[bg_ptr] : -1;
      end
      if (bg_abort) $fdisplay(f_bg, "%0d abort", cycle);
      if (bg_done) begin
        $fdisplay(f_bg, "%0d done", cycle);
        bg_busy  <= 0;
        bg_ptr   <= bg_ptr + 1;
        abort_at <= -1;
      end

      // Bank model
      if (tag_valid) begin
        $fdisplay(f_tag, "%0d %0d %h %h", cycle, tag_bank, tag_scale, tag_noise);
        bank_tags[tag_bank].scale <= tag_scale;
        bank_tags[tag_bank].noise_eff <= tag_noise;
      end
      if (wr_valid || wr_eoj) begin
        $fdisplay(f_wr, "%0d %0d %0d %0d %h %0d", cycle, wr_bank, wr_addr, wr_eoj, wr_data,
                  wr_valid);
        if (wr_valid) bank_mem[wr_bank][wr_addr] <= wr_data;
      end
      if (rd_valid) $fdisplay(f_rd, "%0d %0d %0d", cycle, rd_bank, rd_addr);
      rd_valid_q[1] <= rd_valid;
      rd_bank_q[1]  <= rd_bank;
      rd_addr_q[1]  <= rd_addr;
      for (int i = 2; i <= WbufRdLat; i++) begin
        rd_valid_q[i] <= rd_valid_q[i-1];
        rd_bank_q[i]  <= rd_bank_q[i-1];
        rd_addr_q[i]  <= rd_addr_q[i-1];
      end

      // Direct Gram input
      if (num_direct > 0) begin
        if (direct_valid) begin
          direct_valid <= 1'b0;
          direct_ptr   <= direct_ptr + 1;
          direct_left  <= (direct_ptr + 1 < num_direct) ? direct_gap[direct_ptr+1] : 0;
        end else if (direct_ptr < num_direct) begin
          if (direct_left == 0) direct_valid <= 1'b1;
          else direct_left <= direct_left - 1;
        end
      end

      // Outputs
      if (tap_valid) $fdisplay(f_tap, "%0d %h", cycle, tap);
      if (gram_in_valid) $fdisplay(f_gin, "%0d %h", cycle, gram_in_tone);
      if (inv_valid) $fdisplay(f_inv, "%0d %h", cycle, inv_blocks);
      if (q_valid) $fdisplay(f_q, "%0d %h", cycle, q_out);
      if (soft_reset) dropped_count <= 0;
      else if (ingest_events.chest_dropped) dropped_count <= dropped_count + 1;
      if (gram_events.sat[UnitGram]) begin
        sat_count <= sat_count + 1;
        $fdisplay(f_sat, "%0d", cycle);
      end
      for (int m = 0; m < NumMalformed; m++) begin
        if (soft_reset) malformed_count[m] <= 0;
        else if (ingest_events.malformed[m]) malformed_count[m] <= malformed_count[m] + 1;
      end

      // Stop when the stimulus is spent and the pipes are quiet
      if (chest_tvalid || ingest_valid || inv_valid || q_valid || tap_valid || direct_valid
          || bg_busy != 0 || rd_valid || wr_valid) begin
        idle_cycles <= 0;
      end else begin
        idle_cycles <= idle_cycles + 1;
      end
      if ((idle_cycles > IdleLimit && beat_ptr >= num_beats && direct_ptr >= num_direct
           && bg_ptr >= num_bg) || cycle > CycleLimit || (idle_cycles > 4 * IdleLimit)) begin
        $fdisplay(f_events, "cycles %0d", cycle);
        $fdisplay(f_events, "beats_left %0d", num_beats - beat_ptr);
        $fdisplay(f_events, "jobs_left %0d", num_jobs - job_ptr);
        $fdisplay(f_events, "bg_left %0d", num_bg - bg_ptr);
        $fdisplay(f_events, "dropped %0d", dropped_count);
        $fdisplay(f_events, "reset_beat %0d", reset_beat);
        $fdisplay(f_events, "ready_in_reset %0d", ready_in_reset);
        $fdisplay(f_events, "ready_in_hard_reset %0d", ready_in_hard_reset);
        $fdisplay(f_events, "sat %0d", sat_count);
        $fdisplay(f_events, "ingest_sat %0d", 0 + ingest_events.sat[UnitIngest]);
        for (int m = 0; m < NumMalformed; m++) begin
          $fdisplay(f_events, "malformed%0d %0d", m, malformed_count[m]);
        end
        $fclose(f_events);
        $fclose(f_accept);
        $fclose(f_handshake);
        $fclose(f_done);
        $fclose(f_tap);
        $fclose(f_gin);
        $fclose(f_inv);
        $fclose(f_q);
        $fclose(f_wr);
        $fclose(f_tag);
        $fclose(f_rd);
        $fclose(f_bg);
        $fclose(f_sat);
        $display("tb_front: simulation ended at cycle %0d", cycle);
        $finish;
      end
    end
  end

endmodule
