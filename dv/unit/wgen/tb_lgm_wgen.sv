// Weight generator testbench
module tb_lgm_wgen
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_CHAINS  = 8,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned MAX_SLOTS   = 20000
);

  localparam int unsigned QDelay = lgm_wgen_pkg::QDelay;
  localparam int unsigned Latency = lgm_wgen_pkg::WgenLatency;

  logic                       clk = 1'b0;
  logic                       rst_ni;
  logic                       soft_reset_i;
  cfg_t     [NumCtxSlots-1:0] seq_all_ctx_cfg_i;
  logic                       gram_wgen_valid_i;
  gram_q_t                    gram_wgen_q_i;
  logic                       inv_wgen_valid_i;
  inv_out_t                   inv_wgen_r_i;
  logic                       wgen_wbuf_wr_valid_o;
  logic     [            0:0] wgen_wbuf_wr_bank_o;
  logic     [      ToneW-1:0] wgen_wbuf_wr_addr_o;
  wword_t                     wgen_wbuf_wr_data_o;
  logic                       wgen_wbuf_wr_eoj_o;
  logic                       wgen_wbuf_wr_dummy_o;
  logic     [       TagW-1:0] wgen_wbuf_wr_tag_o;
  events_t                    wgen_events_o;

  logic     [            3:0] slot_side            [MAX_SLOTS];
  logic     [           15:0] slot_target          [MAX_SLOTS];
  gram_q_t                    slot_q               [MAX_SLOTS];
  inv_out_t                   slot_r               [MAX_SLOTS];
  wword_t                     slot_word            [MAX_SLOTS];
  int                         slots;
  int                         errors;
  int                         writes;
  int                         sat_events;

  lgm_wgen #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .soft_reset_i        (soft_reset_i),
      .seq_all_ctx_cfg_i   (seq_all_ctx_cfg_i),
      .gram_wgen_valid_i   (gram_wgen_valid_i),
      .gram_wgen_q_i       (gram_wgen_q_i),
      .inv_wgen_valid_i    (inv_wgen_valid_i),
      .inv_wgen_r_i        (inv_wgen_r_i),
      .wgen_wbuf_wr_valid_o(wgen_wbuf_wr_valid_o),
      .wgen_wbuf_wr_bank_o (wgen_wbuf_wr_bank_o),
      .wgen_wbuf_wr_addr_o (wgen_wbuf_wr_addr_o),
      .wgen_wbuf_wr_data_o (wgen_wbuf_wr_data_o),
      .wgen_wbuf_wr_eoj_o  (wgen_wbuf_wr_eoj_o),
      .wgen_wbuf_wr_dummy_o(wgen_wbuf_wr_dummy_o),
      .wgen_wbuf_wr_tag_o  (wgen_wbuf_wr_tag_o),
      .wgen_events_o       (wgen_events_o)
  );

  // Bind the unit checker
  // The vectors fail joins and leave Q slots without R on purpose, so those two checks are off.
  bind lgm_wgen lgm_wgen_checker u_wgen_checker (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .soft_reset_i        (soft_reset_i),
      .inv_wgen_valid_i    (inv_wgen_valid_i),
      .join_ok             (1'b1),
      .orphan              (1'b0),
      .out_blank           (slot_out.blank),
      .out_active          (slot_out.active),
      .wgen_wbuf_wr_valid_o(wgen_wbuf_wr_valid_o),
      .wgen_wbuf_wr_data_o (wgen_wbuf_wr_data_o)
  );

  always #1 clk = ~clk;

  // Read the vectors
  task automatic load(input string dir);
    int file;
    int low;
    int high;
    file = $fopen({dir, "/cfg.hex"}, "r");
    if (file == 0) $fatal(1, "tb_lgm_wgen: no cfg.hex in %s", dir);
    seq_all_ctx_cfg_i = '0;
    for (int ctx = 0; ctx < NumCtxSlots; ctx++) begin
      void'($fscanf(file, "%h %h", low, high));
      seq_all_ctx_cfg_i[ctx].sinr_min = SinrW'(low);
      seq_all_ctx_cfg_i[ctx].sinr_max = SinrW'(high);
    end
    $fclose(file);
    file = $fopen({dir, "/slots.hex"}, "r");
    if (file == 0) $fatal(1, "tb_lgm_wgen: no slots.hex in %s", dir);
    slots = 0;
    while (slots < MAX_SLOTS && $fscanf(
        file,
        "%h %h %h %h %h",
        slot_side[slots],
        slot_target[slots],
        slot_q[slots],
        slot_r[slots],
        slot_word[slots]
    ) == 5) begin
      slots++;
    end
    $fclose(file);
  endtask

  // Name every field of a word that differs
  task automatic report_fields(input wword_t got, input wword_t expected);
    for (int k = 0; k < MaxStreams; k++) begin
      for (int r = 0; r < MaxChains; r++) begin
        if (got.w[MaxChains*k+r] != expected.w[MaxChains*k+r]) begin
          $display("  stream %0d chain %0d weight (%0d, %0d), expected (%0d, %0d)", k, r,
                   got.w[MaxChains*k+r].i, got.w[MaxChains*k+r].q, expected.w[MaxChains*k+r].i,
                   expected.w[MaxChains*k+r].q);
        end
      end
      if (got.gain[k] != expected.gain[k]) begin
        $display("  stream %0d row shift %0d c code %0d, expected %0d %0d", k,
                 got.gain[k].row_shift, got.gain[k][GainCodeW-1:0], expected.gain[k].row_shift,
                 expected.gain[k][GainCodeW-1:0]);
      end
      if (got.sinr[k] != expected.sinr[k]) begin
        $display("  stream %0d SINR %0d, expected %0d", k, got.sinr[k], expected.sinr[k]);
      end
    end
    if (got.exponent != expected.exponent) begin
      $display("  exponent %0d, expected %0d", got.exponent, expected.exponent);
    end
    if ({got.valid, got.det_floored, got.ill_cond, got.reason, got.pad}
        != {expected.valid, expected.det_floored, expected.ill_cond, expected.reason, expected.pad})
    begin
      $display("  flags %h, expected %h", {got.valid, got.det_floored, got.ill_cond, got.reason}, {
               expected.valid, expected.det_floored, expected.ill_cond, expected.reason});
    end
  endtask

  // Compare the write port with the slot that entered Latency cycles ago
  task automatic check(input int cycle);
    int   index;
    logic expect_valid;
    logic expect_sat;
    index        = cycle - int'(QDelay) - int'(Latency);
    expect_valid = 1'b0;
    expect_sat   = 1'b0;
    if (index >= 0 && index < slots) begin
      expect_valid = slot_side[index][2];
      expect_sat   = slot_side[index][2] ? slot_side[index][1] : slot_side[index][3];
    end
    if (wgen_wbuf_wr_valid_o != expect_valid || wgen_events_o.sat[UnitWgen] != expect_sat) begin
      errors++;
      if (errors <= 10) begin
        $display("tb_lgm_wgen: slot %0d valid %0d sat %0d, expected %0d %0d", index,
                 wgen_wbuf_wr_valid_o, wgen_events_o.sat[UnitWgen], expect_valid, expect_sat);
      end
    end else if (expect_valid) begin
      writes++;
      if (expect_sat) sat_events++;
      if (wgen_wbuf_wr_data_o != slot_word[index]
          || {wgen_wbuf_wr_bank_o, wgen_wbuf_wr_eoj_o, wgen_wbuf_wr_dummy_o, wgen_wbuf_wr_addr_o}
             != slot_target[index][14:0]) begin
        errors++;
        if (errors <= 10) begin
          $display("tb_lgm_wgen: slot %0d word differs", index);
          report_fields(wgen_wbuf_wr_data_o, slot_word[index]);
        end
      end
    end
  endtask

  initial begin
    string dir;
    int    index;

    if (!$value$plusargs("vectors=%s", dir)) dir = "build/unit/wgen_vectors";
    load(dir);
    $display("tb_lgm_wgen: %0d slots from %s, Q delay %0d, latency %0d", slots, dir, QDelay,
             Latency);
    errors            = 0;
    writes            = 0;
    sat_events        = 0;

    // Reset
    rst_ni            = 1'b0;
    soft_reset_i      = 1'b0;
    gram_wgen_valid_i = 1'b0;
    inv_wgen_valid_i  = 1'b0;
    gram_wgen_q_i     = '0;
    inv_wgen_r_i      = '0;
    repeat (3) @(posedge clk);
    #0.5 rst_ni = 1'b1;

    for (int cycle = 0; cycle < slots + int'(QDelay) + int'(Latency) + 4; cycle++) begin

      // Present Q now and R of the slot QDelay cycles back
      gram_wgen_valid_i = (cycle < slots) ? slot_side[cycle][3] : 1'b0;
      gram_wgen_q_i     = (cycle < slots) ? slot_q[cycle] : '0;
      index             = cycle - int'(QDelay);
      inv_wgen_valid_i  = (index >= 0 && index < slots) ? slot_side[index][2] : 1'b0;
      inv_wgen_r_i      = (index >= 0 && index < slots) ? slot_r[index] : '0;
      @(posedge clk);
      #0.5;
      check(cycle + 1);
      if (cycle % 1000 == 0) $display("tb_lgm_wgen: cycle %0d, %0d errors", cycle, errors);
    end

    $display("tb_lgm_wgen: %0d words checked, %0d with a saturation event, %0d errors", writes,
             sat_events, errors);
    lgm_unit_pkg::end_test(errors != 0 || writes == 0);
  end

endmodule
