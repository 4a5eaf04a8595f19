const
  IdCount: 2;
  SlotCount: 2;
  ScanLength: 4;                                -- scanner positions a pass, slots 0 and 1 modelled
  TokenCount: 10;
  Others: true;                                 -- OTHER transactions fill the table
  Scanner: true;                                -- scanner and slot reads run

type
  Id: 0..IdCount-1;
  Slot: 0..SlotCount-1;
  Channel: 0..1;
  Position: 0..ScanLength-1;
  Stage: 1..4;                                  -- payload, marks, decide, commit
  ResponseChoice: 0..4;
  RequestChoice: 0..3;
  Token: 0..TokenCount-1;                       -- one transaction: its start time and class
  TokenMap: array [Token] of Token;
  SlotFlags: array [Slot] of boolean;
  IdFlags: array [Id] of boolean;
  -- OTHER stands for the rest of the port's IDs. Their transactions only fill
  -- slots, never collide with the two modelled IDs and never fault.
  Source: enum { NONE, MINE, OTHER };

  Response: record
    source: Source;
    id: Id;
    slot: Slot;                                 -- target of an OTHER response
    txn: Token;                                 -- transaction it belongs to, undefined for an orphan
    hit: array [Slot] of boolean;
    listed: boolean;
  end;

  Request: record
    source: Source;
    id: Id;
    txn: Token;
    dup: boolean;                               -- the fabric's own view
    old: Token;                                 -- transaction it duplicates
    hit: array [Slot] of boolean;
    listed: boolean;
  end;

  Group: record
    rsp: array [Channel] of Response;
    req: Request;
  end;

  Access: record                                -- payload access at E3
    valid: boolean;
    slot: Slot;
    txn: Token;
  end;

  Entry: record                                 -- CAM flops of one slot
    valid: boolean;
    other: boolean;
    id: Id;
    owner: Token;                               -- class flops, with the owner as ghost
    reported: boolean;
  end;

  Compare: record
    live: boolean;                              -- cleared by a cancel
    read: boolean;                              -- carries the slot read
    slot: Slot;
    start: Token;                               -- from the scanner's payload copy
    valid: boolean;
    reported: boolean;
    owner: Token;
    timeout: boolean;
  end;

  FabricId: record
    live: boolean;
    txn: Token;
  end;

  SlotRead: record
    busy: boolean;
    slot: Slot;
    changed: boolean;
    tagged: boolean;                            -- a compare carries it
    wait: 0..ScanLength;                        -- edges busy and not yet tagged
  end;

var
  port: Group;                                  -- E0
  hits: Group;                                  -- E1
  retire: array [Channel] of Access;            -- E2, read at E3
  write: Access;                                -- E2, written at E3
  touched: array [Slot] of boolean;             -- slot events decided at the last edge
  listed_touched: array [Id] of boolean;        -- untracked bits written at the last edge
  table: array [Slot] of Entry;
  payload: array [Slot] of Token;
  untracked: array [Id] of boolean;
  untracked_txn: array [Id] of Token;
  fab: array [Id] of FabricId;
  other_closing: array [Slot] of boolean;
  timed_out: array [Slot] of boolean;           -- the slot's owner has been reported
  pointer: Position;
  scan: array [Stage] of Compare;
  slot_read: SlotRead;
  tokens: 0..TokenCount;                        -- tokens in use, numbered from 0
  late: boolean;                                -- the decide stage finds the age above TIMEOUT
  command: 0..SlotCount;                        -- SLOT_READ at the next edge, SlotCount for none

-- HELPERS
procedure clear_response(var r: Response);
begin
  r.source := NONE;
  undefine r.id;
  undefine r.slot;
  undefine r.txn;
  undefine r.hit;
  undefine r.listed;
end;

procedure clear_request(var r: Request);
begin
  r.source := NONE;
  undefine r.id;
  undefine r.txn;
  undefine r.dup;
  undefine r.old;
  undefine r.hit;
  undefine r.listed;
end;

procedure clear_group(var g: Group);
begin
  clear_response(g.rsp[0]);
  clear_response(g.rsp[1]);
  clear_request(g.req);
end;

procedure clear_access(var a: Access);
begin
  a.valid := false;
  undefine a.slot;
  undefine a.txn;
end;

procedure clear_entry(var e: Entry);
begin
  e.valid := false;
  undefine e.other;
  undefine e.id;
  undefine e.owner;
  undefine e.reported;
end;

procedure clear_compare(var c: Compare);
begin
  c.live := false;
  c.read := false;
  undefine c.slot;
  undefine c.start;
  undefine c.valid;
  undefine c.reported;
  undefine c.owner;
  undefine c.timeout;
end;

function same(a: Token; b: Token): boolean;
begin
  return !isundefined(a) & !isundefined(b) & a = b;
end;

-- CAM compares against the flops
function response_hits(e: Entry; r: Response; s: Slot): boolean;
begin
  if !e.valid then return false; endif;
  if r.source = OTHER then return e.other & s = r.slot; endif;
  return !e.other & e.id = r.id;
end;

function request_hits(e: Entry; q: Request): boolean;
begin
  return e.valid & !e.other & e.id = q.id;
end;

function fresh(): Token;
begin
  assert tokens < TokenCount "no free token";
  return tokens;
end;

-- Tokens are renamed in order of first use after every edge, so that states
-- which differ only in the names of their transactions are one state.
procedure rename(var t: Token; var names: TokenMap; var count: 0..TokenCount);
begin
  if isundefined(t) then return; endif;
  if isundefined(names[t]) then
    names[t] := count;
    count := count + 1;
  endif;
  t := names[t];
end;

procedure rename_group(var g: Group; var names: TokenMap; var count: 0..TokenCount);
begin
  for c: Channel do rename(g.rsp[c].txn, names, count); endfor;
  rename(g.req.txn, names, count);
  rename(g.req.old, names, count);
end;

-- Afterwards tokens 0 to tokens-1 are the ones in use.
procedure rename_all();
var names: TokenMap;
var count: 0..TokenCount;
begin
  undefine names;
  count := 0;
  for i: Id do
    rename(fab[i].txn, names, count);
    rename(untracked_txn[i], names, count);
  endfor;
  for s: Slot do
    rename(table[s].owner, names, count);
    rename(payload[s], names, count);
  endfor;
  rename_group(port, names, count);
  rename_group(hits, names, count);
  for c: Channel do rename(retire[c].txn, names, count); endfor;
  rename(write.txn, names, count);
  for k: Stage do
    rename(scan[k].start, names, count);
    rename(scan[k].owner, names, count);
  endfor;
  tokens := count;
end;

-- FABRIC
-- One choice a channel and edge: 0 none, 1 and 2 a final response on ID 0 or
-- 1, 3 and 4 the final response of the OTHER transaction in slot 0 or 1. A
-- final response on an ID with no transaction, or on one that rsp0 closes at
-- the same edge, is an orphan. PROGRESS responses are left out: they take the
-- path of a final one through the hits and change nothing. To keep the state
-- count down, rsp0 carries only final responses of live transactions, orphans
-- come with the other IDs only, and at most one OTHER transaction is around.
function closed_by(first: ResponseChoice; i: Id): boolean;
begin
  return first >= 1 & first <= 2 & first - 1 = i;
end;

function response_offered(c: Channel; choice: ResponseChoice; first: ResponseChoice): boolean;
begin
  if choice = 0 then return true; endif;
  if c = 0 & (choice >= 3 | !fab[choice - 1].live) then return false; endif;
  if choice < 3 then return Others | fab[choice - 1].live & !closed_by(first, choice - 1); endif;
  if !Others then return false; endif;
  return table[choice - 3].valid & table[choice - 3].other & !other_closing[choice - 3]
    & !(c = 1 & first = choice);
end;

procedure offer_response(var r: Response; c: Channel; choice: ResponseChoice; first: ResponseChoice);
begin
  clear_response(r);
  if choice = 0 then return; endif;
  if choice >= 3 then
    r.source := OTHER;
    r.slot := choice - 3;
    r.txn := table[choice - 3].owner;
    other_closing[choice - 3] := true;
    return;
  endif;
  r.source := MINE;
  r.id := choice - 1;
  if fab[r.id].live & !(c = 1 & closed_by(first, r.id)) then r.txn := fab[r.id].txn; endif;
end;

function other_around(): boolean;
begin
  return exists s: Slot do table[s].valid & table[s].other endexists
    | port.req.source = OTHER | hits.req.source = OTHER;
end;

-- request choice: 0 none, 1 and 2 ID 0 or 1, 3 OTHER
procedure offer_request(var q: Request; choice: RequestChoice; first: ResponseChoice; second: ResponseChoice);
begin
  clear_request(q);
  if choice = 0 then return; endif;
  q.txn := fresh();
  if choice = 3 then
    q.source := OTHER;
    return;
  endif;
  q.source := MINE;
  q.id := choice - 1;
  q.dup := fab[q.id].live & !closed_by(first, q.id) & !closed_by(second, q.id);
  if q.dup then q.old := fab[q.id].txn; endif;
end;

-- DECISION (E2)
-- Handshakes of one group in order rsp0, rsp1, request. Hits and untracked
-- bits were registered at E1, a cycle before the last edge's decisions, so
-- those are forwarded from the flops for the slots and IDs they touched.
procedure decide(var events: SlotFlags; var listed_events: IdFlags);
var retired: SlotFlags;
var cleared: IdFlags;
var hit: SlotFlags;
var found: boolean;
var slot: Slot;
var listed: boolean;
var free: boolean;
var r: Response;
var q: Request;
begin
  for s: Slot do retired[s] := false; endfor;
  for i: Id do cleared[i] := false; endfor;

  for c: Channel do
    r := hits.rsp[c];
    if r.source != NONE then
      found := false;
      for s: Slot do
        if touched[s] then
          hit[s] := response_hits(table[s], r, s);
        else
          hit[s] := r.hit[s];
        endif;
        if hit[s] & !retired[s] then
          assert !found "response hits two slots";
          found := true;
          slot := s;
        endif;
      endfor;

      if r.source = MINE then
        if listed_touched[r.id] then listed := untracked[r.id]; else listed := r.listed; endif;
        listed := listed & !cleared[r.id];
      else
        listed := false;
      endif;

      if found then
        assert same(table[slot].owner, r.txn) "response hits another transaction's slot";
        retire[c].valid := true;
        retire[c].slot := slot;
        retire[c].txn := r.txn;
        if r.source = OTHER then other_closing[slot] := false; endif;
        clear_entry(table[slot]);
        retired[slot] := true;
        events[slot] := true;
      elsif listed then
        assert same(untracked_txn[r.id], r.txn) "response matched another transaction's untracked bit";
        untracked[r.id] := false;
        undefine untracked_txn[r.id];
        cleared[r.id] := true;
        listed_events[r.id] := true;
      else
        assert isundefined(r.txn) "response of an outstanding transaction taken as an orphan";
      endif;
    endif;
  endfor;

  q := hits.req;
  if q.source = NONE then return; endif;

  found := false;
  if q.source = MINE then
    for s: Slot do
      if touched[s] then
        hit[s] := request_hits(table[s], q);
      else
        hit[s] := q.hit[s];
      endif;
      if hit[s] & !retired[s] then
        assert !found "request hits two slots";
        found := true;
        slot := s;
      endif;
    endfor;
  endif;

  if found then
    assert q.dup & same(table[slot].owner, q.old) "takeover of a slot that is not the duplicate's";
  else
    if q.source = MINE then
      if listed_touched[q.id] then listed := untracked[q.id]; else listed := q.listed; endif;
      listed := listed & !cleared[q.id];
      if listed then
        assert q.dup & same(untracked_txn[q.id], q.old) "untracked duplicate of another transaction";
        untracked[q.id] := false;
        undefine untracked_txn[q.id];
        listed_events[q.id] := true;
      else
        assert !q.dup "duplicate request not flagged";
      endif;
    endif;

    free := false;
    for s: Slot do
      if !free & !table[s].valid then free := true; slot := s; endif;
    endfor;
    if !free then
      if q.source = MINE then
        untracked[q.id] := true;
        untracked_txn[q.id] := q.txn;
        listed_events[q.id] := true;
      endif;
      return;
    endif;
  endif;

  table[slot].valid := true;
  table[slot].other := q.source = OTHER;
  if q.source = MINE then table[slot].id := q.id; else undefine table[slot].id; endif;
  table[slot].owner := q.txn;
  table[slot].reported := false;
  timed_out[slot] := false;
  write.valid := true;
  write.slot := slot;
  write.txn := q.txn;
  events[slot] := true;
end;

-- SCANNER AGE AND SLOT READ COMMAND
-- Chosen before the edge that applies them.
rule "age above timeout"
  !late & scan[2].live & !touched[scan[2].slot] & scan[2].valid & !scan[2].reported
==>
begin
  late := true;
end;

-- Reads target slot 0, which every allocation tries first.
rule "slot read command"
  Scanner & !slot_read.busy & command = SlotCount
==>
begin
  command := 0;
end;

-- ONE CLOCK EDGE
ruleset first: ResponseChoice; second: ResponseChoice; request: RequestChoice do
  rule "edge"
    response_offered(0, first, first) & response_offered(1, second, first)
    & (request < 3 | (Others & !other_around()))
  ==>
  var incoming: Group;
  var entering: Compare;
  var marked: Compare;
  var registered: Group;
  var events: SlotFlags;
  var listed_events: IdFlags;
  begin
    offer_response(incoming.rsp[0], 0, first, first);
    offer_response(incoming.rsp[1], 1, second, first);
    offer_request(incoming.req, request, first, second);

    -- payload reads at E3, before this edge's write
    for c: Channel do
      if retire[c].valid then
        assert same(payload[retire[c].slot], retire[c].txn)
          "retiring response read another transaction's start time";
      endif;
      clear_access(retire[c]);
    endfor;

    -- The last edge's events cancel the compare entering now as well, because
    -- its payload read and the new owner's payload write share this edge.
    clear_compare(entering);
    if Scanner & pointer < SlotCount then
      entering.live := !touched[pointer];
      entering.slot := pointer;
      if !isundefined(payload[pointer]) then entering.start := payload[pointer]; endif;
      if slot_read.busy & !slot_read.tagged & slot_read.slot = pointer then
        entering.read := true;
        slot_read.tagged := true;
      endif;
    endif;

    if write.valid then payload[write.slot] := write.txn; endif;
    clear_access(write);

    -- hit vectors at E1 against the flops as they stand in this cycle
    registered := port;
    for c: Channel do
      if registered.rsp[c].source != NONE then
        for s: Slot do
          registered.rsp[c].hit[s] :=
            response_hits(table[s], registered.rsp[c], s);
        endfor;
        if registered.rsp[c].source = MINE then
          registered.rsp[c].listed := untracked[registered.rsp[c].id];
        endif;
      endif;
    endfor;
    if registered.req.source = MINE then
      for s: Slot do
        registered.req.hit[s] := request_hits(table[s], registered.req);
      endfor;
      registered.req.listed := untracked[registered.req.id];
    endif;

    -- scanner: confirm, commit, decide, marks, each cancelled by the last edge's events
    if scan[4].live & !touched[scan[4].slot] & scan[4].timeout then
      assert table[scan[4].slot].valid & same(table[scan[4].slot].owner, scan[4].start)
        "timeout reported for a transaction that no longer owns the slot";
      assert !timed_out[scan[4].slot] "transaction reported twice";
      timed_out[scan[4].slot] := true;
    endif;

    if scan[3].live & !touched[scan[3].slot] & scan[3].timeout then
      table[scan[3].slot].reported := true;
    endif;
    scan[4] := scan[3];
    if scan[4].live & touched[scan[4].slot] then scan[4].live := false; endif;

    scan[3] := scan[2];
    if scan[3].live & touched[scan[3].slot] then scan[3].live := false; endif;
    if scan[3].live then
      scan[3].timeout := late;
      if !late then scan[3].live := false; endif;
    endif;
    late := false;

    if scan[2].read then
      if !slot_read.changed & scan[2].valid then
        assert same(scan[2].start, scan[2].owner) "slot read returns a start time of another owner";
      endif;
      slot_read.busy := false;
      undefine slot_read.slot;
      undefine slot_read.changed;
      undefine slot_read.tagged;
      undefine slot_read.wait;
      scan[3].read := false;
    endif;

    marked := scan[1];
    if marked.live & touched[marked.slot] then
      marked.live := false;
    endif;
    if marked.live | marked.read then
      marked.valid := table[marked.slot].valid;
      if marked.valid then
        marked.reported := table[marked.slot].reported;
        marked.owner := table[marked.slot].owner;
      endif;
      if !marked.valid | marked.reported then marked.live := false; endif;
    endif;
    scan[2] := marked;
    scan[1] := entering;
    if Scanner then pointer := (pointer + 1) % ScanLength; endif;

    for k: Stage do
      if !scan[k].live & !scan[k].read then clear_compare(scan[k]); endif;
      if !scan[k].live then undefine scan[k].timeout; endif;
    endfor;

    -- table decision at E2
    for s: Slot do events[s] := false; endfor;
    for i: Id do listed_events[i] := false; endfor;
    decide(events, listed_events);

    -- slot read
    if slot_read.busy then
      if events[slot_read.slot] then slot_read.changed := true; endif;
      if slot_read.tagged then
        undefine slot_read.wait;
      else
        assert slot_read.wait < ScanLength "slot read not picked up within a scanner pass";
        slot_read.wait := slot_read.wait + 1;
      endif;
    endif;
    -- An event decided at the command edge counts, because a compare that reads
    -- the payload copy at the next edge still sees the old owner's start.
    if command < SlotCount then
      slot_read.busy := true;
      slot_read.slot := command;
      slot_read.changed := events[command];
      slot_read.wait := 0;
      command := SlotCount;
      slot_read.tagged := false;
    endif;

    -- handshake registers
    for c: Channel do
      if incoming.rsp[c].source = MINE & !isundefined(incoming.rsp[c].txn) then
        fab[incoming.rsp[c].id].live := false;
        undefine fab[incoming.rsp[c].id].txn;
      endif;
    endfor;
    if incoming.req.source = MINE then
      fab[incoming.req.id].live := true;
      fab[incoming.req.id].txn := incoming.req.txn;
    endif;

    for s: Slot do
      if !table[s].valid then undefine timed_out[s]; endif;
    endfor;

    -- A free slot's old payload is read again only by a response retiring it
    -- at the next edge. Otherwise it is dropped, and an undefined start never
    -- matches a transaction.
    for s: Slot do
      if !table[s].valid & !exists c: Channel do retire[c].valid & retire[c].slot = s endexists then
        undefine payload[s];
      endif;
    endfor;

    touched := events;
    listed_touched := listed_events;
    hits := registered;
    port := incoming;
    rename_all();
  end;
endruleset;

startstate
begin
  clear_group(port);
  clear_group(hits);
  clear_access(retire[0]);
  clear_access(retire[1]);
  clear_access(write);
  for s: Slot do
    touched[s] := false;
    clear_entry(table[s]);
    undefine payload[s];
    other_closing[s] := false;
    undefine timed_out[s];
  endfor;
  for i: Id do
    listed_touched[i] := false;
    untracked[i] := false;
    undefine untracked_txn[i];
    fab[i].live := false;
    undefine fab[i].txn;
  endfor;
  pointer := 0;
  for k: Stage do clear_compare(scan[k]); endfor;
  slot_read.busy := false;
  undefine slot_read.slot;
  undefine slot_read.changed;
  undefine slot_read.tagged;
  undefine slot_read.wait;
  tokens := 0;
  late := false;
  command := SlotCount;
end;

-- PROPERTIES
invariant "an ID holds at most one slot or its untracked bit"
  forall i: Id do
    forall s: Slot do
      (table[s].valid & !table[s].other & table[s].id = i)
        -> (!untracked[i]
            & forall t: Slot do
                (t != s & table[t].valid & !table[t].other) -> table[t].id != i
              endforall)
    endforall
  endforall;
