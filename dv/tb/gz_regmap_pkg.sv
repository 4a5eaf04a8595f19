// Register offsets and field values of Guzheng-ELA, shared by the testbench packages.
package gz_regmap_pkg;

  // REGISTER OFFSETS
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegVersion = 12'h004;
  localparam bit [11:0] RegCmd = 12'h008;
  localparam bit [11:0] RegStatus = 12'h00C;
  localparam bit [11:0] RegIrqStatus = 12'h010;
  localparam bit [11:0] RegIrqEnable = 12'h014;
  localparam bit [11:0] RegError = 12'h018;
  localparam bit [11:0] RegLaneSelLo = 12'h020;
  localparam bit [11:0] RegLaneSelHi = 12'h024;
  localparam bit [11:0] RegVecMaskLo = 12'h028;
  localparam bit [11:0] RegVecMaskHi = 12'h02C;
  localparam bit [11:0] RegIdleValueLo = 12'h030;
  localparam bit [11:0] RegIdleValueHi = 12'h034;
  localparam bit [11:0] RegIdleCareLo = 12'h038;
  localparam bit [11:0] RegIdleCareHi = 12'h03C;
  localparam bit [11:0] RegIdleCfg = 12'h040;
  localparam bit [11:0] RegCompCfg = 12'h044;
  localparam bit [11:0] RegTrigEnable = 12'h048;
  localparam bit [11:0] RegEvtEnable = 12'h04C;
  localparam bit [11:0] RegTblCtrl = 12'h060;
  localparam bit [11:0] RegTblIndex = 12'h064;
  localparam bit [11:0] RegTblStatus = 12'h068;
  localparam bit [11:0] RegTblData0 = 12'h070;
  localparam bit [11:0] RegPreFromLo = 12'h090;
  localparam bit [11:0] RegPreFromHi = 12'h094;
  localparam bit [11:0] RegPreToLo = 12'h098;
  localparam bit [11:0] RegPreToHi = 12'h09C;
  localparam bit [11:0] RegPreFlags = 12'h0A0;
  localparam bit [11:0] RegPreCountLo = 12'h0A4;
  localparam bit [11:0] RegPreCountHi = 12'h0A8;
  localparam bit [11:0] RegEvtData0 = 12'h0B0;
  localparam bit [11:0] RegEvtStatus = 12'h0C0;
  localparam bit [11:0] RegSamplesLo = 12'h100;
  localparam bit [11:0] RegSamplesHi = 12'h104;
  localparam bit [11:0] RegUnarmedLo = 12'h108;
  localparam bit [11:0] RegUnarmedHi = 12'h10C;
  localparam bit [11:0] RegTimestampLo = 12'h110;
  localparam bit [11:0] RegTimestampHi = 12'h114;
  localparam bit [11:0] RegStatesUsed = 12'h118;
  localparam bit [11:0] RegTransUsed = 12'h11C;
  localparam bit [11:0] RegStateOvfLo = 12'h120;
  localparam bit [11:0] RegStateOvfHi = 12'h124;
  localparam bit [11:0] RegTransOvfLo = 12'h128;
  localparam bit [11:0] RegTransOvfHi = 12'h12C;
  localparam bit [11:0] RegTrigMerged = 12'h130;
  localparam bit [11:0] RegEvtDrops = 12'h134;
  localparam bit [11:0] RegTxnUsed = 12'h140;
  localparam bit [11:0] RegTxnNew = 12'h144;
  localparam bit [11:0] RegTxnLate = 12'h168;
  localparam bit [11:0] RegPoolFree = 12'h16C;
  localparam bit [11:0] RegIdleId0 = 12'h180;
  localparam bit [11:0] RegIdleId7 = 12'h19C;
  localparam bit [11:0] RegTraceCtrl = 12'h1C0;
  localparam bit [11:0] RegTraceBaseLo = 12'h1C4;
  localparam bit [11:0] RegTraceBaseHi = 12'h1C8;
  localparam bit [11:0] RegTraceSize = 12'h1CC;
  localparam bit [11:0] RegTraceRdptr = 12'h1D0;
  localparam bit [11:0] RegTraceWrptr = 12'h1D4;
  localparam bit [11:0] RegTraceWmark = 12'h1D8;
  localparam bit [11:0] RegTraceLost = 12'h1DC;
  localparam bit [11:0] RegTraceStatus = 12'h1E0;
  localparam bit [11:0] RegSweepCtrl = 12'h1E4;
  localparam bit [11:0] RegSweepStatus = 12'h1E8;
  // Field values in the integer type of the package that reads them. The environment
  // takes them as int and the reference model as int unsigned, so each keeps its own
  // signedness in comparisons.
  /* verilator lint_off UNUSEDPARAM */
  virtual class gz_regmap_fields #(type T = int);
    // CMD BITS
    localparam T CmdArm = 0;
    localparam T CmdDisarm = 1;
    localparam T CmdClear = 2;
    localparam T CmdPreload = 3;
    localparam T CmdTblRead = 4;
    localparam T CmdEvtPop = 5;
    localparam T CmdSweepStart = 6;
    localparam T CmdSweepCancel = 7;
    localparam T CmdTraceErrClr = 8;

    // STATUS FIELDS
    localparam T RunDisarmed = 0;
    localparam T RunArmed = 1;
    localparam T RunDraining = 2;
    localparam T RunHalted = 3;
    localparam T StatusDictFull = 2;
    localparam T StatusTransFull = 3;

    // IRQ_STATUS BITS
    localparam T IrqDictFull = 8;
    localparam T IrqTransFull = 9;
    localparam T IrqDirFull = 10;
    localparam T IrqCmdErr = 11;
    localparam T IrqTblDone = 12;
    localparam T IrqHalted = 13;
    localparam T IrqDisarmed = 14;
    localparam T IrqEvtDrop = 15;
    localparam T IrqTrigMerged = 16;
    localparam T IrqTxnDrop = 17;
    localparam T IrqTraceErr = 18;
    localparam T IrqTraceWmark = 19;
    localparam T IrqSweepDone = 20;

    // TBL_CTRL TABLES AND INDEXES
    localparam T TableState = 0;
    localparam T TableTrans = 1;
    localparam T TableDir = 2;
    localparam T TableChunk = 3;
    localparam T OverflowId = 2047;
    localparam T DictEntries = 1040;  // 1024 ways and 16 stash slots
    localparam T TransEntries = 4128;  // 4096 ways and 32 stash slots

    // TABLE IDS OF THE HASH
    localparam T HashDict = 1;
    localparam T HashTrans = 2;
    localparam T HashDir = 3;
  endclass
  /* verilator lint_on UNUSEDPARAM */

endpackage
