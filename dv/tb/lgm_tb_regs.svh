// Register map used by the tests

localparam logic [11:0] RegId = 12'h000;
localparam logic [11:0] RegParams = 12'h004;
localparam logic [11:0] RegCtrl = 12'h008;
localparam logic [11:0] RegStatus = 12'h00c;
localparam logic [11:0] RegFlags = 12'h010;
localparam logic [11:0] RegIrqEnable = 12'h014;
localparam logic [11:0] RegPivotLimit = 12'h020;
localparam logic [11:0] RegLoadFloor = 12'h028;
localparam logic [11:0] RegIllDerate = 12'h040;
localparam logic [11:0] RegLlrScale = 12'h044;
localparam logic [11:0] RegLdInterval = 12'h048;
localparam logic [11:0] RegDataTimeout = 12'h04c;
localparam logic [11:0] RegRuBase = 12'h100;
localparam logic [11:0] RegCntPackets = 12'h200;
localparam logic [11:0] RegCntTonesOut = 12'h204;
localparam logic [11:0] RegCntErasures = 12'h208;
localparam logic [11:0] RegCntMalformed = 12'h228;
localparam logic [11:0] RegCntChestDropped = 12'h260;
localparam logic [11:0] RegCntDataDropped = 12'h264;
localparam logic [11:0] RegCntTrips = 12'h268;
localparam logic [11:0] RegCntFifoStalls = 12'h26c;
localparam logic [11:0] RegCntIllCond = 12'h270;
localparam logic [11:0] RegCntSat = 12'h284;

localparam logic [31:0] IdValue = 32'h4c47_4d31;

localparam logic [31:0] CtrlEnable = 32'h1;
localparam logic [31:0] CtrlSoftReset = 32'h2;
localparam logic [31:0] CtrlFlush = 32'h4;

localparam logic [31:0] StatusIdle = 32'h1;
localparam logic [31:0] StatusFlushBusy = 32'h2;
localparam logic [31:0] StatusSoftResetBusy = 32'h4;

localparam int unsigned FlagDescError = 0;
localparam int unsigned FlagChestFraming = 1;
localparam int unsigned FlagDataFraming = 2;
localparam int unsigned FlagBeatDropped = 3;
localparam int unsigned FlagTrip = 4;
localparam int unsigned FlagFlushDone = 9;
localparam int unsigned FlagCounterSaturated = 12;
localparam int unsigned NumFlags = 13;

// Read-write registers with their reset values and writable bits
typedef struct {
  logic [11:0] addr;
  logic [31:0] reset;
  logic [31:0] mask;
  string       name;
} reg_info_t;

localparam int unsigned NumRwRegs = 13;

function automatic reg_info_t rw_reg(int index);
  case (index)
    0: return '{12'h014, 32'h0000_0000, 32'h0000_1fff, "IRQ_ENABLE"};
    1: return '{12'h020, 32'h0000_ac00, 32'h0000_ffff, "PIVOT_LIMIT"};
    2: return '{12'h024, 32'h0000_2000, 32'h0000_ffff, "DET_FLOOR"};
    3: return '{12'h028, 32'h0000_0400, 32'hffff_ffff, "LOAD_FLOOR"};
    4: return '{12'h02c, 32'h0000_0f01, 32'h0000_0fff, "NOISE_FLOOR"};
    5: return '{12'h030, 32'h0000_e666, 32'h0000_ffff, "CORR_THRESH"};
    6: return '{12'h034, 32'h2000_0800, 32'hffff_ffff, "GAIN_WINDOW"};
    7: return '{12'h038, 32'h0000_2000, 32'h0000_ffff, "SNR_WINDOW"};
    8: return '{12'h03c, 32'h0c80_0200, 32'h0fff_0fff, "SINR_CLAMP"};
    9: return '{12'h040, 32'h0000_0040, 32'h0000_00ff, "ILL_DERATE"};
    10: return '{12'h044, 32'h0000_0100, 32'h0000_ffff, "LLR_SCALE"};
    11: return '{12'h048, 32'h0000_0000, 32'h0000_00ff, "LD_INTERVAL"};
    default: return '{12'h04c, 32'h0000_2000, 32'h0000_ffff, "DATA_TIMEOUT"};
  endcase
endfunction

// Counters from packets to the last saturation count
localparam logic [11:0] CounterFirst = 12'h200;
localparam logic [11:0] CounterLast = 12'h29c;

function automatic logic [11:0] reg_ru_entry(int ru_table, int ru);
  return RegRuBase + 12'(4 * (MaxRus * ru_table + ru));
endfunction

function automatic logic [11:0] reg_malformed(malformed_e kind);
  return RegCntMalformed + 12'(4 * int'(kind));
endfunction

function automatic logic [11:0] reg_erasures(logic [3:0] reason);
  return RegCntErasures + 12'(4 * (int'(reason) - 2));
endfunction
