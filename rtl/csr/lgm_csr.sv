// Register block
module lgm_csr
  import lgm_pkg::*;
  import lgm_regs_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned MAX_TONES = 4096,
    parameter int unsigned NUM_RUS = 16,
    parameter int unsigned WBUF_TONES = 4096
) (
    input  logic                        clk,
    input  logic                        rst_ni,
    input  logic                        rst_ready_ni,
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic      [   ApbAddrW-1:0] paddr_i,
    input  logic      [   ApbDataW-1:0] pwdata_i,
    input  logic      [            3:0] pstrb_i,
    // verilator lint_off UNUSEDSIGNAL
    // PPROT is not decoded, so every access is allowed.
    input  logic      [            2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic      [   ApbDataW-1:0] prdata_o,
    output logic                        pready_o,
    output logic                        pslverr_o,
    output cfg_t                        csr_seq_cfg_o,
    output ru_table_t [NumRuTables-1:0] csr_seq_ru_tables_o,
    output logic      [NumRuTables-1:0] csr_seq_ru_written_o,
    output logic                        csr_all_enable_o,
    output logic                        csr_all_soft_reset_o,
    output logic                        csr_seq_flush_o,
    input  status_t                     seq_csr_status_i,
    // verilator lint_off UNUSEDSIGNAL
    // Erasure codes 0, 1 and 10 to 15 never pulse and have no counter.
    input  events_t                     all_csr_events_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        irq_o
);

  // Register geometry
  localparam logic [31:0] IdValue = 32'h4C47_4D31;
  localparam int unsigned NumCfgWords = 12;
  localparam int unsigned CfgIndexW = 4;
  localparam int unsigned NumRuEntries = NumRuTables * MaxRus;
  localparam int unsigned RuIndexW = 6;
  localparam int unsigned CounterIndexW = 6;
  localparam int unsigned SoftResetCountW = $clog2(SoftResetCycles + 1);
  localparam logic [31:0] RuEntryMask = 32'hBFFF_FFFF;

  // Threshold word positions
  function automatic int unsigned cfg_index(input logic [ApbAddrW-1:0] offset);
    logic [ApbAddrW-1:0] delta;
    delta = offset - RegPivotLimit;
    return int'(delta) / 4;
  endfunction

  localparam int unsigned CfgPivotLimit = cfg_index(RegPivotLimit);
  localparam int unsigned CfgDetFloor = cfg_index(RegDetFloor);
  localparam int unsigned CfgLoadFloor = cfg_index(RegLoadFloor);
  localparam int unsigned CfgNoiseFloor = cfg_index(RegNoiseFloor);
  localparam int unsigned CfgCorrThresh = cfg_index(RegCorrThresh);
  localparam int unsigned CfgGainWindow = cfg_index(RegGainWindow);
  localparam int unsigned CfgSnrWindow = cfg_index(RegSnrWindow);
  localparam int unsigned CfgSinrClamp = cfg_index(RegSinrClamp);
  localparam int unsigned CfgIllDerate = cfg_index(RegIllDerate);
  localparam int unsigned CfgLlrScale = cfg_index(RegLlrScale);
  localparam int unsigned CfgLdInterval = cfg_index(RegLdInterval);
  localparam int unsigned CfgDataTimeout = cfg_index(RegDataTimeout);

  localparam logic [NumCfgWords-1:0][31:0] CfgMask = '{
      CfgDataTimeout: 32'h0000_FFFF,
      CfgLdInterval: 32'h0000_00FF,
      CfgLlrScale: 32'h0000_FFFF,
      CfgIllDerate: 32'h0000_00FF,
      CfgSinrClamp: 32'h0FFF_0FFF,
      CfgSnrWindow: 32'h0000_FFFF,
      CfgGainWindow: 32'hFFFF_FFFF,
      CfgCorrThresh: 32'h0000_FFFF,
      CfgNoiseFloor: 32'h0000_0FFF,
      CfgLoadFloor: 32'hFFFF_FFFF,
      CfgDetFloor: 32'h0000_FFFF,
      CfgPivotLimit: 32'h0000_FFFF
  };

  localparam logic [NumCfgWords-1:0][31:0] CfgReset = '{
      CfgDataTimeout: 32'h0000_2000,
      CfgLdInterval: 32'h0000_0000,
      CfgLlrScale: 32'h0000_0100,
      CfgIllDerate: 32'h0000_0040,
      CfgSinrClamp: 32'h0C80_0200,
      CfgSnrWindow: 32'h0000_2000,
      CfgGainWindow: 32'h2000_0800,
      CfgCorrThresh: 32'h0000_E666,
      CfgNoiseFloor: 32'h0000_0F01,
      CfgLoadFloor: 32'h0000_0400,
      CfgDetFloor: 32'h0000_2000,
      CfgPivotLimit: 32'h0000_AC00
  };

  // Counter positions
  function automatic int unsigned counter_index(input logic [ApbAddrW-1:0] offset);
    logic [ApbAddrW-1:0] delta;
    delta = offset - RegCntPackets;
    return int'(delta) / 4;
  endfunction

  localparam int unsigned CntPackets = counter_index(RegCntPackets);
  localparam int unsigned CntTonesOut = counter_index(RegCntTonesOut);
  localparam int unsigned CntErasures = counter_index(RegCntErasures);
  localparam int unsigned CntMalformed = counter_index(RegCntMalformed);
  localparam int unsigned CntChestDropped = counter_index(RegCntChestDropped);
  localparam int unsigned CntDataDropped = counter_index(RegCntDataDropped);
  localparam int unsigned CntTrips = counter_index(RegCntTrips);
  localparam int unsigned CntFifoStalls = counter_index(RegCntFifoStalls);
  localparam int unsigned CntIllCond = counter_index(RegCntIllCond);
  localparam int unsigned CntLateBuilds = counter_index(RegCntLateBuilds);
  localparam int unsigned CntSinrDropped = counter_index(RegCntSinrDropped);
  localparam int unsigned CntBankReadInvalid = counter_index(RegCntBankReadInvalid);
  localparam int unsigned CntInvInvalid = counter_index(RegCntInvInvalid);
  localparam int unsigned CntSat = counter_index(RegCntSat);
  localparam int unsigned NumCounters = CntSat + RegCntSatCount;
  localparam int unsigned FirstErasureReason = 2;

  // Sticky flags, bit 0 first
  typedef struct packed {
    logic counter_saturated;
    logic sinr_dropped;
    logic late_build;
    logic flush_done;
    logic bank_read_invalid;
    logic inv_invalid;
    logic ill_cond;
    logic saturation;
    logic trip;
    logic beat_dropped;
    logic data_framing;
    logic chest_framing;
    logic desc_error;
  } flags_t;
  localparam int unsigned NumFlags = $bits(flags_t);

  // Transfer decode
  typedef struct packed {
    logic                     write;
    logic                     id;
    logic                     params;
    logic                     ctrl;
    logic                     status;
    logic                     flags;
    logic                     irq_enable;
    logic                     cfg;
    logic                     ru;
    logic                     counter;
    logic                     any;
    logic [CfgIndexW-1:0]     cfg_sel;
    logic [RuIndexW-1:0]      ru_sel;
    logic [CounterIndexW-1:0] counter_sel;
  } decode_t;

  // Check the register map
  if (cfg_index(RegDataTimeout) != NumCfgWords - 1) begin : gen_cfg_map_check
    $error("threshold registers are not contiguous");
  end
  if (CntSat != CntInvInvalid + 1 || RegCntErasuresCount != 8
      || RegCntMalformedCount != NumMalformed || RegCntSatCount != NumSatUnits)
  begin : gen_counter_map_check
    $error("counter layout differs from the event set");
  end
  if (RegRuEntryCount != NumRuEntries) begin : gen_ru_map_check
    $error("RU table size differs from the package");
  end

  // Merge write bytes
  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  logic                          read_done_q;
  logic    [       ApbDataW-1:0] read_data_q;
  logic                          read_error_q;

  logic                          apb_setup;
  logic                          apb_access;
  logic                          apb_write;
  logic                          apb_read_start;
  logic    [       NumFlags-1:0] flag_lanes;

  logic                          addr_aligned;
  logic    [       ApbAddrW-3:0] cfg_offset;
  logic    [       ApbAddrW-3:0] ru_offset;
  logic    [       ApbAddrW-3:0] counter_offset;

  decode_t                       addr_decode;
  decode_t                       decode_q;

  logic                          ctrl_enable_q;
  logic    [SoftResetCountW-1:0] soft_reset_count_q;
  logic                          flush_q;
  logic    [       NumFlags-1:0] flags_q;
  logic    [       NumFlags-1:0] irq_enable_q;
  logic    [               31:0] cfg_word_q         [ NumCfgWords];
  logic    [               31:0] ru_entry_q         [NumRuEntries];
  logic    [    NumRuTables-1:0] ru_written_q;
  logic    [               31:0] count_q            [ NumCounters];

  flags_t                        flag_event;
  logic    [    NumCounters-1:0] counter_event;
  logic    [    NumCounters-1:0] counter_write;
  logic    [    NumCounters-1:0] counter_enable;
  logic    [    NumCounters-1:0] counter_lost;
  logic    [               31:0] counter_base       [ NumCounters];
  logic    [               31:0] counter_next       [ NumCounters];
  logic    [               31:0] read_data;
  logic    [               31:0] status_word;
  logic    [               31:0] params_word;

  // Decode the address
  assign addr_aligned = paddr_i[1:0] == 2'b00;
  assign cfg_offset = paddr_i[ApbAddrW-1:2] - RegPivotLimit[ApbAddrW-1:2];
  assign ru_offset = paddr_i[ApbAddrW-1:2] - RegRuEntry[ApbAddrW-1:2];
  assign counter_offset = paddr_i[ApbAddrW-1:2] - RegCntPackets[ApbAddrW-1:2];

  always_comb begin
    addr_decode = '0;
    addr_decode.write = pwrite_i;
    addr_decode.id = paddr_i == RegId;
    addr_decode.params = paddr_i == RegParams;
    addr_decode.ctrl = paddr_i == RegCtrl;
    addr_decode.status = paddr_i == RegStatus;
    addr_decode.flags = paddr_i == RegFlags;
    addr_decode.irq_enable = paddr_i == RegIrqEnable;
    addr_decode.cfg = addr_aligned && cfg_offset < (ApbAddrW - 2)'(NumCfgWords);
    addr_decode.ru = addr_aligned && ru_offset < (ApbAddrW - 2)'(NumRuEntries);
    addr_decode.counter = addr_aligned && counter_offset < (ApbAddrW - 2)'(NumCounters);
    addr_decode.any         = addr_decode.id | addr_decode.params | addr_decode.ctrl
        | addr_decode.status | addr_decode.flags | addr_decode.irq_enable | addr_decode.cfg
        | addr_decode.ru | addr_decode.counter;
    addr_decode.cfg_sel = cfg_offset[CfgIndexW-1:0];
    addr_decode.ru_sel = ru_offset[RuIndexW-1:0];
    addr_decode.counter_sel = counter_offset[CounterIndexW-1:0];
  end

  // Hold the decode from the setup phase
  // These flops have no reset, because an access held through rst_ni must complete in the first
  // cycle out of reset with the decode of its setup phase, which may lie inside the reset.
  assign apb_setup = psel_i & !penable_i;

  always_ff @(posedge clk) begin
    if (apb_setup) decode_q <= addr_decode;
  end

  // Qualify the transfer
  assign apb_access = psel_i & penable_i;
  assign apb_write = apb_access & decode_q.write;
  assign apb_read_start = apb_access & !decode_q.write & !read_done_q;

  for (genvar f = 0; f < NumFlags; f++) begin : gen_flag_lanes
    assign flag_lanes[f] = pstrb_i[f/8];
  end

  // Complete reads after one wait state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) read_done_q <= 1'b0;
    else read_done_q <= apb_read_start;
  end

  // Complete no transfer in reset
  assign pready_o = rst_ready_ni && apb_access && (decode_q.write || read_done_q);
  assign pslverr_o = rst_ready_ni && apb_access
      && (decode_q.write ? !decode_q.any : read_done_q && read_error_q);
  assign prdata_o = read_data_q;

  // Control register
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) ctrl_enable_q <= 1'b0;
    else if (apb_write && decode_q.ctrl && pstrb_i[0]) ctrl_enable_q <= pwdata_i[0];
  end

  // Count the soft reset down
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_reset_count_q <= '0;
    end else if (apb_write && decode_q.ctrl && pstrb_i[0] && pwdata_i[1]) begin
      soft_reset_count_q <= SoftResetCountW'(SoftResetCycles);
    end else if (soft_reset_count_q != '0) begin
      soft_reset_count_q <= soft_reset_count_q - 1'b1;
    end
  end

  // Pulse the flush request
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) flush_q <= 1'b0;
    else flush_q <= apb_write & decode_q.ctrl & pstrb_i[0] & pwdata_i[2];
  end

  assign csr_all_enable_o = ctrl_enable_q;
  assign csr_all_soft_reset_o = soft_reset_count_q != '0;
  assign csr_seq_flush_o = flush_q;

  // Threshold registers
  for (genvar w = 0; w < NumCfgWords; w++) begin : gen_cfg_word
    logic        cfg_write;
    logic [31:0] cfg_value;

    assign cfg_write = apb_write && decode_q.cfg && decode_q.cfg_sel == CfgIndexW'(w);

    // Store an interval of 1 as 2, because the build alternates reads and writes on one bank port.
    if (w == CfgLdInterval) begin : gen_interval
      logic [31:0] merged;
      assign merged = merge_bytes(cfg_word_q[w], pwdata_i, pstrb_i) & CfgMask[w];
      assign cfg_value = (merged == 32'd1) ? 32'd2 : merged;
    end else begin : gen_plain
      assign cfg_value = merge_bytes(cfg_word_q[w], pwdata_i, pstrb_i) & CfgMask[w];
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) cfg_word_q[w] <= CfgReset[w];
      else if (cfg_write) cfg_word_q[w] <= cfg_value;
    end
  end

  // Drive the snapshot source
  always_comb begin
    csr_seq_cfg_o = '0;
    csr_seq_cfg_o.pivot_limit = cfg_word_q[CfgPivotLimit][Uf16W-1:0];
    csr_seq_cfg_o.det_floor = cfg_word_q[CfgDetFloor][Uf16W-1:0];
    csr_seq_cfg_o.load_floor = cfg_word_q[CfgLoadFloor][LoadFloorW-1:0];
    csr_seq_cfg_o.noise_floor = cfg_word_q[CfgNoiseFloor][NoiseVarW-1:0];
    csr_seq_cfg_o.corr_thresh = cfg_word_q[CfgCorrThresh][ThresholdW-1:0];
    csr_seq_cfg_o.gain_min = cfg_word_q[CfgGainWindow][ThresholdW-1:0];
    csr_seq_cfg_o.gain_max = cfg_word_q[CfgGainWindow][16+:ThresholdW];
    csr_seq_cfg_o.snr_window = cfg_word_q[CfgSnrWindow][ThresholdW-1:0];
    csr_seq_cfg_o.sinr_min = cfg_word_q[CfgSinrClamp][SinrW-1:0];
    csr_seq_cfg_o.sinr_max = cfg_word_q[CfgSinrClamp][16+:SinrW];
    csr_seq_cfg_o.ill_derate = cfg_word_q[CfgIllDerate][DerateW-1:0];
    csr_seq_cfg_o.llr_scale = cfg_word_q[CfgLlrScale][LlrScaleW-1:0];
    csr_seq_cfg_o.ld_interval = cfg_word_q[CfgLdInterval][IntervalW-1:0];
    csr_seq_cfg_o.data_timeout = cfg_word_q[CfgDataTimeout][TimeoutW-1:0];
  end

  // RU tables
  for (genvar e = 0; e < NumRuEntries; e++) begin : gen_ru_entry
    if (e % MaxRus < NUM_RUS) begin : gen_stored
      always_ff @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          ru_entry_q[e] <= '0;
        end else if (apb_write && decode_q.ru && decode_q.ru_sel == RuIndexW'(e)) begin
          ru_entry_q[e] <= merge_bytes(ru_entry_q[e], pwdata_i, pstrb_i) & RuEntryMask;
        end
      end
    end else begin : gen_absent
      assign ru_entry_q[e] = '0;
    end

    assign csr_seq_ru_tables_o[e/MaxRus][e%MaxRus] = ru_entry_q[e];
  end

  // Pulse the table writes
  for (genvar t = 0; t < NumRuTables; t++) begin : gen_ru_written
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) ru_written_q[t] <= 1'b0;
      else ru_written_q[t] <= apb_write && decode_q.ru && (decode_q.ru_sel[RuIndexW-1-:2] == 2'(t));
    end
  end

  assign csr_seq_ru_written_o = ru_written_q;

  // Map events to counters
  always_comb begin
    counter_event = '0;
    counter_event[CntPackets] = all_csr_events_i.packet;
    counter_event[CntTonesOut] = all_csr_events_i.tone_out;
    for (int r = 0; r < RegCntErasuresCount; r++) begin
      counter_event[CntErasures+r] = all_csr_events_i.erasure[FirstErasureReason+r];
    end
    for (int m = 0; m < NumMalformed; m++) begin
      counter_event[CntMalformed+m] = all_csr_events_i.malformed[m];
    end
    counter_event[CntChestDropped] = all_csr_events_i.chest_dropped;
    counter_event[CntDataDropped] = all_csr_events_i.data_dropped;
    counter_event[CntTrips] = all_csr_events_i.trip;
    counter_event[CntFifoStalls] = all_csr_events_i.fifo_stall;
    counter_event[CntIllCond] = all_csr_events_i.ill_cond;
    counter_event[CntLateBuilds] = all_csr_events_i.late_build;
    counter_event[CntSinrDropped] = all_csr_events_i.sinr_dropped;
    counter_event[CntBankReadInvalid] = all_csr_events_i.bank_read_invalid;
    counter_event[CntInvInvalid] = all_csr_events_i.inv_invalid;
    for (int u = 0; u < NumSatUnits; u++) begin
      counter_event[CntSat+u] = all_csr_events_i.sat[u];
    end
  end

  // Saturating counters
  for (genvar n = 0; n < NumCounters; n++) begin : gen_counter
    assign counter_write[n] = apb_write && decode_q.counter
        && decode_q.counter_sel == CounterIndexW'(n);
    assign counter_base[n] = counter_write[n] ? merge_bytes(
        count_q[n], pwdata_i, pstrb_i
    ) : count_q[n];
    assign counter_lost[n] = counter_event[n] & (&counter_base[n]);
    assign counter_next[n] = counter_base[n] + 32'(counter_event[n] & !counter_lost[n]);
    assign counter_enable[n] = counter_write[n] | counter_event[n];

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) count_q[n] <= '0;
      else if (counter_enable[n]) count_q[n] <= counter_next[n];
    end
  end

  // Map events to flags
  always_comb begin
    flag_event = '0;
    flag_event.desc_error = |all_csr_events_i.malformed[MalRuTable:MalToneCount];
    flag_event.chest_framing = |all_csr_events_i.malformed[MalChestNoLast:MalChestOrder];
    flag_event.data_framing = |all_csr_events_i.malformed[MalDataTimeout:MalDataOrder];
    flag_event.beat_dropped = all_csr_events_i.chest_dropped | all_csr_events_i.data_dropped;
    flag_event.trip = all_csr_events_i.trip;
    flag_event.saturation = |all_csr_events_i.sat;
    flag_event.ill_cond = all_csr_events_i.ill_cond;
    flag_event.inv_invalid = all_csr_events_i.inv_invalid;
    flag_event.bank_read_invalid = all_csr_events_i.bank_read_invalid;
    flag_event.flush_done = all_csr_events_i.flush_done;
    flag_event.late_build = all_csr_events_i.late_build;
    flag_event.sinr_dropped = all_csr_events_i.sinr_dropped;
    flag_event.counter_saturated = |counter_lost;
  end

  // Sticky flags
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else if (apb_write && decode_q.flags || flag_event != '0) begin
      flags_q <= (flags_q & ~({NumFlags{apb_write & decode_q.flags}} & pwdata_i[NumFlags-1:0]
          & flag_lanes)) | flag_event;
    end
  end

  // Interrupt enable
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (apb_write && decode_q.irq_enable) begin
      irq_enable_q <= (flag_lanes & pwdata_i[NumFlags-1:0]) | (~flag_lanes & irq_enable_q);
    end
  end

  assign irq_o = |(flags_q & irq_enable_q);

  // Assemble read-only words
  always_comb begin
    params_word = '0;
    params_word[3:0] = 4'(NUM_CHAINS);
    params_word[6:4] = 3'(NUM_STREAMS);
    params_word[11:8] = 4'($clog2(MAX_TONES));
    params_word[20:16] = 5'(NUM_RUS);
    params_word[27:24] = 4'($clog2(WBUF_TONES));
  end

  always_comb begin
    status_word = '0;
    status_word[0] = seq_csr_status_i.idle;
    status_word[1] = seq_csr_status_i.flush_busy;
    status_word[2] = csr_all_soft_reset_o;
    status_word[6:4] = seq_csr_status_i.contexts;
    status_word[9:8] = seq_csr_status_i.bank_state[0];
    status_word[11:10] = seq_csr_status_i.bank_state[1];
  end

  // Select the read word
  always_comb begin
    read_data = '0;
    if (decode_q.id) read_data = IdValue;
    if (decode_q.params) read_data = params_word;
    if (decode_q.ctrl) read_data = {31'b0, ctrl_enable_q};
    if (decode_q.status) read_data = status_word;
    if (decode_q.flags) read_data = 32'(flags_q);
    if (decode_q.irq_enable) read_data = 32'(irq_enable_q);
    for (int w = 0; w < NumCfgWords; w++) begin
      if (decode_q.cfg && decode_q.cfg_sel == CfgIndexW'(w)) read_data = cfg_word_q[w];
    end
    for (int e = 0; e < NumRuEntries; e++) begin
      if (decode_q.ru && decode_q.ru_sel == RuIndexW'(e)) read_data = ru_entry_q[e];
    end
    for (int n = 0; n < NumCounters; n++) begin
      if (decode_q.counter && decode_q.counter_sel == CounterIndexW'(n)) read_data = count_q[n];
    end
  end

  // Capture the read
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q  <= '0;
      read_error_q <= 1'b0;
    end else if (apb_read_start) begin
      read_data_q  <= read_data;
      read_error_q <= !decode_q.any;
    end
  end

endmodule
