// Loge-MMSE shared types
package lgm_pkg;

  // Fixed port geometry
  localparam int unsigned MaxChains = 8;
  localparam int unsigned MaxStreams = 4;
  localparam int unsigned MaxRus = 16;
  localparam int unsigned NumRuTables = 4;
  localparam int unsigned RuSelW = $clog2(NumRuTables);
  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned NumContexts = 4;
  // Context slots: four packets plus the background build
  localparam int unsigned NumCtxSlots = 5;
  localparam int unsigned BgCtx = 4;
  localparam int unsigned CtxW = 3;
  localparam int unsigned ToneW = 12;
  localparam int unsigned ToneCountW = 13;
  localparam int unsigned SymbolW = 12;
  localparam int unsigned TagW = 4;
  localparam int unsigned NumTags = 16;
  localparam int unsigned RuW = 4;
  localparam int unsigned SampleW = 16;
  localparam int unsigned ChestDataW = 1024;
  localparam int unsigned ChestUserW = 16;
  localparam int unsigned DataDataW = 256;
  localparam int unsigned DataUserW = 60;
  localparam int unsigned DescDataW = 128;
  localparam int unsigned LlrDataW = 384;
  localparam int unsigned LlrUserW = 44;
  localparam int unsigned SinrDataW = 64;
  localparam int unsigned LlrW = 8;
  localparam int unsigned MaxBits = 12;
  localparam int unsigned BitsW = $clog2(MaxBits + 1);
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = ApbDataW / 8;
  localparam int unsigned ApbProtW = 3;

  // Numeric formats
  localparam int unsigned NoiseExponentW = 4;
  localparam int unsigned NoiseMantissaW = 8;
  localparam int unsigned NoiseVarW = NoiseExponentW + NoiseMantissaW;
  localparam int unsigned NoiseLinW = 38;
  localparam int unsigned ScaleW = 16;
  localparam int unsigned ExpW = 8;
  localparam int unsigned ToneExpW = 6;
  localparam int unsigned InvW = 24;
  localparam int unsigned CondW = 16;
  localparam int unsigned WeightW = 14;
  localparam int unsigned Uf16W = 16;
  localparam int unsigned HwordW = 15;
  localparam int unsigned WordW = 1024;
  localparam int unsigned ReasonCodeW = 4;
  localparam int unsigned StreamCountW = $clog2(MaxStreams + 1);

  // SINR code, exponent over a 7-bit fraction
  localparam int unsigned SinrW = 12;
  localparam int unsigned SinrFracW = 7;
  localparam int unsigned SinrExpW = SinrW - SinrFracW;

  // Gain field, the row shift over a code of c = MSE / (1 - MSE)
  localparam int unsigned GainShiftW = 4;
  localparam int unsigned GainFracW = 7;
  localparam int unsigned GainExpW = 5;
  localparam int unsigned GainCodeW = GainExpW + GainFracW;
  localparam int unsigned GainW = GainShiftW + GainCodeW;

  typedef struct packed {
    logic [GainShiftW-1:0] row_shift;
    logic [GainExpW-1:0]   exponent;
    logic [GainFracW-1:0]  fraction;
  } gain_t;

  // Register fields
  localparam int unsigned LoadFloorW = 32;
  localparam int unsigned ThresholdW = 16;
  localparam int unsigned DerateW = 8;
  localparam int unsigned PacketDerateW = 9;
  localparam int unsigned LlrScaleW = 16;
  localparam int unsigned IntervalW = 8;
  localparam int unsigned TimeoutW = 16;

  // Pipeline depths shared between units
  localparam int unsigned WbufRdLat = 3;
  localparam int unsigned LlrFifoDepth = 64;
  localparam int unsigned DataFifoDepth = 512;
  localparam int unsigned RefSamples = 64;
  // Detector verdict, inside lgm_track_verdict and from the last estimate beat
  localparam int unsigned TrackVerdictLatency = 21;
  localparam int unsigned TrackLatency = 33;
  localparam int unsigned SoftResetCycles = 4;

  // Descriptor fields
  localparam int unsigned DescToneCountLsb = 0;
  localparam int unsigned DescChainMaskLsb = 13;
  localparam int unsigned DescNoiseVarLsb = 21;
  localparam int unsigned DescRuSelLsb = 117;
  localparam int unsigned DescPolicyLsb = 119;
  localparam int unsigned DescNwLsb = 121;
  localparam int unsigned DescTagLsb = 123;
  localparam int unsigned DescReservedBit = 127;
  localparam int unsigned NwCodeW = 2;

  // Reason codes, highest priority first
  typedef enum logic [ReasonCodeW-1:0] {
    ReasonOk          = 4'd0,
    ReasonIllCond     = 4'd1,
    ReasonFlush       = 4'd2,
    ReasonDescError   = 4'd3,
    ReasonDataIndex   = 4'd4,
    ReasonEstMissing  = 4'd5,
    ReasonEstIndex    = 4'd6,
    ReasonNoRu        = 4'd7,
    ReasonChanChanged = 4'd8,
    ReasonInvInvalid  = 4'd9
  } reason_e;

  // Erasure when the code is neither OK nor ill-conditioned
  function automatic logic reason_is_erasure(input logic [ReasonCodeW-1:0] reason);
    return reason > ReasonIllCond;
  endfunction

  // Pick the higher-priority of two reason codes
  function automatic logic [ReasonCodeW-1:0] reason_merge(input logic [ReasonCodeW-1:0] a,
                                                          input logic [ReasonCodeW-1:0] b);
    logic [ReasonCodeW-1:0] result;
    if (reason_is_erasure(a) && reason_is_erasure(b)) result = (a < b) ? a : b;
    else if (reason_is_erasure(a)) result = a;
    else if (reason_is_erasure(b)) result = b;
    else result = a | b;
    return result;
  endfunction

  typedef enum logic [1:0] {
    PolicyRecompute  = 2'd0,
    PolicyShortDelay = 2'd1,
    PolicyLongDelay  = 2'd2,
    PolicyReserved   = 2'd3
  } policy_e;

  // Role of a packet's channel estimates
  typedef enum logic [1:0] {
    RoleCompute = 2'd0,
    RoleDetect  = 2'd1,
    RoleStoreH  = 2'd2,
    RoleDrop    = 2'd3
  } role_e;

  typedef enum logic [1:0] {
    BankFree    = 2'd0,
    BankWriting = 2'd1,
    BankReady   = 2'd2,
    BankLive    = 2'd3
  } bank_state_e;

  // Malformed-input types, one counter each
  typedef enum logic [3:0] {
    MalToneCount   = 4'd0,
    MalChainMask   = 4'd1,
    MalPolicy      = 4'd2,
    MalTagInUse    = 4'd3,
    MalRuTable     = 4'd4,
    MalChestOrder  = 4'd5,
    MalChestRange  = 4'd6,
    MalChestEarly  = 4'd7,
    MalChestExtra  = 4'd8,
    MalChestNoLast = 4'd9,
    MalDataOrder   = 4'd10,
    MalDataEarly   = 4'd11,
    MalDataNoLast  = 4'd12,
    MalDataTimeout = 4'd13
  } malformed_e;
  localparam int unsigned NumMalformed = 14;

  // Units that report saturation
  typedef enum logic [2:0] {
    UnitIngest = 3'd0,
    UnitGram   = 3'd1,
    UnitInv    = 3'd2,
    UnitWgen   = 3'd3,
    UnitTrack  = 3'd4,
    UnitEq     = 3'd5,
    UnitDemap  = 3'd6
  } sat_unit_e;
  localparam int unsigned NumSatUnits = 7;

  // Complex sample, I low
  typedef struct packed {
    logic signed [SampleW-1:0] q;
    logic signed [SampleW-1:0] i;
  } cplx16_t;

  typedef struct packed {
    logic signed [InvW-1:0] q;
    logic signed [InvW-1:0] i;
  } cplx24_t;

  typedef struct packed {
    logic signed [WeightW-1:0] q;
    logic signed [WeightW-1:0] i;
  } cplxw_t;

  // Channel matrix, entry (chain r, stream s) at index 4r+s
  typedef cplx16_t [MaxChains*MaxStreams-1:0] hmat_t;

  // Receive vector, chain r at index r
  typedef cplx16_t [MaxChains-1:0] yvec_t;

  // Reuse-packet SINR derate, 256 is one
  typedef logic [PacketDerateW-1:0] derate_t;
  localparam derate_t PacketDerateOne = derate_t'(256);

  // Noise variance: value = mantissa * 2^(-8 - 2*exponent)
  typedef struct packed {
    logic [NoiseExponentW-1:0] exponent;
    logic [NoiseMantissaW-1:0] mantissa;
  } noise_var_t;

  // RU table entry as stored in the registers
  typedef struct packed {
    logic             valid;
    logic             reserved;
    logic [BitsW-1:0] bits_m1;
    logic [1:0]       streams_m1;
    logic [ToneW-1:0] length_m1;
    logic [ToneW-1:0] start;
  } ru_entry_t;
  typedef ru_entry_t [MaxRus-1:0] ru_table_t;

  // Descriptor as received
  typedef struct packed {
    logic                       reserved;
    logic [TagW-1:0]            tag;
    logic [NwCodeW-1:0]         nw_code;
    policy_e                    policy;
    logic [RuSelW-1:0]          ru_sel;
    noise_var_t [MaxChains-1:0] noise_var;
    logic [MaxChains-1:0]       chain_mask;
    logic [ToneCountW-1:0]      tone_count;
  } desc_t;

  // Registers a packet snapshots when its descriptor is accepted
  typedef struct packed {
    logic [Uf16W-1:0]      pivot_limit;
    logic [Uf16W-1:0]      det_floor;
    logic [LoadFloorW-1:0] load_floor;
    noise_var_t            noise_floor;
    logic [ThresholdW-1:0] corr_thresh;
    logic [ThresholdW-1:0] gain_min;
    logic [ThresholdW-1:0] gain_max;
    logic [ThresholdW-1:0] snr_window;
    logic [SinrW-1:0]      sinr_min;
    logic [SinrW-1:0]      sinr_max;
    logic [DerateW-1:0]    ill_derate;
    logic [LlrScaleW-1:0]  llr_scale;
    logic [IntervalW-1:0]  ld_interval;
    logic [TimeoutW-1:0]   data_timeout;
  } cfg_t;

  // Per-tone header through preprocessing
  typedef struct packed {
    logic                    eoj;
    logic                    dummy;
    logic                    bg;
    logic [CtxW-1:0]         ctx;
    logic [BankW-1:0]        bank;
    logic [TagW-1:0]         tag;
    logic [ToneW-1:0]        tone;
    logic [StreamCountW-1:0] nstreams;
    logic [ReasonCodeW-1:0]  reason;
  } tone_hdr_t;

  // Exponent-tagged loading: value = mantissa * 2^(exponent - 23)
  typedef struct packed {
    logic signed [ExpW-1:0] exponent;
    logic [InvW-1:0]        mantissa;
  } ufloat24_t;

  // Gram matrix blocks, value = mantissa * 2^(exponent - 23)
  typedef struct packed {
    logic signed [ExpW-1:0] exponent;
    logic signed [InvW-1:0] d11;
    logic signed [InvW-1:0] d22;
    cplx24_t                off12;
  } herm2_t;

  typedef struct packed {
    logic signed [ExpW-1:0] exponent;
    cplx24_t [3:0]          entry;
  } blk2_t;

  // Unloaded Gram matrix for the condition estimate, 10 unique entries
  typedef struct packed {
    logic signed [ExpW-1:0] exponent;
    logic signed [CondW-1:0] d11;
    logic signed [CondW-1:0] d22;
    logic signed [CondW-1:0] d33;
    logic signed [CondW-1:0] d44;
    logic signed [11:0][CondW-1:0] off;
  } cond_gram_t;

  typedef struct packed {
    tone_hdr_t  hdr;
    herm2_t     a;
    blk2_t      b;
    herm2_t     d;
    cond_gram_t p0;
  } gram_inv_t;

  // Normalized H with its tone exponent and loading, into the Q delay line
  typedef struct packed {
    tone_hdr_t                  hdr;
    logic signed [ToneExpW-1:0] tone_exp;
    ufloat24_t                  load;
    hmat_t                      h;
  } gram_q_t;

  // Inverse R, value = mantissa * 2^(exponent - 23)
  typedef struct packed {
    tone_hdr_t                   hdr;
    logic                        ill_cond;
    logic                        det_floored;
    logic                        invalid;
    logic signed [ExpW-1:0]      exponent;
    logic signed [3:0][InvW-1:0] diag;
    cplx24_t [5:0]               off;
  } inv_out_t;

  // Weight word as stored in a bank
  typedef struct packed {
    logic                              pad;
    logic                              valid;
    logic                              det_floored;
    logic                              ill_cond;
    logic [ReasonCodeW-1:0]            reason;
    logic signed [ExpW-1:0]            exponent;
    gain_t [MaxStreams-1:0]            gain;
    logic [MaxStreams-1:0][SinrW-1:0]  sinr;
    cplxw_t [MaxStreams*MaxChains-1:0] w;
  } wword_t;

  // Normalized H as stored in a bank in long-delay mode
  typedef struct packed {
    logic [49:0]                                   pad;
    logic [StreamCountW-1:0]                       nstreams;
    logic [ReasonCodeW-1:0]                        reason;
    logic                                          valid;
    logic signed [ToneExpW-1:0]                    tone_exp;
    logic [2*MaxChains*MaxStreams-1:0][HwordW-1:0] h;
  } hword_t;

  // Bank tag, written when the bank is claimed and when ingest has the scales
  typedef struct packed {
    logic                             clean;
    logic [TagW-1:0]                  src_tag;
    logic [ToneCountW-1:0]            tone_count;
    logic [MaxChains-1:0]             chain_mask;
    logic [RuSelW-1:0]                ru_sel;
    policy_e                          policy;
    logic [NwCodeW-1:0]               nw_code;
    logic [MaxChains-1:0][ScaleW-1:0] scale;
    noise_var_t [MaxChains-1:0]       noise_eff;
  } bank_tag_t;

  // Channel-estimate job from the sequencer to ingest
  typedef struct packed {
    logic                       detect;
    logic [BankW-1:0]           detect_bank;
    role_e                      role;
    logic [BankW-1:0]           bank;
    logic [TagW-1:0]            tag;
    logic [ToneCountW-1:0]      tone_count;
    logic [MaxChains-1:0]       chain_mask;
    noise_var_t [MaxChains-1:0] noise_var;
    ru_table_t                  ru_table;
    logic [CtxW-1:0]            ctx;
  } chest_job_t;

  // Background build job in long-delay mode
  typedef struct packed {
    logic [BankW-1:0]      bank;
    logic [TagW-1:0]       tag;
    logic [ToneCountW-1:0] tone_count;
    logic [IntervalW-1:0]  interval;
  } bg_job_t;

  // Framing outcome of a channel-estimate job
  typedef struct packed {
    logic                  closed_by_tag;
    logic                  early_last;
    logic                  order_error;
    logic                  range_error;
    logic                  extra_beats;
    logic [ToneCountW-1:0] watermark;
  } chest_status_t;

  // Detector verdict for a reuse packet
  typedef struct packed {
    logic            trip;
    logic [TagW-1:0] tag;
    cplx16_t         corr;
    derate_t         derate;
  } verdict_t;

  // One data tone admitted into the equalizer
  typedef struct packed {
    logic                    last;
    logic                    sinr_first;
    logic                    ru_last;
    logic                    pkt_last_ru;
    logic [ReasonCodeW-1:0]  reason;
    logic [CtxW-1:0]         ctx;
    logic [BankW-1:0]        bank;
    logic [RuW-1:0]          ru;
    logic [StreamCountW-1:0] nstreams;
    logic [BitsW-1:0]        bits_m1;
    logic [TagW-1:0]         tag;
    logic [SymbolW-1:0]      symbol;
    logic [ToneW-1:0]        tone;
    cplx16_t                 phase;
    cplx16_t                 corr;
    derate_t                 derate;
    yvec_t                   y;
  } eq_job_t;

  // Channel-estimate tap into the detector
  typedef struct packed {
    logic                       detect;
    logic [BankW-1:0]           detect_bank;
    logic                       eoj;
    logic                       dummy;
    role_e                      role;
    logic [BankW-1:0]           bank;
    logic [CtxW-1:0]            ctx;
    logic [TagW-1:0]            tag;
    logic [ToneW-1:0]           tone;
    logic [ToneCountW-1:0]      tone_count;
    noise_var_t [MaxChains-1:0] noise_eff;
    hmat_t                      h;
  } track_tap_t;

  typedef enum logic [1:0] {
    BankCmdClaim   = 2'd0,
    BankCmdLive    = 2'd1,
    BankCmdRelease = 2'd2,
    BankCmdDiscard = 2'd3
  } bank_cmd_e;

  typedef struct packed {
    bank_cmd_e op;
    logic [BankW-1:0] bank;
    bank_tag_t tag;
  } bank_cmd_t;

  // Event pulses to the counters and sticky flags
  typedef struct packed {
    logic                      packet;
    logic                      tone_out;
    logic [2**ReasonCodeW-1:0] erasure;
    logic [NumMalformed-1:0]   malformed;
    logic                      chest_dropped;
    logic                      data_dropped;
    logic                      trip;
    logic                      fifo_stall;
    logic                      ill_cond;
    logic                      late_build;
    logic                      sinr_dropped;
    logic                      bank_read_invalid;
    logic                      inv_invalid;
    logic                      flush_done;
    logic [NumSatUnits-1:0]    sat;
  } events_t;

  // Status seen by software
  typedef struct packed {
    logic                       flush_busy;
    logic                       idle;
    logic [2:0]                 contexts;
    bank_state_e [NumBanks-1:0] bank_state;
  } status_t;

endpackage
