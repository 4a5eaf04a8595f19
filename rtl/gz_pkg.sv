// Shared widths, geometry, pipeline stages, slot types and register map.
package gz_pkg;

  // WIDTHS
  localparam int unsigned BusW = 256;
  localparam int unsigned NumLanes = 32;
  localparam int unsigned LaneW = 5;
  localparam int unsigned VecBytes = 8;
  localparam int unsigned VecW = 64;
  localparam int unsigned TsW = 64;
  localparam int unsigned CountW = 48;
  localparam int unsigned IdW = 11;
  localparam int unsigned RecW = 128;
  localparam int unsigned TokW = 16;

  localparam logic [CountW-1:0] CountMax = {CountW{1'b1}};

  // D-LEFT GEOMETRY
  localparam int unsigned NumBanks = 4;
  localparam int unsigned NumWays = 4;
  localparam int unsigned BankW = 2;
  localparam int unsigned WayW = 2;

  localparam int unsigned DictSets = 64;
  localparam int unsigned DictSetW = 6;
  localparam int unsigned DictEntries = 1024;
  localparam int unsigned DictStash = 16;
  localparam int unsigned DictUsedW = 11;
  localparam logic [IdW-1:0] StashIdBase = 11'd1024;
  localparam logic [IdW-1:0] OverflowId = 11'd2047;

  localparam int unsigned TransKeyW = 2 * IdW;
  localparam int unsigned TransSets = 256;
  localparam int unsigned TransSetW = 8;
  localparam int unsigned TransEntries = 4096;
  localparam int unsigned TransStash = 32;
  localparam int unsigned TransIdxW = 13;
  localparam logic [TransIdxW-1:0] TransStashBase = 13'd4096;

  localparam int unsigned DirSets = 128;
  localparam int unsigned DirSetW = 7;
  localparam int unsigned DirEntries = 2048;
  localparam int unsigned DirStash = 16;
  localparam int unsigned DirIdxW = 12;
  localparam logic [DirIdxW-1:0] DirStashBase = 12'd2048;
  localparam int unsigned SigW = 44;

  localparam int unsigned RingTokens = 4096;
  localparam int unsigned PoolChunks = 2048;
  localparam int unsigned ChunkW = 11;
  localparam int unsigned MaxTxnTokens = 256;
  localparam int unsigned JobSlots = 16;
  localparam int unsigned MaxIdle = 8;
  localparam int unsigned EvtDepth = 64;

  // PIPELINE STAGES
  // A stage number is the clock edge, counted from the sampling edge, that loads the named register.
  localparam int unsigned StgProbe = 1;     // probe slot out of gz_probe
  localparam int unsigned StgIdSlot = 5;    // classified ID slot out of gz_dict
  localparam int unsigned StgDictSrc = 8;   // dictionary source bundle
  localparam int unsigned StgTransSrc = 11; // transition source bundle
  localparam int unsigned StgClose = 8;     // transaction close or cut record out of gz_comp
  localparam int unsigned StgTxnSrc = 14;   // new-transaction source
  localparam int unsigned StgTrig = 16;     // trig_o register

  // SLOTS
  typedef enum logic [1:0] {
    SLOT_SAMPLE   = 2'd0,
    SLOT_PRE_FROM = 2'd1,
    SLOT_PRE_TO   = 2'd2,
    SLOT_FLUSH    = 2'd3
  } slot_kind_e;

  typedef enum logic [1:0] {
    RUN_FIRST  = 2'd0,  // first sample after arm, no predecessor
    RUN_CHANGE = 2'd1,  // ID differs from the previous sample
    RUN_START  = 2'd2,  // second sample of a run
    RUN_CONT   = 2'd3   // third or later sample of a run
  } run_cls_e;

  typedef struct packed {
    logic             valid;
    slot_kind_e       kind;
    logic             first;       // first sample after arm
    logic             same_prev;   // vector equals the previous sample's vector
    logic             idle_match;  // user idle pattern matched
    logic [VecW-1:0]  vec;
  } probe_slot_t;

  typedef struct packed {
    logic             valid;
    slot_kind_e       kind;
    run_cls_e         cls;
    logic             idle_match;
    logic             new_state;   // this sample inserted its vector
    logic             dict_fail;   // vector could not be placed, id is OverflowId
    logic [IdW-1:0]   prev_id;     // ID of the previous sample, undefined for RUN_FIRST
    logic [IdW-1:0]   id;
  } id_slot_t;

  typedef struct packed {
    logic             valid;       // an armed sample
    logic             new_state;
    logic             state_sat;
  } dict_src_t;

  typedef struct packed {
    logic             valid;       // an armed sample
    logic             first;
    logic             new_trans;
    logic             forbidden;
    logic             trans_sat;
    logic [IdW-1:0]   from_id;
    logic [IdW-1:0]   to_id;
  } trans_src_t;

  typedef struct packed {
    logic                valid;    // new-transaction source for the sample at StgTxnSrc
    logic                runaway;
    logic [DirIdxW-1:0]  dir_index;
  } txn_src_t;

  typedef struct packed {
    logic                valid;    // late store or transaction-count saturation
    logic                late;
    logic                txn_sat;
    logic                runaway;
    logic [DirIdxW-1:0]  dir_index;
  } txn_evt_t;


  // TRANSACTION HALF
  typedef struct packed {
    logic               valid;      // a transaction closed or was cut
    logic [SigW-1:0]    signature;
    logic [8:0]         tokens;     // 1 to 256
    logic               runaway;
  } txn_close_t;

  typedef struct packed {
    logic [MaxIdle-1:0]          idle_valid;
    logic [MaxIdle-1:0][IdW-1:0] idle_id;
    logic [31:0]                 txn_empty;
    logic [31:0]                 txn_abandoned;
    logic [31:0]                 txn_runaway;
  } comp_stat_t;

  // EVENT SOURCES
  typedef enum int unsigned {
    SRC_NEW_STATE = 0,
    SRC_NEW_TRANS = 1,
    SRC_FORBIDDEN = 2,
    SRC_STATE_SAT = 3,
    SRC_TRANS_SAT = 4,
    SRC_NEW_TXN   = 5,
    SRC_LATE_TXN  = 6,
    SRC_TXN_SAT   = 7
  } src_e;

  localparam int unsigned NumSrc = 8;
  localparam int unsigned NumTrigSrc = 6;

  // RECORDS
  typedef enum logic [3:0] {
    REC_EVENT = 4'h1,
    REC_STATE = 4'h2,
    REC_TRANS = 4'h3,
    REC_DIR   = 4'h4,
    REC_CHUNK = 4'h5
  } rec_type_e;

  typedef struct packed {
    rec_type_e           rtype;      // [127:124]
    logic [NumSrc-1:0]   sources;    // [123:116]
    logic [IdW-1:0]      from_id;    // [115:105]
    logic [IdW-1:0]      to_id;      // [104:94]
    logic [DirIdxW-1:0]  dir_index;  // [93:82]
    logic                first;      // [81]
    logic                runaway;    // [80]
    logic [15:0]         reserved;   // [79:64]
    logic [TsW-1:0]      timestamp;  // [63:0]
  } evt_rec_t;

  // CONFIGURATION (shadow registers, applied at ARM)
  typedef struct packed {
    logic [VecBytes-1:0][LaneW-1:0] lane_sel;
    logic [VecW-1:0]                vec_mask;
    logic [VecW-1:0]                idle_value;
    logic [VecW-1:0]                idle_care;
    logic                           user_idle_en;
    logic                           learn_en;
    logic [9:0]                     idle_threshold;  // C, 2 to 1023
    logic [3:0]                     max_depth;       // 2 to 8
    logic [NumTrigSrc-1:0]          trig_en;
    logic [NumSrc-1:0]              evt_en;
  } cfg_t;

  // TABLE ACCESS
  typedef enum logic [1:0] {
    TBL_STATE = 2'd0,
    TBL_TRANS = 2'd1,
    TBL_DIR   = 2'd2,
    TBL_CHUNK = 2'd3
  } tbl_sel_e;

  typedef struct packed {
    logic              valid;
    logic [VecW-1:0]   vec;
    logic [CountW-1:0] count;
  } state_entry_t;

  typedef struct packed {
    logic              valid;
    logic              forbidden;
    logic              required;
    logic [IdW-1:0]    from_id;
    logic [IdW-1:0]    to_id;
    logic [CountW-1:0] count;
  } trans_entry_t;

  typedef struct packed {
    logic              forbidden;
    logic              required;
    logic [CountW-1:0] count;
  } preload_t;

  typedef enum logic [1:0] {
    PRE_OK        = 2'd0,
    PRE_DICT_FULL = 2'd1,
    PRE_TRANS_FULL = 2'd2
  } pre_status_e;

  typedef struct packed {
    logic                valid;
    logic [SigW-1:0]     signature;
    logic [ChunkW-1:0]   head;
    logic [7:0]          length_m1;
    logic                runaway;
    logic [CountW-1:0]   count;
  } dir_entry_t;

  typedef struct packed {
    logic [3:0][TokW-1:0] tokens;
    logic [ChunkW-1:0]    next;
  } chunk_entry_t;

  // RUN STATES
  typedef enum logic [1:0] {
    RUN_DISARMED = 2'd0,
    RUN_ARMED    = 2'd1,
    RUN_DRAINING = 2'd2,
    RUN_HALTED   = 2'd3
  } run_state_e;

  // UNIT STATUS
  typedef struct packed {
    logic [TsW-1:0] samples;      // armed samples
    logic [TsW-1:0] unarmed;      // valid samples while not armed
  } probe_stat_t;

  typedef struct packed {
    logic [DictUsedW-1:0] used;
    logic                 full;       // sticky, first insert failure seen
    logic                 fail_pulse; // first insert failure this cycle
    logic [CountW-1:0]    ovf_count;  // samples folded into OverflowId
  } dict_stat_t;

  typedef struct packed {
    logic [TransIdxW-1:0] used;
    logic                 full;
    logic                 fail_pulse;
    logic [CountW-1:0]    ovf_count;  // transition-overflow counter
  } trans_stat_t;

  typedef struct packed {
    logic [31:0] merged;
    logic [31:0] drops;
    logic [6:0]  level;
    logic        drop_pulse;
    logic        merge_pulse;
    logic [NumSrc-1:0] src_pulse;     // sources seen this cycle, before enables
  } trig_stat_t;


  typedef struct packed {
    logic [DirIdxW-1:0] used;
    logic [ChunkW:0]    pool_free;
    logic               full;         // sticky, first directory insert failure
    logic               fail_pulse;
    logic               drop_pulse;   // a transaction was dropped this cycle
    logic               txn_sat;      // sticky, a transaction count saturated
    logic [31:0]        txn_new;
    logic [31:0]        txn_known;
    logic [31:0]        txn_empty;
    logic [31:0]        txn_abandoned;
    logic [31:0]        txn_runaway;
    logic [31:0]        drop_jobq;
    logic [31:0]        drop_ring;
    logic [31:0]        drop_dir;
    logic [31:0]        drop_pool;
    logic [31:0]        txn_late;
    logic [MaxIdle-1:0]            idle_valid;
    logic [MaxIdle-1:0][IdW-1:0]   idle_id;
  } match_stat_t;

  typedef struct packed {
    logic        enable;
    logic        stream;  // destination taken at the enable
    logic [47:0] base;
    logic [31:0] size;
    logic [31:0] rdptr;
    logic [31:0] wmark;
  } trace_cfg_t;

  typedef struct packed {
    logic        idle;
    logic        error;
    logic [1:0]  resp;
    logic        full;
    logic        err_pulse;
    logic        wmark_pulse;
    logic [31:0] wrptr;
    logic [31:0] lost;
    logic        sweep_busy;
    logic        sweep_done_pulse;
    logic        sweep_cancelled;
    logic [31:0] sweep_records;
  } trace_stat_t;

  // REGISTER MAP
  localparam int unsigned AddrW = 12;
  typedef logic [AddrW-1:0] reg_addr_t;

  localparam reg_addr_t RegId          = 12'h000;
  localparam reg_addr_t RegVersion     = 12'h004;
  localparam reg_addr_t RegCmd         = 12'h008;
  localparam reg_addr_t RegStatus      = 12'h00C;
  localparam reg_addr_t RegIrqStatus   = 12'h010;
  localparam reg_addr_t RegIrqEnable   = 12'h014;
  localparam reg_addr_t RegError       = 12'h018;

  localparam reg_addr_t RegLaneSelLo   = 12'h020;
  localparam reg_addr_t RegLaneSelHi   = 12'h024;
  localparam reg_addr_t RegVecMaskLo   = 12'h028;
  localparam reg_addr_t RegVecMaskHi   = 12'h02C;
  localparam reg_addr_t RegIdleValueLo = 12'h030;
  localparam reg_addr_t RegIdleValueHi = 12'h034;
  localparam reg_addr_t RegIdleCareLo  = 12'h038;
  localparam reg_addr_t RegIdleCareHi  = 12'h03C;
  localparam reg_addr_t RegIdleCfg     = 12'h040;
  localparam reg_addr_t RegCompCfg     = 12'h044;
  localparam reg_addr_t RegTrigEnable  = 12'h048;
  localparam reg_addr_t RegEvtEnable   = 12'h04C;

  localparam reg_addr_t RegTblCtrl     = 12'h060;
  localparam reg_addr_t RegTblIndex    = 12'h064;
  localparam reg_addr_t RegTblStatus   = 12'h068;
  localparam reg_addr_t RegTblData0    = 12'h070;  // eight words to 0x08C
  localparam reg_addr_t RegPreFromLo   = 12'h090;
  localparam reg_addr_t RegPreFromHi   = 12'h094;
  localparam reg_addr_t RegPreToLo     = 12'h098;
  localparam reg_addr_t RegPreToHi     = 12'h09C;
  localparam reg_addr_t RegPreFlags    = 12'h0A0;
  localparam reg_addr_t RegPreCountLo  = 12'h0A4;
  localparam reg_addr_t RegPreCountHi  = 12'h0A8;

  localparam reg_addr_t RegEvtData0    = 12'h0B0;  // four words to 0x0BC
  localparam reg_addr_t RegEvtStatus   = 12'h0C0;

  localparam reg_addr_t RegSamplesLo   = 12'h100;
  localparam reg_addr_t RegSamplesHi   = 12'h104;
  localparam reg_addr_t RegUnarmedLo   = 12'h108;
  localparam reg_addr_t RegUnarmedHi   = 12'h10C;
  localparam reg_addr_t RegTimestampLo = 12'h110;
  localparam reg_addr_t RegTimestampHi = 12'h114;
  localparam reg_addr_t RegStatesUsed  = 12'h118;
  localparam reg_addr_t RegTransUsed   = 12'h11C;
  localparam reg_addr_t RegStateOvfLo  = 12'h120;
  localparam reg_addr_t RegStateOvfHi  = 12'h124;
  localparam reg_addr_t RegTransOvfLo  = 12'h128;
  localparam reg_addr_t RegTransOvfHi  = 12'h12C;
  localparam reg_addr_t RegTrigMerged  = 12'h130;
  localparam reg_addr_t RegEvtDrops    = 12'h134;

  localparam reg_addr_t RegTxnUsed     = 12'h140;
  localparam reg_addr_t RegTxnNew      = 12'h144;
  localparam reg_addr_t RegTxnKnown    = 12'h148;
  localparam reg_addr_t RegTxnEmpty    = 12'h14C;
  localparam reg_addr_t RegTxnAbandon  = 12'h150;
  localparam reg_addr_t RegTxnRunaway  = 12'h154;
  localparam reg_addr_t RegDropJobq    = 12'h158;
  localparam reg_addr_t RegDropRing    = 12'h15C;
  localparam reg_addr_t RegDropDir     = 12'h160;
  localparam reg_addr_t RegDropPool    = 12'h164;
  localparam reg_addr_t RegTxnLate     = 12'h168;
  localparam reg_addr_t RegPoolFree    = 12'h16C;
  localparam reg_addr_t RegIdleId0     = 12'h180;  // eight words to 0x19C

  localparam reg_addr_t RegTraceCtrl   = 12'h1C0;
  localparam reg_addr_t RegTraceBaseLo = 12'h1C4;
  localparam reg_addr_t RegTraceBaseHi = 12'h1C8;
  localparam reg_addr_t RegTraceSize   = 12'h1CC;
  localparam reg_addr_t RegTraceRdPtr  = 12'h1D0;
  localparam reg_addr_t RegTraceWrPtr  = 12'h1D4;
  localparam reg_addr_t RegTraceWmark  = 12'h1D8;
  localparam reg_addr_t RegTraceLost   = 12'h1DC;
  localparam reg_addr_t RegTraceStatus = 12'h1E0;
  localparam reg_addr_t RegSweepCtrl   = 12'h1E4;
  localparam reg_addr_t RegSweepStatus = 12'h1E8;

  // COMMAND BITS
  localparam int unsigned CmdArm         = 0;
  localparam int unsigned CmdDisarm      = 1;
  localparam int unsigned CmdClear       = 2;
  localparam int unsigned CmdPreload     = 3;
  localparam int unsigned CmdTblRead     = 4;
  localparam int unsigned CmdEvtPop      = 5;
  localparam int unsigned CmdSweepStart  = 6;
  localparam int unsigned CmdSweepCancel = 7;
  localparam int unsigned CmdTraceErrClr = 8;

  // INTERRUPT BITS (0 to 7 follow src_e)
  localparam int unsigned IrqDictFull   = 8;
  localparam int unsigned IrqTransFull  = 9;
  localparam int unsigned IrqDirFull    = 10;
  localparam int unsigned IrqCmdErr     = 11;
  localparam int unsigned IrqTblDone    = 12;
  localparam int unsigned IrqHalted     = 13;
  localparam int unsigned IrqDisarmed   = 14;
  localparam int unsigned IrqEvtDrop    = 15;
  localparam int unsigned IrqTrigMerged = 16;
  localparam int unsigned IrqTxnDrop    = 17;
  localparam int unsigned IrqTraceErr   = 18;
  localparam int unsigned IrqTraceWmark = 19;
  localparam int unsigned IrqSweepDone  = 20;
  localparam int unsigned NumIrq        = 21;

  localparam logic [31:0] BlockId = 32'h475A_4C41;
  localparam logic [31:0] BlockVersion = 32'h0001_0000;

endpackage
