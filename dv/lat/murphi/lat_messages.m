const
  IdCount: 2;
  SlotCount: 2;

type
  Id: 0..IdCount-1;
  Slot: 0..SlotCount-1;
  Channel: 0..1;
  Phase: 0..3;                                  -- rsp0, rsp1, request, edge
  Kind: enum { K_PROGRESS, K_DONE, K_ERROR, K_RETRY };
  -- OTHER stands for the rest of the port's IDs. Their transactions only fill
  -- slots, never collide with the two modelled IDs and never fault.
  Source: enum { NONE, MINE, OTHER };

  -- what the fabric knows about a response, fixed when it is issued
  Truth: enum { T_TRACKED, T_UNTRACKED, T_EARLY, T_ABSENT };
  RspOutcome: enum { HIT, UNTRACKED, STALE, ORPHAN };
  ReqOutcome: enum { ALLOC, TAKEOVER, FULL };

  Response: record
    source: Source;
    id: Id;
    kind: Kind;
    slot: Slot;                                 -- slot of an OTHER response, or the owner's slot
    truth: Truth;
  end;

  Request: record
    source: Source;
    id: Id;
    dup: boolean;                               -- the ID is outstanding after this edge's responses
  end;

  FabricId: record
    live: boolean;
    early: boolean;                             -- issued before the monitor's end of reset
    tracked: boolean;
    slot: Slot;
    closing: boolean;                           -- a final response of it is issued this cycle
  end;

  Entry: record
    valid: boolean;
    other: boolean;
    id: Id;
  end;

var
  phase: Phase;
  rsp: array [Channel] of Response;
  req: Request;
  fab: array [Id] of FabricId;
  other_closing: array [Slot] of boolean;
  table: array [Slot] of Entry;
  untracked: array [Id] of boolean;
  in_reset: boolean;
  settling: boolean;

function is_final(k: Kind): boolean;
begin
  return k != K_PROGRESS;
end;

function mine(s: Slot; i: Id): boolean;
begin
  return table[s].valid & !table[s].other & table[s].id = i;
end;

function other_held(s: Slot): boolean;
begin
  return table[s].valid & table[s].other;
end;

-- CHECKS
function expected_stale(): RspOutcome;
begin
  if settling then return STALE; else return ORPHAN; endif;
end;

-- slots that the fabric's own transactions hold once this edge's finals are done
function busy_after_finals(): 0..SlotCount;
var n: 0..SlotCount;
begin
  n := 0;
  for s: Slot do
    if other_held(s) & !other_closing[s] then n := n + 1; endif;
  endfor;
  for i: Id do
    if fab[i].live & !fab[i].early & fab[i].tracked & !fab[i].closing then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure clear_response(c: Channel);
begin
  rsp[c].source := NONE;
  undefine rsp[c].id;
  undefine rsp[c].kind;
  undefine rsp[c].slot;
  undefine rsp[c].truth;
end;

procedure clear_request();
begin
  req.source := NONE;
  undefine req.id;
  undefine req.dup;
end;

procedure clear_table();
begin
  for s: Slot do
    table[s].valid := false;
    table[s].other := false;
    undefine table[s].id;
    other_closing[s] := false;
  endfor;
  for i: Id do
    untracked[i] := false;
  endfor;
end;

-- MONITOR
-- The specification's rules for one handshake, given the table as the
-- handshakes before it in the edge left it.
procedure respond(c: Channel);
var outcome: RspOutcome;
var hit: boolean;
var hit_slot: Slot;
begin
  hit := false;
  if rsp[c].source = OTHER then
    hit := other_held(rsp[c].slot);
    hit_slot := rsp[c].slot;
  else
    for s: Slot do
      if mine(s, rsp[c].id) then hit := true; hit_slot := s; endif;
    endfor;
  endif;

  if hit then
    outcome := HIT;
    if is_final(rsp[c].kind) then
      table[hit_slot].valid := false;
      table[hit_slot].other := false;
      undefine table[hit_slot].id;
    endif;
  elsif rsp[c].source = MINE & untracked[rsp[c].id] then
    outcome := UNTRACKED;
    if is_final(rsp[c].kind) then untracked[rsp[c].id] := false; endif;
  elsif settling then
    outcome := STALE;
  else
    outcome := ORPHAN;
  endif;

  if rsp[c].source = OTHER then
    assert outcome = HIT "OTHER final response lost its slot";
    return;
  endif;

  switch rsp[c].truth
  case T_TRACKED:
    assert outcome = HIT "tracked transaction's response did not find its slot";
    assert hit_slot = rsp[c].slot "response found another transaction's slot";
  case T_UNTRACKED:
    assert outcome = UNTRACKED "untracked transaction's response not matched to the untracked set";
  case T_EARLY, T_ABSENT:
    assert outcome = expected_stale() "response without a transaction not classified stale or orphan";
  endswitch;
end;

procedure request();
var outcome: ReqOutcome;
var took: boolean;
var untracked_dup: boolean;
var slot: Slot;
var free: boolean;
var busy: 0..SlotCount;
begin
  busy := busy_after_finals();
  took := false;
  untracked_dup := false;

  if req.source = MINE then
    for s: Slot do
      if mine(s, req.id) then took := true; slot := s; endif;
    endfor;
  endif;

  if took then
    outcome := TAKEOVER;
  else
    if req.source = MINE & untracked[req.id] then
      untracked_dup := true;
      untracked[req.id] := false;
    endif;
    free := false;
    for s: Slot do
      if !free & !table[s].valid then free := true; slot := s; endif;
    endfor;
    if free then
      outcome := ALLOC;
      table[slot].valid := true;
      table[slot].other := req.source = OTHER;
      if req.source = MINE then table[slot].id := req.id; endif;
    else
      outcome := FULL;
      if req.source = MINE then untracked[req.id] := true; endif;
    endif;
  endif;

  if outcome = FULL then
    assert busy = SlotCount "request untracked while the fabric leaves a slot free";
  endif;

  if req.source = OTHER then return; endif;

  if req.dup then
    assert fab[req.id].live & !fab[req.id].early "duplicate of an unknown transaction";
    if fab[req.id].tracked then
      assert outcome = TAKEOVER "duplicate of a tracked transaction did not take its slot over";
      assert slot = fab[req.id].slot "duplicate took over another slot";
    else
      assert untracked_dup "duplicate of an untracked transaction not flagged";
    endif;
  else
    assert outcome != TAKEOVER & !untracked_dup "new transaction flagged as duplicate";
  endif;

  fab[req.id].live := true;
  fab[req.id].early := false;
  fab[req.id].closing := false;
  fab[req.id].tracked := outcome != FULL;
  if outcome = FULL then undefine fab[req.id].slot; else fab[req.id].slot := slot; endif;
end;

-- FABRIC
-- A response belongs to the transaction live on its ID at the start of the
-- cycle; the channel order inside the edge is the monitor's, not the fabric's.
function truth_of(i: Id): Truth;
begin
  if !fab[i].live then return T_ABSENT; endif;
  if fab[i].early then return T_EARLY; endif;
  if fab[i].tracked then return T_TRACKED; endif;
  return T_UNTRACKED;
end;

ruleset i: Id; k: Kind do
  rule "response"
    phase < 2 & !in_reset & fab[i].live & !fab[i].closing
  ==>
  begin
    rsp[phase].source := MINE;
    rsp[phase].id := i;
    rsp[phase].kind := k;
    rsp[phase].truth := truth_of(i);
    if !fab[i].early & fab[i].tracked then rsp[phase].slot := fab[i].slot; endif;
    if is_final(k) then fab[i].closing := true; endif;
    phase := phase + 1;
  end;

  -- A response with no transaction behind it, or any response on rsp1 after
  -- the final one on rsp0 at the same edge. A PROGRESS there is left to the
  -- fabric: the rules make it an orphan.
  rule "orphan response"
    phase < 2 & !in_reset & (!fab[i].live | fab[i].closing)
  ==>
  begin
    rsp[phase].source := MINE;
    rsp[phase].id := i;
    rsp[phase].kind := k;
    rsp[phase].truth := T_ABSENT;
    phase := phase + 1;
  end;
endruleset;

ruleset s: Slot do
  rule "other final response"
    phase < 2 & !in_reset & other_held(s) & !other_closing[s]
  ==>
  begin
    rsp[phase].source := OTHER;
    rsp[phase].kind := K_DONE;
    rsp[phase].slot := s;
    other_closing[s] := true;
    phase := phase + 1;
  end;
endruleset;

rule "no response"
  phase < 2 & !in_reset
==>
begin
  phase := phase + 1;
end;

ruleset i: Id do
  rule "request"
    phase = 2 & (!fab[i].live | fab[i].closing)
  ==>
  begin
    req.source := MINE;
    req.id := i;
    req.dup := false;
    phase := 3;
  end;

  -- an early transaction's duplicate cannot be seen, so it is left out
  rule "duplicate request"
    phase = 2 & fab[i].live & !fab[i].closing & !fab[i].early
  ==>
  begin
    req.source := MINE;
    req.id := i;
    req.dup := true;
    phase := 3;
  end;
endruleset;

rule "other request"
  phase = 2
==>
begin
  req.source := OTHER;
  phase := 3;
end;

rule "no request"
  phase = 2
==>
begin
  phase := 3;
end;

rule "edge"
  phase = 3
==>
begin
  for c: Channel do
    if rsp[c].source != NONE then respond(c); endif;
  endfor;
  if req.source != NONE then request(); endif;

  for c: Channel do
    if rsp[c].source = MINE & is_final(rsp[c].kind)
       & fab[rsp[c].id].live & fab[rsp[c].id].closing then
      fab[rsp[c].id].live := false;
      undefine fab[rsp[c].id].closing;
      undefine fab[rsp[c].id].early;
      undefine fab[rsp[c].id].tracked;
      undefine fab[rsp[c].id].slot;
    endif;
    clear_response(c);
  endfor;
  for s: Slot do
    other_closing[s] := false;
  endfor;
  clear_request();
  phase := 0;
end;

-- RESET OF THE MONITOR ALONE
rule "monitor reset"
  phase = 0 & !in_reset
==>
begin
  in_reset := true;
  clear_table();
  for i: Id do
    if fab[i].live then
      fab[i].early := true;
      undefine fab[i].tracked;
      undefine fab[i].slot;
    endif;
  endfor;
end;

-- the fabric goes on while the monitor is in reset
ruleset i: Id do
  rule "request during reset"
    phase = 0 & in_reset & !fab[i].live
  ==>
  begin
    fab[i].live := true;
    fab[i].early := true;
    fab[i].closing := false;
  end;

  rule "final response during reset"
    phase = 0 & in_reset & fab[i].live
  ==>
  begin
    fab[i].live := false;
    undefine fab[i].early;
    undefine fab[i].closing;
  end;
endruleset;

rule "end of reset"
  phase = 0 & in_reset
==>
begin
  in_reset := false;
  settling := true;
end;

rule "settle window ends"
  phase = 0 & !in_reset & settling
==>
begin
  settling := false;
end;

startstate
begin
  phase := 0;
  clear_response(0);
  clear_response(1);
  clear_request();
  clear_table();
  for i: Id do
    fab[i].live := false;
    undefine fab[i].early;
    undefine fab[i].tracked;
    undefine fab[i].slot;
    undefine fab[i].closing;
  endfor;
  in_reset := true;
  settling := true;
end;

-- PROPERTIES
invariant "an ID holds at most one slot or its untracked bit"
  forall i: Id do
    (untracked[i] -> !exists s: Slot do mine(s, i) endexists)
    & forall s: Slot do forall t: Slot do
        (mine(s, i) & mine(t, i)) -> s = t
      endforall endforall
  endforall;

invariant "the table agrees with the fabric between edges"
  phase != 0 | in_reset |
  forall i: Id do
    (exists s: Slot do mine(s, i) endexists
       = (fab[i].live & !fab[i].early & fab[i].tracked))
    & (untracked[i] = (fab[i].live & !fab[i].early & !fab[i].tracked))
    & ((fab[i].live & !fab[i].early & fab[i].tracked) -> mine(fab[i].slot, i))
  endforall;

liveness "every transaction can finish and the table empty"
  phase = 0 & !in_reset
  & forall i: Id do !fab[i].live & !untracked[i] endforall
  & forall s: Slot do !table[s].valid endforall;
