// Shared widths, pipeline stages, unit interfaces and register map of gz_lat.
package gz_lat_pkg;

  // WIDTHS
  localparam int unsigned IdMaxW = 12;
  localparam int unsigned AddrMaxW = 64;
  localparam int unsigned OpcodeW = 7;
  localparam int unsigned Opcodes = 128;
  localparam int unsigned ClassW = 3;
  localparam int unsigned Classes = 8;
  localparam int unsigned BinW = 5;
  localparam int unsigned Bins = 32;
  localparam int unsigned HistIdxW = ClassW + BinW;   // class and bin of one histogram word
  localparam int unsigned SlotMaxW = 10;
  localparam int unsigned SlotsMax = 1024;
  localparam int unsigned OutW = SlotMaxW + 1;        // outstanding count, 0 to Slots
  localparam int unsigned TsW = 64;
  localparam int unsigned StampW = 32;                // start time, latency and age
  localparam int unsigned RecTsW = 56;
  localparam int unsigned RecW = 128;
  localparam int unsigned SettleW = 16;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned BigW = 48;                  // completion and request counters
  localparam int unsigned SumW = 64;
  localparam int unsigned CntW = 32;                  // other counters and histogram bins
  localparam int unsigned NumSrc = 7;
  localparam int unsigned NumRec = 4;                 // records a cycle: rsp0, rsp1, request, scanner
  localparam int unsigned EvtDepth = 256;
  localparam int unsigned EvtLevelW = 9;

  localparam logic [StampW-1:0] StampMax = {StampW{1'b1}};
  localparam logic [CntW-1:0] CntMax = {CntW{1'b1}};
  localparam logic [BigW-1:0] BigMax = {BigW{1'b1}};
  localparam logic [SumW-1:0] SumMax = {SumW{1'b1}};

  // PIPELINE STAGES
  // A stage number is the clock edge, counted from the handshake edge, that
  // loads the named register. A timeout counts from the edge that ends the
  // cycle of its age compare.
  localparam int unsigned StgPort = 0;     // handshake registers out of gz_lat_port
  localparam int unsigned StgHit = 1;      // CAM hit vectors and untracked bits
  localparam int unsigned StgDecide = 2;   // table and untracked set updated, decision out
  localparam int unsigned StgCount = 3;    // outstanding counts and high-water marks
  localparam int unsigned StgResult = 4;   // table result with latency out of gz_lat_table
  localparam int unsigned StgSrc = 6;      // slow and limit flags, timeout out of gz_lat_scan
  localparam int unsigned StgTrig = 8;     // trig_o, record write, IRQ bits, statistics

  // RUN STATE
  typedef enum logic [1:0] {
    ST_DISARMED = 2'd0,
    ST_ARMED    = 2'd1,
    ST_HALTED   = 2'd3
  } run_state_e;

  // RESPONSE KINDS
  typedef enum logic [1:0] {
    RSP_PROGRESS = 2'd0,
    RSP_DONE     = 2'd1,
    RSP_ERROR    = 2'd2,
    RSP_RETRY    = 2'd3
  } rsp_kind_e;

  // SOURCES
  typedef enum logic [2:0] {
    SRC_ORPHAN    = 3'd0,
    SRC_DUPLICATE = 3'd1,
    SRC_ERROR     = 3'd2,
    SRC_SLOW      = 3'd3,
    SRC_LIMIT     = 3'd4,
    SRC_FULL      = 3'd5,
    SRC_TIMEOUT   = 3'd6
  } source_e;

  typedef enum logic [1:0] {
    CH_RSP0 = 2'd0,
    CH_RSP1 = 2'd1,
    CH_REQ  = 2'd2,
    CH_SCAN = 2'd3
  } channel_e;

  // TABLE OUTCOMES
  typedef enum logic [1:0] {
    RSP_HIT       = 2'd0,  // the ID had a valid slot
    RSP_UNTRACKED = 2'd1,  // the ID was in the untracked set
    RSP_STALE     = 2'd2,  // no slot, inside the settle window
    RSP_ORPHAN    = 2'd3   // no slot, after the settle window
  } rsp_outcome_e;

  typedef enum logic [1:0] {
    REQ_ALLOC    = 2'd0,   // a free slot was taken
    REQ_TAKEOVER = 2'd1,   // the ID had a valid slot, which the request took over
    REQ_FULL     = 2'd2    // no free slot, the ID went into the untracked set
  } req_outcome_e;

  // CONFIGURATION
  typedef struct packed {
    logic [StampW-1:0] timeout;   // 0 disables
    logic [StampW-1:0] slow;
    logic [OutW-1:0]   limit;
    logic              bin_linear;
    logic [ShiftW-1:0] bin_shift;
    logic [StampW-1:0] bin_base;
  } class_cfg_t;

  typedef struct packed {
    logic [Opcodes-1:0][ClassW-1:0] class_map;
    class_cfg_t [Classes-1:0]       cls;
    logic [NumSrc-1:0]              trig_en;
    logic [NumSrc-1:0]              evt_en;
  } cfg_t;

  // PORT FRONT END OUT (StgPort)
  typedef struct packed {
    logic                valid;     // request handshake at the edge
    logic                armed;     // run state before the edge was ARMED
    logic [IdMaxW-1:0]   id;
    logic [OpcodeW-1:0]  opcode;
    logic [ClassW-1:0]   cls;       // from the active class map
    logic [AddrMaxW-1:0] addr;
    logic [TsW-1:0]      ts;        // timestamp of the handshake
  } lat_req_t;

  typedef struct packed {
    logic                valid;     // response handshake at the edge
    logic                armed;
    logic                settling;  // settle counter below SETTLE at the edge
    logic [IdMaxW-1:0]   id;
    rsp_kind_e           kind;
    logic [TsW-1:0]      ts;
  } lat_rsp_t;

  // TABLE DECISION (StgDecide)
  // Outstanding-count updates of one cycle, in rsp0, rsp1, request order.
  typedef struct packed {
    logic                retire0;   // rsp0 retired a slot of class cls0
    logic [ClassW-1:0]   cls0;
    logic                retire1;
    logic [ClassW-1:0]   cls1;
    logic                alloc;     // request allocated or took over a slot of class cls
    logic                takeover;  // with alloc: old transaction of class old_cls dropped
    logic [ClassW-1:0]   cls;
    logic [ClassW-1:0]   old_cls;
    logic                armed;     // request handshake was armed
  } lat_count_upd_t;

  // Slot event committed at the previous edge, for the scanner's cancels.
  typedef struct packed {
    logic                valid;
    logic [SlotMaxW-1:0] slot;
  } lat_slot_evt_t;

  // Scanner copy of the payload, written at allocation and takeover.
  typedef struct packed {
    logic [StampW-1:0]   start;
    logic [ClassW-1:0]   cls;
    logic [OpcodeW-1:0]  opcode;
    logic [AddrMaxW-1:0] addr;
  } lat_scan_pay_t;

  // Flop state of one slot, read by the scanner.
  typedef struct packed {
    logic                valid;
    logic                reported;
    logic                old;
    logic [ClassW-1:0]   cls;
    logic [IdMaxW-1:0]   id;
  } lat_slot_state_t;

  // Reported and old marks from the scanner; an event on the slot at the same edge wins.
  typedef struct packed {
    logic                valid;
    logic [SlotMaxW-1:0] slot;
    logic                reported;
    logic                old;
  } lat_scan_set_t;

  // TABLE RESULT (StgResult)
  typedef struct packed {
    logic                valid;
    logic                armed;
    rsp_kind_e           kind;
    rsp_outcome_e        outcome;
    logic [SlotMaxW-1:0] slot;      // valid for RSP_HIT
    logic [ClassW-1:0]   cls;       // valid for RSP_HIT
    logic [OpcodeW-1:0]  opcode;    // valid for RSP_HIT
    logic [IdMaxW-1:0]   id;
    logic [TsW-1:0]      ts;
    logic [StampW-1:0]   latency;   // RSP_HIT with DONE or ERROR, else zero
  } lat_rsp_res_t;

  typedef struct packed {
    logic                valid;
    logic                armed;
    req_outcome_e        outcome;
    logic                untracked_dup; // the ID was in the untracked set, its old entry abandoned
    logic [SlotMaxW-1:0] slot;          // valid for REQ_ALLOC and REQ_TAKEOVER
    logic [ClassW-1:0]   cls;
    logic [ClassW-1:0]   old_cls;       // valid for REQ_TAKEOVER
    logic [OpcodeW-1:0]  opcode;
    logic [IdMaxW-1:0]   id;
    logic [TsW-1:0]      ts;
  } lat_req_res_t;

  // TIMEOUT (StgSrc, counted from the compare)
  typedef struct packed {
    logic                valid;
    logic                armed;     // run state before the compare's closing edge was ARMED
    logic [SlotMaxW-1:0] slot;
    logic [ClassW-1:0]   cls;
    logic [OpcodeW-1:0]  opcode;
    logic [IdMaxW-1:0]   id;
    logic [TsW-1:0]      ts;        // timestamp of the compare cycle
    logic [StampW-1:0]   age;
  } lat_tmo_t;

  // INDIRECT SLOT READ
  typedef struct packed {
    logic                valid;
    logic                reported;
    logic                old;
    logic                changed;   // the slot had an event while the read was in flight
    logic [ClassW-1:0]   cls;
    logic [OpcodeW-1:0]  opcode;
    logic [IdMaxW-1:0]   id;
    logic [StampW-1:0]   start;
    logic [StampW-1:0]   age;
    logic [AddrMaxW-1:0] addr;
  } lat_slot_info_t;

  // EVENT RECORD
  typedef struct packed {
    channel_e                channel;
    logic [SRC_FULL:0]       sources;  // orphan to full; a scanner record is a timeout
    logic [OpcodeW-1:0]      opcode;
    logic [ClassW-1:0]       cls;
    logic [SlotMaxW-1:0]     slot;
    logic [IdMaxW-1:0]       id;
    logic [RecTsW-1:0]       ts;
    logic [StampW-1:0]       value;    // latency, or age for a timeout
  } lat_rec_t;

  // Statistics of one class, or of the block.
  typedef struct packed {
    logic [BigW-1:0]   compl;
    logic [SumW-1:0]   lat_sum;
    logic [StampW-1:0] lat_min;
    logic [StampW-1:0] lat_max;
    logic [CntW-1:0]   errors;
    logic [CntW-1:0]   retries;
    logic [CntW-1:0]   abandoned;
    logic [BigW-1:0]   requests;
    logic [OutW-1:0]   outstanding;
    logic [OutW-1:0]   hwm;
  } lat_stat_t;

  typedef struct packed {
    logic [CntW-1:0]   untracked;
    logic [CntW-1:0]   duplicates;
    logic [CntW-1:0]   orphans;
    logic [CntW-1:0]   stale;
    logic [CntW-1:0]   unmatched;
    logic [CntW-1:0]   timeouts;
  } lat_block_cnt_t;

  // REGISTER MAP
  typedef logic [11:0] reg_addr_t;

  localparam logic [31:0] LatIdValue = 32'h475A_4C54;
  localparam logic [31:0] LatVersionValue = 32'h0001_0000;

  localparam reg_addr_t RegId          = 12'h000;
  localparam reg_addr_t RegVersion     = 12'h004;
  localparam reg_addr_t RegCmd         = 12'h008;
  localparam reg_addr_t RegStatus      = 12'h00C;
  localparam reg_addr_t RegIrqStatus   = 12'h010;
  localparam reg_addr_t RegIrqEnable   = 12'h014;
  localparam reg_addr_t RegError       = 12'h018;
  localparam reg_addr_t RegSettle      = 12'h01C;
  localparam reg_addr_t RegTrigEnable  = 12'h020;
  localparam reg_addr_t RegEvtEnable   = 12'h024;
  localparam reg_addr_t RegRecCtrl     = 12'h028;
  localparam reg_addr_t RegCaps        = 12'h02C;
  localparam reg_addr_t RegEvtStatus   = 12'h030;
  localparam reg_addr_t RegEvtData0    = 12'h040;  // four words to 0x04C
  localparam reg_addr_t RegSlotIndex   = 12'h050;
  localparam reg_addr_t RegSlotStatus  = 12'h054;
  localparam reg_addr_t RegSlotInfo    = 12'h058;
  localparam reg_addr_t RegSlotStart   = 12'h05C;
  localparam reg_addr_t RegSlotAge     = 12'h060;
  localparam reg_addr_t RegSlotAddrLo  = 12'h064;
  localparam reg_addr_t RegSlotAddrHi  = 12'h068;
  localparam reg_addr_t RegClassMap0   = 12'h080;  // sixteen words to 0x0BC
  localparam reg_addr_t RegClassCfg0   = 12'h100;  // 0x20 per class to 0x1FC
  localparam reg_addr_t RegClassStat0  = 12'h200;  // 0x40 per class to 0x3FC
  localparam reg_addr_t RegTotalStat   = 12'h400;  // same layout as one class
  localparam reg_addr_t RegUntracked   = 12'h440;
  localparam reg_addr_t RegDuplicates  = 12'h444;
  localparam reg_addr_t RegOrphans     = 12'h448;
  localparam reg_addr_t RegStale       = 12'h44C;
  localparam reg_addr_t RegUnmatched   = 12'h450;
  localparam reg_addr_t RegTimeouts    = 12'h454;
  localparam reg_addr_t RegEvtDrops    = 12'h458;
  localparam reg_addr_t RegTrigMerged  = 12'h45C;
  localparam reg_addr_t RegTimestampLo = 12'h460;
  localparam reg_addr_t RegTimestampHi = 12'h464;
  localparam reg_addr_t RegHist0       = 12'h800;  // 256 words to 0xBFC

  // Offsets inside a class configuration block
  localparam int unsigned CfgTimeout = 'h00;
  localparam int unsigned CfgSlow = 'h04;
  localparam int unsigned CfgLimit = 'h08;
  localparam int unsigned CfgBin = 'h0C;
  localparam int unsigned CfgBinBase = 'h10;
  localparam int unsigned ClassCfgStride = 'h20;

  // Offsets inside a statistics block
  localparam int unsigned StatComplLo = 'h00;
  localparam int unsigned StatComplHi = 'h04;
  localparam int unsigned StatSumLo = 'h08;
  localparam int unsigned StatSumHi = 'h0C;
  localparam int unsigned StatMin = 'h10;
  localparam int unsigned StatMax = 'h14;
  localparam int unsigned StatErrors = 'h18;
  localparam int unsigned StatRetries = 'h1C;
  localparam int unsigned StatAbandoned = 'h20;
  localparam int unsigned StatReqLo = 'h24;
  localparam int unsigned StatReqHi = 'h28;
  localparam int unsigned StatOutstanding = 'h2C;
  localparam int unsigned StatHwm = 'h30;
  localparam int unsigned ClassStatStride = 'h40;

  // Commands, one bit each in CMD
  localparam int unsigned CmdArm = 0;
  localparam int unsigned CmdDisarm = 1;
  localparam int unsigned CmdClear = 2;
  localparam int unsigned CmdEvtPop = 3;
  localparam int unsigned CmdSlotRead = 4;
  localparam int unsigned NumCmd = 5;

  // IRQ_STATUS bits above the sources
  localparam int unsigned IrqCmdErr = 8;
  localparam int unsigned IrqHalted = 9;
  localparam int unsigned IrqEvtDrop = 10;
  localparam int unsigned IrqTrigMerged = 11;
  localparam int unsigned IrqSlotDone = 12;
  localparam int unsigned IrqW = 13;

  // Reset values
  localparam logic [SettleW-1:0] SettleReset = 16'hFFFF;
  localparam logic [NumSrc-1:0] SrcAll = {NumSrc{1'b1}};
  localparam logic [OutW-1:0] LimitReset = {OutW{1'b1}};

endpackage
