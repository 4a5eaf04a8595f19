// Compressor types, token codes and the signature mix.
package gz_comp_pkg;

  import gz_pkg::*;

  // SYMBOLS
  localparam int unsigned RunW = 14;  // run length minus one in a run token
  localparam int unsigned SymW = RunW + IdW;
  localparam int unsigned MaxDepth = 8;
  localparam int unsigned MinDepth = 2;
  localparam int unsigned RepW = 11;  // block repeats after the first occurrence
  localparam logic [RepW-1:0] RepMax = {RepW{1'b1}};
  localparam int unsigned TokCountW = 9;  // 0 to MaxTxnTokens
  localparam int unsigned RunCountW = 10;  // samples of a run, saturating, for learning

  typedef struct packed {
    logic [RunW-1:0] len_m1;
    logic [IdW-1:0]  id;
  } sym_t;

  // one sample's effect on the compressor, out of the idle detector
  typedef struct packed {
    logic sym_valid;  // a symbol of the open transaction ended
    sym_t sym;
    logic open;       // first sample of a transaction
    logic close;      // idle sample that closes the open transaction
    logic abandon;    // flush with a transaction open
  } comp_evt_t;

  typedef enum logic [1:0] {
    FRAME_WAIT = 2'd0,  // no idle sample seen since ARM
    FRAME_IDLE = 2'd1,
    FRAME_OPEN = 2'd2
  } frame_e;

  // TOKENS
  typedef enum logic [1:0] {
    TOK_STATE = 2'b00,
    TOK_RUN   = 2'b01,
    TOK_BLOCK = 2'b10
  } tok_kind_e;

  // QUEUE ENTRIES
  typedef enum logic [1:0] {
    ENT_LIT     = 2'd0,  // state token, then a run token when payload is not zero
    ENT_BLK     = 2'd1,  // block token, payload {depth - 1, repeats}
    ENT_ABANDON = 2'd2   // abandon pulse, no token
  } ent_kind_e;

  typedef struct packed {
    ent_kind_e       kind;
    logic            first;
    logic [RunW-1:0] payload;
    logic [IdW-1:0]  id;
  } ent_t;

  // SIGNATURE
  localparam int unsigned SigRot = 5;
  localparam logic [63:0] SigKeyBase = 64'h4000;

  function automatic logic [63:0] splitmix64(input logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [SymW:0][63:0] sig_keys();
    logic [SymW:0][63:0] keys;
    for (int i = 0; i <= SymW; i++) keys[i] = splitmix64(SigKeyBase + 64'(i));
    return keys;
  endfunction

  localparam logic [SymW:0][63:0] SigKeys = sig_keys();

  // key SymW is the constant term, keys 0 to SymW-1 follow the symbol bits
  function automatic logic [SigW-1:0] sig_mix(input sym_t sym);
    logic [63:0] mix;
    mix = SigKeys[SymW];
    for (int i = 0; i < SymW; i++) begin
      if (sym[i]) mix = mix ^ SigKeys[i];
    end
    return mix[SigW-1:0];
  endfunction

endpackage
