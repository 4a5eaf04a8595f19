// Build sizes, register offsets and field positions of Guzheng-LAT for the testbench.
package gz_lat_regmap_pkg;

  // BUILD SIZES
`ifdef LAT_SMALL
  localparam int unsigned TbIdW = 4;
  localparam int unsigned TbSlots = 64;
`elsif LAT_NARROW
  localparam int unsigned TbIdW = 7;
  localparam int unsigned TbSlots = 64;
`else
  localparam int unsigned TbIdW = 12;
  localparam int unsigned TbSlots = 256;
`endif
  localparam int unsigned TbAddrW = 52;
  localparam int unsigned TbSlotW = $clog2(TbSlots);
  localparam int unsigned TbIds = 1 << TbIdW;

  // FIXED SIZES
  localparam int Classes = 8;
  localparam int Bins = 32;
  localparam int NumSrc = 7;
  localparam int EvtDepth = 256;
  localparam int TrigDelay = 8;    // edges from the handshake edge to trig_o and records
  localparam int CountDelay = 3;   // edges from the handshake edge to OUTSTANDING
  localparam int HistSettle = 16;  // cycles before a bin read that a completion is sure to be in

  // RESPONSE KINDS
  localparam bit [1:0] KindProgress = 2'd0;
  localparam bit [1:0] KindDone = 2'd1;
  localparam bit [1:0] KindError = 2'd2;
  localparam bit [1:0] KindRetry = 2'd3;

  // RUN STATES
  localparam bit [1:0] StDisarmed = 2'd0;
  localparam bit [1:0] StArmed = 2'd1;
  localparam bit [1:0] StHalted = 2'd3;

  // COMMAND BITS
  localparam int CmdArm = 0;
  localparam int CmdDisarm = 1;
  localparam int CmdClear = 2;
  localparam int CmdEvtPop = 3;
  localparam int CmdSlotRead = 4;

  // SOURCES
  localparam int SrcOrphan = 0;
  localparam int SrcDuplicate = 1;
  localparam int SrcError = 2;
  localparam int SrcSlow = 3;
  localparam int SrcLimit = 4;
  localparam int SrcFull = 5;
  localparam int SrcTimeout = 6;

  // IRQ_STATUS BITS
  localparam int IrqCmdErr = 8;
  localparam int IrqHalted = 9;
  localparam int IrqEvtDrop = 10;
  localparam int IrqTrigMerged = 11;
  localparam int IrqSlotDone = 12;
  localparam bit [31:0] IrqMask = 32'h0000_1F7F;

  // RECORD CHANNELS
  localparam int ChRsp0 = 0;
  localparam int ChRsp1 = 1;
  localparam int ChReq = 2;
  localparam int ChScan = 3;

  // REGISTER OFFSETS
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegVersion = 12'h004;
  localparam bit [11:0] RegCmd = 12'h008;
  localparam bit [11:0] RegStatus = 12'h00C;
  localparam bit [11:0] RegIrqStatus = 12'h010;
  localparam bit [11:0] RegIrqEnable = 12'h014;
  localparam bit [11:0] RegError = 12'h018;
  localparam bit [11:0] RegSettle = 12'h01C;
  localparam bit [11:0] RegTrigEnable = 12'h020;
  localparam bit [11:0] RegEvtEnable = 12'h024;
  localparam bit [11:0] RegRecCtrl = 12'h028;
  localparam bit [11:0] RegCaps = 12'h02C;
  localparam bit [11:0] RegEvtStatus = 12'h030;
  localparam bit [11:0] RegEvtData0 = 12'h040;
  localparam bit [11:0] RegSlotIndex = 12'h050;
  localparam bit [11:0] RegSlotStatus = 12'h054;
  localparam bit [11:0] RegSlotInfo = 12'h058;
  localparam bit [11:0] RegSlotStart = 12'h05C;
  localparam bit [11:0] RegSlotAge = 12'h060;
  localparam bit [11:0] RegSlotAddrLo = 12'h064;
  localparam bit [11:0] RegSlotAddrHi = 12'h068;
  localparam bit [11:0] RegClassMap0 = 12'h080;
  localparam bit [11:0] RegClassCfg0 = 12'h100;  // 0x20 a class
  localparam bit [11:0] RegStats0 = 12'h200;     // 0x40 a class
  localparam bit [11:0] RegTotals = 12'h400;
  localparam bit [11:0] RegUntracked = 12'h440;
  localparam bit [11:0] RegDuplicates = 12'h444;
  localparam bit [11:0] RegOrphans = 12'h448;
  localparam bit [11:0] RegStale = 12'h44C;
  localparam bit [11:0] RegUnmatched = 12'h450;
  localparam bit [11:0] RegTimeouts = 12'h454;
  localparam bit [11:0] RegEvtDrops = 12'h458;
  localparam bit [11:0] RegTrigMerged = 12'h45C;
  localparam bit [11:0] RegTimestampLo = 12'h460;
  localparam bit [11:0] RegTimestampHi = 12'h464;
  localparam bit [11:0] RegHist = 12'h800;

  // CLASS CONFIGURATION WORDS
  localparam bit [11:0] CfgTimeout = 12'h00;
  localparam bit [11:0] CfgSlow = 12'h04;
  localparam bit [11:0] CfgLimit = 12'h08;
  localparam bit [11:0] CfgBinCfg = 12'h0C;
  localparam bit [11:0] CfgBinBase = 12'h10;

  // STATISTICS BLOCK WORDS
  localparam bit [11:0] StComplLo = 12'h00;
  localparam bit [11:0] StComplHi = 12'h04;
  localparam bit [11:0] StLatSumLo = 12'h08;
  localparam bit [11:0] StLatSumHi = 12'h0C;
  localparam bit [11:0] StLatMin = 12'h10;
  localparam bit [11:0] StLatMax = 12'h14;
  localparam bit [11:0] StErrors = 12'h18;
  localparam bit [11:0] StRetries = 12'h1C;
  localparam bit [11:0] StAbandoned = 12'h20;
  localparam bit [11:0] StRequestsLo = 12'h24;
  localparam bit [11:0] StRequestsHi = 12'h28;
  localparam bit [11:0] StOutstanding = 12'h2C;
  localparam bit [11:0] StOutHwm = 12'h30;

  // RESET AND FIXED VALUES
  localparam bit [31:0] IdValue = 32'h475A_4C54;
  localparam bit [31:0] VersionValue = 32'h0001_0000;
  localparam bit [31:0] CapsValue = 32'(TbIdW) | (32'(TbSlotW) << 8) | (32'(TbAddrW) << 16);

  function automatic bit [11:0] class_cfg_addr(int cls, bit [11:0] word);
    return RegClassCfg0 + 12'(cls * 32) + word;
  endfunction

  function automatic bit [11:0] stats_addr(int cls, bit [11:0] word);
    return (cls == Classes) ? RegTotals + word : RegStats0 + 12'(cls * 64) + word;
  endfunction

  function automatic bit [11:0] hist_addr(int cls, int bin);
    return RegHist + 12'((cls * Bins + bin) * 4);
  endfunction

  // RECORD FIELDS
  typedef struct packed {
    bit [1:0]  channel;
    bit [5:0]  sources;
    bit [6:0]  opcode;
    bit [2:0]  cls;
    bit [9:0]  slot;
    bit [11:0] id;
    bit [55:0] ts;
    bit [31:0] value;
  } lat_record_t;

endpackage
