// Shared types, widths and register map of the trace funnel.
package gz_funnel_pkg;

  // WIDTHS
  localparam int unsigned RecW = 128;
  localparam int unsigned TagW = 16;
  localparam int unsigned EntryW = RecW + TagW;
  localparam int unsigned TsW = 64;
  localparam int unsigned CountW = 48;  // TAKEN and ENTRY_COUNT
  localparam int unsigned EventCountW = 32;  // EVENTS, TRIG_MERGED, TRIG_REC_LOST
  localparam int unsigned Channels = 4;
  localparam int unsigned MaxInputs = 16;
  localparam int unsigned InputW = 4;
  localparam int unsigned MaxEntries = 16384;
  localparam int unsigned PtrW = 14;  // index fields of the registers
  localparam int unsigned LevelW = 15;
  localparam int unsigned SourceW = 5;
  localparam int unsigned TrigLatency = 4;

  // EVENT SOURCES
  localparam int unsigned SourceHalt = 16;
  localparam int unsigned SourcePulse = 17;

  // RUN STATES
  typedef enum logic [1:0] {
    StDisarmed = 2'd0,
    StArmed    = 2'd1,
    StPost     = 2'd2,
    StStopped  = 2'd3
  } run_state_e;

  // ENTRY KINDS
  typedef enum logic [1:0] {
    KindMonitor = 2'd0,
    KindStart   = 2'd1,
    KindTrigger = 2'd2,
    KindStop    = 2'd3
  } entry_kind_e;

  typedef enum logic [1:0] {
    StopPostCount = 2'd0,
    StopDisarm    = 2'd1,
    StopFull      = 2'd2
  } stop_reason_e;

  // ENTRY AND TAG
  typedef struct packed {
    entry_kind_e       kind;
    logic              old;
    logic [8:0]        zero;
    logic [InputW-1:0] src;
  } tag_t;

  typedef struct packed {
    tag_t            tag;
    logic [RecW-1:0] rec;
  } entry_t;

  // FUNNEL RECORDS
  typedef struct packed {
    logic [17:0]          zero_hi;
    logic [PtrW-1:0]      post_count;
    logic [MaxInputs-1:0] input_en;
    logic [13:0]          zero_lo;
    logic                 stop_full;
    logic                 fifo;
    logic [TsW-1:0]       time_stamp;
  } start_rec_t;

  typedef struct packed {
    logic [53:0]         zero;
    logic                capture;
    logic [SourceW-1:0]  source;
    logic [Channels-1:0] channels;
    logic [TsW-1:0]      time_stamp;
  } trig_rec_t;

  typedef struct packed {
    logic [CountW-1:0] entries;
    logic [13:0]       zero;
    stop_reason_e      reason;
    logic [TsW-1:0]    time_stamp;
  } stop_rec_t;

  // TRIGGER EVENT, as queued and as held for the capture record
  typedef struct packed {
    logic [SourceW-1:0]  source;
    logic [Channels-1:0] channels;
    logic [TsW-1:0]      time_stamp;
  } trig_evt_t;

  // APPLIED CONFIGURATION
  // Copied from the shadow registers at ARM; the input enables are live and not here.
  typedef struct packed {
    logic                                fifo;
    logic                                stop_full;
    logic [PtrW-1:0]                     post_count;
    logic [Channels-1:0][MaxInputs:0]    chan_in;  // bit 16 is halt_i
    logic [Channels-1:0][MaxInputs-1:0]  chan_halt;
    logic [Channels-1:0]                 cap_mask;
    logic [Channels-1:0]                 up_mask;
  } cfg_t;

  // CAPTURE STATUS, as the registers show it
  typedef struct packed {
    run_state_e      state;
    logic            wrapped;
    logic            busy;
    stop_reason_e    reason;
    logic [PtrW-1:0] wrptr;
    logic [PtrW-1:0] rdptr;
    logic [LevelW-1:0] level;
    logic            trig_entry_valid;
    logic [PtrW-1:0] trig_entry;
    logic [CountW-1:0] entry_count;
  } cap_status_t;

  // INTERRUPT BITS
  localparam int unsigned IrqW = 8;
  localparam int unsigned IrqStopped = 0;
  localparam int unsigned IrqCapture = 1;
  localparam int unsigned IrqLevel = 2;
  localparam int unsigned IrqRecLost = 3;
  localparam int unsigned IrqChannel = 4;

  // REGISTER MAP
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCmd = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegCaps = 12'h018;
  localparam logic [11:0] RegCtrl = 12'h01C;
  localparam logic [11:0] RegPostCount = 12'h020;
  localparam logic [11:0] RegInputEn = 12'h024;
  localparam logic [11:0] RegWatermark = 12'h028;
  localparam logic [11:0] RegTrigEntry = 12'h02C;
  localparam logic [11:0] RegBufWrptr = 12'h030;
  localparam logic [11:0] RegBufRdptr = 12'h034;
  localparam logic [11:0] RegBufLevel = 12'h038;
  localparam logic [11:0] RegBufData0 = 12'h040;
  localparam logic [11:0] RegBufData1 = 12'h044;
  localparam logic [11:0] RegBufData2 = 12'h048;
  localparam logic [11:0] RegBufData3 = 12'h04C;
  localparam logic [11:0] RegBufTag = 12'h050;
  localparam logic [11:0] RegEntryCountLo = 12'h060;
  localparam logic [11:0] RegEntryCountHi = 12'h064;
  localparam logic [11:0] RegTimestampLo = 12'h068;
  localparam logic [11:0] RegTimestampHi = 12'h06C;
  localparam logic [11:0] RegTrigMerged = 12'h070;
  localparam logic [11:0] RegTrigRecLost = 12'h074;
  localparam logic [11:0] RegEventsHalt = 12'h078;
  localparam logic [11:0] RegEventsPulse = 12'h07C;
  localparam logic [11:0] RegChanIn = 12'h080;  // + 4 per channel
  localparam logic [11:0] RegChanHalt = 12'h090;  // + 4 per channel
  localparam logic [11:0] RegChanOut = 12'h0A0;
  localparam logic [11:0] RegTaken = 12'h100;  // + 8 per input, LO then HI
  localparam logic [11:0] RegEvents = 12'h180;  // + 4 per input

  localparam logic [31:0] IdValue = 32'h475A_4655;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // COMMAND BITS
  localparam int unsigned CmdArm = 0;
  localparam int unsigned CmdDisarm = 1;
  localparam int unsigned CmdPulse = 2;
  localparam int unsigned CmdClear = 3;
  localparam int unsigned CmdPulseLsb = 8;

  // FIELD POSITIONS
  localparam int unsigned ChanOutUpLsb = 8;
  localparam int unsigned TrigEntryValidBit = 31;

endpackage
