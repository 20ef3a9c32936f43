// Weight generator
module lgm_wgen
  import lgm_pkg::*;
  import lgm_wgen_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned Q_DELAY = QDelay
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input cfg_t [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
    input logic gram_wgen_valid_i,
    input gram_q_t gram_wgen_q_i,
    input logic inv_wgen_valid_i,
    input inv_out_t inv_wgen_r_i,
    output logic wgen_wbuf_wr_valid_o,
    output logic [BankW-1:0] wgen_wbuf_wr_bank_o,
    output logic [ToneW-1:0] wgen_wbuf_wr_addr_o,
    output wword_t wgen_wbuf_wr_data_o,
    output logic wgen_wbuf_wr_eoj_o,
    output logic wgen_wbuf_wr_dummy_o,
    output logic [TagW-1:0] wgen_wbuf_wr_tag_o,
    output events_t wgen_events_o
);

  localparam int unsigned QWordW = $bits(gram_q_t);
  localparam int unsigned PtrW = $clog2(Q_DELAY);
  localparam int unsigned Stages = WgenLatency;
  localparam int signed NegMax = 2 ** (InvW - 1) - 1;

  // Check configuration
  if (Q_DELAY < 2 || Q_DELAY > QDelayBudget) begin : g_bad_delay
    $error("lgm_wgen: Q_DELAY must lie in 2..QDelayBudget");
  end
  if (NUM_CHAINS < 1 || NUM_CHAINS > MaxChains || NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams)
  begin : g_bad_size
    $error("lgm_wgen: NUM_CHAINS or NUM_STREAMS out of range");
  end

  // Q delay line

  logic    [   PtrW-1:0] q_wr_ptr;
  logic    [   PtrW-1:0] q_rd_ptr;
  logic    [Q_DELAY-1:0] q_valid_line;
  logic    [ QWordW-1:0] q_word;
  gram_q_t               q_delayed;
  logic                  q_delayed_valid;

  // Advance the ring pointers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      q_wr_ptr <= '0;
      q_rd_ptr <= PtrW'(1);
    end else if (soft_reset_i) begin
      q_wr_ptr <= '0;
      q_rd_ptr <= PtrW'(1);
    end else begin
      q_wr_ptr <= (q_wr_ptr == PtrW'(Q_DELAY - 1)) ? '0 : q_wr_ptr + PtrW'(1);
      q_rd_ptr <= (q_rd_ptr == PtrW'(Q_DELAY - 1)) ? '0 : q_rd_ptr + PtrW'(1);
    end
  end

  // Track valid entries
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_line <= '0;
    end else if (soft_reset_i) begin
      q_valid_line <= '0;
    end else begin
      q_valid_line <= {q_valid_line[Q_DELAY-2:0], gram_wgen_valid_i};
    end
  end

  lgm_ram_1r1w #(
      .DEPTH(Q_DELAY),
      .WIDTH(QWordW)
  ) u_q_delay (
      .clk    (clk),
      .we_i   (gram_wgen_valid_i),
      .waddr_i(q_wr_ptr),
      .wdata_i(gram_wgen_q_i),
      .re_i   (1'b1),
      .raddr_i(q_rd_ptr),
      .rdata_o(q_word)
  );

  assign q_delayed       = gram_q_t'(q_word);
  assign q_delayed_valid = q_valid_line[Q_DELAY-1];

  // Join R and Q

  tone_hdr_t                       hdr;
  logic      [MaxStreams*InvW-1:0] diag_flat;
  logic                            join_ok;
  logic                            orphan;
  logic                            blank;
  logic      [   StreamCountW-1:0] active;

  assign hdr = inv_wgen_r_i.hdr;
  assign diag_flat = inv_wgen_r_i.diag;
  assign join_ok = q_delayed_valid
      && (q_delayed.hdr.tone == hdr.tone)
      && (q_delayed.hdr.tag == hdr.tag)
      && (q_delayed.hdr.dummy == hdr.dummy);
  assign orphan = q_delayed_valid && !inv_wgen_valid_i;
  assign active = (hdr.nstreams > StreamCountW'(NUM_STREAMS)) ? StreamCountW'(NUM_STREAMS)
      : hdr.nstreams;
  assign blank = hdr.dummy || inv_wgen_r_i.invalid || !join_ok || (active == '0);

  cplx24_t [MaxStreams-1:0][MaxStreams-1:0] r_full;
  cplx16_t [ MaxChains-1:0][MaxStreams-1:0] h_masked;
  logic                                     conj_sat;

  // Expand R to Hermitian
  // Negating the most negative imaginary part saturates, and the tone is reported saturated.
  always_comb begin
    conj_sat = 1'b0;
    for (int k = 0; k < MaxStreams; k++) begin
      for (int l = 0; l < MaxStreams; l++) begin
        r_full[k][l] = '0;
      end
    end
    for (int k = 0; k < MaxStreams; k++) begin
      for (int l = 0; l < MaxStreams; l++) begin
        int j;
        j = (k < l) ? off_index(k, l) : off_index(l, k);
        if (k == l) begin
          r_full[k][l].i = diag_flat[InvW*k+:InvW];
        end else if (k < l) begin
          r_full[k][l] = inv_wgen_r_i.off[j];
        end else begin
          r_full[k][l].i = inv_wgen_r_i.off[j].i;
          if (inv_wgen_r_i.off[j].q == -(2 ** (InvW - 1))) begin
            r_full[k][l].q = InvW'(NegMax);
            if (!blank && k < 32'(active)) conj_sat = 1'b1;
          end else begin
            r_full[k][l].q = -inv_wgen_r_i.off[j].q;
          end
        end
        if (blank || k >= 32'(active)) r_full[k][l] = '0;
      end
    end
  end

  // Mask the channel
  always_comb begin
    for (int r = 0; r < MaxChains; r++) begin
      for (int l = 0; l < MaxStreams; l++) begin
        h_masked[r][l] = q_delayed.h[MaxStreams*r+l];
        if (r >= NUM_CHAINS || l >= 32'(active)) h_masked[r][l] = '0;
      end
    end
  end

  // Off-diagonal index, k < l
  function automatic int off_index(input int k, input int l);
    int index;
    index = 0;
    for (int a = 0; a < MaxStreams; a++) begin
      for (int b = a + 1; b < MaxStreams; b++) begin
        if (a == k && b == l) return index;
        index++;
      end
    end
    return 0;
  endfunction

  // Stage 1 capture

  cplx24_t     [MaxStreams-1:0][MaxStreams-1:0] r_q1;
  cplx16_t     [ MaxChains-1:0][MaxStreams-1:0] h_q1;
  logic signed [     WExpW-1:0]                 exp_base_q1;

  // Register R
  for (genvar k = 0; k < MaxStreams; k++) begin : g_r_row
    for (genvar l = 0; l < MaxStreams; l++) begin : g_r_col
      if (k < NUM_STREAMS && l < NUM_STREAMS) begin : g_built
        cplx24_t entry_q1;

        always_ff @(posedge clk) begin
          if (inv_wgen_valid_i) entry_q1 <= r_full[k][l];
        end

        assign r_q1[k][l] = entry_q1;
      end else begin : g_zero
        logic unused_entry;

        assign unused_entry = ^r_full[k][l];
        assign r_q1[k][l]   = '0;
      end
    end
  end

  // Register the channel
  for (genvar r = 0; r < MaxChains; r++) begin : g_h_chain
    for (genvar l = 0; l < MaxStreams; l++) begin : g_h_stream
      if (r < NUM_CHAINS && l < NUM_STREAMS) begin : g_built
        cplx16_t entry_q1;

        always_ff @(posedge clk) begin
          if (inv_wgen_valid_i) entry_q1 <= h_masked[r][l];
        end

        assign h_q1[r][l] = entry_q1;
      end else begin : g_zero
        logic unused_entry;

        assign unused_entry = ^h_masked[r][l];
        assign h_q1[r][l]   = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (inv_wgen_valid_i) begin
      exp_base_q1 <= WExpW'(inv_wgen_r_i.exponent) - WExpW'(q_delayed.tone_exp) + WExpW'(4);
    end
  end

  // Slot control
  typedef struct packed {
    tone_hdr_t               hdr;
    logic                    blank;
    logic                    join_fail;
    logic [StreamCountW-1:0] active;
    logic                    ill_cond;
    logic                    det_floored;
    logic                    sat;
  } slot_t;

  logic  [Stages-1:1] valid_q;
  logic  [Stages-1:1] orphan_q;
  slot_t              slot_in;
  slot_t [Stages-1:1] slot_q;

  assign slot_in = '{
          hdr: hdr,
          blank: blank,
          join_fail: !join_ok,
          active: active,
          ill_cond: inv_wgen_r_i.ill_cond && !blank,
          det_floored: inv_wgen_r_i.det_floored && !blank,
          sat: conj_sat || !join_ok
      };

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      orphan_q <= '0;
    end else if (soft_reset_i) begin
      valid_q  <= '0;
      orphan_q <= '0;
    end else begin
      valid_q  <= {valid_q[Stages-2:1], inv_wgen_valid_i};
      orphan_q <= {orphan_q[Stages-2:1], orphan};
    end
  end

  always_ff @(posedge clk) begin
    slot_q[1] <= slot_in;
    for (int s = 2; s < Stages; s++) slot_q[s] <= slot_q[s-1];
  end

  // Weight products

  cplxw_t      [MaxStreams*MaxChains-1:0]                w_q9;
  logic signed [                ExpW-1:0]                exponent_q9;
  logic                                                  exp_sat_q9;
  logic        [          MaxStreams-1:0][RowShiftW-1:0] row_shift_q9;

  lgm_wgen_weights #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_weights (
      .clk           (clk),
      .r_q1_i        (r_q1),
      .h_q1_i        (h_q1),
      .exp_base_q1_i (exp_base_q1),
      .w_q9_o        (w_q9),
      .exponent_q9_o (exponent_q9),
      .exp_sat_q9_o  (exp_sat_q9),
      .row_shift_q9_o(row_shift_q9)
  );

  // Delay the weights
  // The stream path takes two more stages to subtract.
  cplxw_t      [MaxStreams*MaxChains-1:0] w_q11;
  logic signed [                ExpW-1:0] exponent_q10;
  logic signed [                ExpW-1:0] exponent_q11;
  logic                                   exp_sat_q10;
  logic                                   exp_sat_q11;

  for (genvar n = 0; n < MaxStreams * MaxChains; n++) begin : g_w_hold
    if (n / MaxChains < NUM_STREAMS && n % MaxChains < NUM_CHAINS) begin : g_built
      cplxw_t weight_q10;
      cplxw_t weight_q11;

      always_ff @(posedge clk) begin
        if (valid_q[Stages-3]) weight_q10 <= w_q9[n];
        if (valid_q[Stages-2]) weight_q11 <= weight_q10;
      end

      assign w_q11[n] = weight_q11;
    end else begin : g_zero
      logic unused_weight;

      assign unused_weight = ^w_q9[n];
      assign w_q11[n]      = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[Stages-3]) begin
      exponent_q10 <= exponent_q9;
      exp_sat_q10  <= exp_sat_q9;
    end
    if (valid_q[Stages-2]) begin
      exponent_q11 <= exponent_q10;
      exp_sat_q11  <= exp_sat_q10;
    end
  end

  // MSE, SINR and gain

  logic        [MaxStreams-1:0][SinrW-1:0] sinr_q11;
  gain_t       [MaxStreams-1:0]            gain_q11;
  logic        [MaxStreams-1:0]            c_sat_q11;
  logic signed [     WExpW-1:0]            exp_sum;

  assign exp_sum = WExpW'(q_delayed.load.exponent) + WExpW'(inv_wgen_r_i.exponent);

  for (genvar k = 0; k < MaxStreams; k++) begin : g_stream
    if (k < NUM_STREAMS) begin : g_built
      logic [RowShiftW-1:0] row_shift_q10;
      logic [RowShiftW-1:0] row_shift_q11;
      logic [GainCodeW-1:0] c_code_q11;

      // Hold the row shift for the gain field
      always_ff @(posedge clk) begin
        if (valid_q[Stages-3]) row_shift_q10 <= row_shift_q9[k];
        if (valid_q[Stages-2]) row_shift_q11 <= row_shift_q10;
      end

      lgm_wgen_stream u_stream (
          .clk         (clk),
          .diag_i      (diag_flat[InvW*k+:InvW]),
          .load_i      (q_delayed.load.mantissa),
          .exp_sum_i   (exp_sum),
          .sinr_q11_o  (sinr_q11[k]),
          .c_code_q11_o(c_code_q11),
          .c_sat_q11_o (c_sat_q11[k])
      );

      // Pack the gain field
      assign gain_q11[k] = '{
              row_shift: GainShiftW'(row_shift_q11),
              exponent: c_code_q11[GainCodeW-1-:GainExpW],
              fraction: c_code_q11[GainFracW-1:0]
          };
    end else begin : g_zero
      logic unused_row_shift;

      assign unused_row_shift = ^row_shift_q9[k];
      assign sinr_q11[k]      = '0;
      assign gain_q11[k]      = '0;
      assign c_sat_q11[k]     = 1'b0;
    end
  end

  // Weight word

  logic   [            CtxW-1:0] ctx_ahead;
  slot_t                         slot_out;
  cfg_t                          cfg;
  logic   [           SinrW-1:0] sinr_min_q11;
  logic   [           SinrW-1:0] sinr_max_q11;
  logic   [MaxStreams*SinrW-1:0] sinr_out;
  gain_t  [      MaxStreams-1:0] gain_out;
  logic                          sat_out;
  wword_t                        word;

  assign ctx_ahead = slot_q[Stages-2].hdr.ctx;
  assign slot_out  = slot_q[Stages-1];

  // Pick the context
  always_comb begin
    cfg = seq_all_ctx_cfg_i[0];
    for (int ctx = 1; ctx < NumCtxSlots; ctx++) begin
      if (ctx_ahead == CtxW'(ctx)) cfg = seq_all_ctx_cfg_i[ctx];
    end
  end

  // Register the clamps a stage early to keep the context select off the clamp path.
  always_ff @(posedge clk) begin
    if (valid_q[Stages-2]) begin
      sinr_min_q11 <= cfg.sinr_min;
      sinr_max_q11 <= cfg.sinr_max;
    end
  end

  // Sink unused fields
  logic unused_cfg;

  assign unused_cfg = ^cfg;

  // Clamp and mask the SINRs
  always_comb begin
    sat_out  = slot_out.sat || (exp_sat_q11 && !slot_out.blank);
    sinr_out = '0;
    gain_out = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      logic [SinrW-1:0] code;
      code = sinr_q11[k];
      if (code < sinr_min_q11) code = sinr_min_q11;
      if (code > sinr_max_q11) code = sinr_max_q11;
      if (slot_out.det_floored) code = sinr_min_q11;
      if (!slot_out.blank && k < 32'(slot_out.active)) begin
        sinr_out[SinrW*k+:SinrW] = code;
        gain_out[k] = gain_q11[k];
        if (c_sat_q11[k]) sat_out = 1'b1;
      end
    end
  end

  // Assemble the word
  always_comb begin
    word = '0;
    word.valid = 1'b1;
    word.det_floored = slot_out.det_floored;
    word.ill_cond = slot_out.ill_cond;
    word.reason = slot_out.join_fail ? reason_merge(slot_out.hdr.reason, ReasonInvInvalid) :
        slot_out.hdr.reason;
    word.exponent = exponent_q11;
    word.gain = gain_out;
    word.sinr = sinr_out;
    word.w = w_q11;
  end

  // Drive the write port
  // The side signals are reset so that they are known before the first write.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wgen_wbuf_wr_valid_o <= 1'b0;
      wgen_wbuf_wr_bank_o  <= '0;
      wgen_wbuf_wr_addr_o  <= '0;
      wgen_wbuf_wr_eoj_o   <= 1'b0;
      wgen_wbuf_wr_dummy_o <= 1'b0;
      wgen_wbuf_wr_tag_o   <= '0;
      wgen_events_o        <= '0;
    end else if (soft_reset_i) begin
      wgen_wbuf_wr_valid_o <= 1'b0;
      wgen_events_o        <= '0;
    end else begin
      wgen_wbuf_wr_valid_o        <= valid_q[Stages-1];
      wgen_events_o               <= '0;
      wgen_events_o.sat[UnitWgen] <= (valid_q[Stages-1] && sat_out) || orphan_q[Stages-1];
      if (valid_q[Stages-1]) begin
        wgen_wbuf_wr_bank_o  <= slot_out.hdr.bank;
        wgen_wbuf_wr_addr_o  <= slot_out.hdr.tone;
        wgen_wbuf_wr_eoj_o   <= slot_out.hdr.eoj;
        wgen_wbuf_wr_dummy_o <= slot_out.hdr.dummy;
        wgen_wbuf_wr_tag_o   <= slot_out.hdr.tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[Stages-1]) wgen_wbuf_wr_data_o <= word;
  end

endmodule
