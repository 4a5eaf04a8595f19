// Matcher types shared by the ring, directory, pool and engine.
package gz_match_pkg;

  import gz_pkg::*;

  // RING
  localparam int unsigned PosW = 32;  // token position since CLEAR, wraps after 2^32 tokens
  localparam int unsigned TokPerWord = 8;
  localparam int unsigned RingWords = RingTokens / TokPerWord;
  localparam int unsigned RingWordW = 9;
  localparam int unsigned SeqW = 3;  // transactions between first token and decision

  // DIRECTORY
  localparam int unsigned CamSlots = 4;
  localparam int unsigned CamW = 2;
  localparam int unsigned RowQueueDepth = 4;
  localparam int unsigned StashW = 4;
  localparam int unsigned HitW = NumBanks * NumWays + DirStash;  // ways, then stash slots
  localparam int unsigned CntW = 7;  // chunks of one transaction, 1 to 64

  typedef struct packed {
    logic [SigW-1:0]   signature;
    logic [ChunkW-1:0] head;
    logic [7:0]        length_m1;
    logic              runaway;
  } dir_row_t;

  typedef enum logic [1:0] {
    REC_CLOSE   = 2'd0,  // close record from the compressor
    REC_ABANDON = 2'd1,  // tokens of an abandoned transaction, no lookup
    REC_LOOKUP  = 2'd2,  // engine lookup after a failed compare
    REC_INSERT  = 2'd3   // engine late store
  } rec_kind_e;

  typedef enum logic [2:0] {
    DROP_NONE = 3'd0,
    DROP_JOBQ = 3'd1,
    DROP_RING = 3'd2,
    DROP_DIR  = 3'd3,
    DROP_POOL = 3'd4
  } drop_e;

  typedef enum logic [1:0] {
    JOB_STORE   = 2'd0,
    JOB_COMPARE = 2'd1
  } job_kind_e;

  typedef struct packed {
    job_kind_e          kind;
    logic               runaway;
    logic [SigW-1:0]    signature;
    logic [DirIdxW-1:0] dir_index;  // entry to compare with, or the new entry
    logic [ChunkW-1:0]  head;
    logic [7:0]         stored_m1;  // length of the entry compared with
    logic [7:0]         length_m1;  // length of this transaction
    logic [PosW-1:0]    start;      // ring position of the first token
  } job_t;

  // engine request into the lookup pipeline
  typedef struct packed {
    logic            valid;
    logic            insert;
    logic            runaway;
    logic [SigW-1:0] signature;
    logic [7:0]      length_m1;
  } eng_req_t;

  typedef struct packed {
    logic                             valid;
    logic                             insert_ok;
    logic [DirIdxW-1:0]               dir_index;
    logic [ChunkW-1:0]                head;
    logic [HitW-1:0]                  hits;
    logic [NumBanks-1:0][DirSetW-1:0] sets;
  } eng_rsp_t;

  // chunks of a transaction of length_m1 + 1 tokens, from length_m1[7:2]
  function automatic logic [CntW-1:0] chunks_of(input logic [5:0] quads_m1);
    return CntW'(quads_m1) + CntW'(1);
  endfunction

  function automatic logic [DirIdxW-1:0] way_index(
      input logic [BankW-1:0] bank, input logic [DirSetW-1:0] set, input logic [WayW-1:0] way);
    return {1'b0, bank, set, way};
  endfunction

endpackage
