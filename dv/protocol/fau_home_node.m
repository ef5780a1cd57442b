const
  NUM_AGENTS: 3;
  NUM_LINES: 2;
  NUM_WAYS: 1;
  FAU: 0;
  REQUESTS: 2;
  TOTAL_REQUESTS: 2;
  MAX_VALUE: 2;
  CHAN_DEPTH: 2;
  WB_POOL: 1;
  EVICT_POOL: 1;
  RESETS: 2;
  -- the line table's present behaviour in two reset corners, shipped off
  ACK_QUEUE_DROPS_ON_RESET: false;
  HEADER_STAGE_ENDS_DRAIN: false;
  MAX_TICKET: NUM_AGENTS * REQUESTS;

type
  agent_t: 0..NUM_AGENTS-1;
  line_t: scalarset(NUM_LINES);
  way_t: 0..NUM_WAYS-1;
  value_t: 0..MAX_VALUE;
  ticket_t: 0..MAX_TICKET;

  opcode_t: enum { READ_SHARED, READ_OWN };
  snoop_kind_t: enum { INVALIDATE, SHARE };

  -- agent view of a line
  hold_t: enum { A_INVALID, A_SHARED, A_OWNED };

  msg_t: record
    line: line_t;
    opcode: opcode_t;
    owned: boolean;
    kind: snoop_kind_t;
    hit: boolean;
    kept: boolean;
    dirty: boolean;
    value: value_t;
  end;

  chan_t: record
    count: 0..CHAN_DEPTH;
    slot: array [0..CHAN_DEPTH-1] of msg_t;
  end;

  agent_line_t: record
    hold: hold_t;
    value: value_t;
    dirty: boolean;
    pending: boolean;
    opcode: opcode_t;
  end;

  entry_t: record
    owned: boolean;
    owner: agent_t;
    sharers: array [agent_t] of boolean;
  end;

  way_rec_t: record
    valid: boolean;
    line: line_t;
    entry: entry_t;
  end;

  kind_t: enum { T_NONE, T_REQUEST, T_WRITEBACK, T_EVICT };
  phase_t: enum { P_COLLECT, P_ACK, P_DRAIN };

  trans_t: record
    kind: kind_t;
    agent: agent_t;
    opcode: opcode_t;
    ticket: ticket_t;
    recorded: entry_t;
    phase: phase_t;
    snooped: array [agent_t] of boolean;
    owner_done: boolean;
    owner_kept: boolean;
    data: value_t;
    from_agent: boolean;
    dirty: boolean;
    need_way: boolean;
    evicting: boolean;
    for_line: line_t;
    requester_reset: boolean;
    late: boolean;
    late_value: value_t;
    late_dirty: boolean;
  end;

  queued_t: record
    agent: agent_t;
    opcode: opcode_t;
    ticket: ticket_t;
  end;

  -- one message that the home has taken and not yet acted on
  place_t: record
    full: boolean;
    agent: agent_t;
    m: msg_t;
  end;

var
  -- channels per agent, each in order, independent of each other
  request: array [agent_t] of chan_t;
  fill: array [agent_t] of chan_t;
  compack: array [agent_t] of chan_t;
  writeback: array [agent_t] of chan_t;
  snoop: array [agent_t] of chan_t;
  snoop_rsp: array [agent_t] of chan_t;

  -- agents
  ready: array [agent_t] of boolean;
  held: array [agent_t] of array [line_t] of agent_line_t;
  budget: array [agent_t] of 0..REQUESTS;
  total_budget: 0..TOTAL_REQUESTS;

  -- home
  mem: array [line_t] of value_t;
  sf: array [way_t] of way_rec_t;
  trans: array [line_t] of trans_t;
  queue: array [line_t] of array [0..NUM_AGENTS-1] of queued_t;
  queue_count: array [line_t] of 0..NUM_AGENTS;
  next_ticket: array [line_t] of ticket_t;
  sweeping: array [agent_t] of boolean;
  was_reset: array [agent_t] of boolean;

  -- places between the agent ports and the line table, one of each kind
  req_skid: place_t;
  req_stage: place_t;
  ack_queue: place_t;
  ack_stage: place_t;
  wb_queue: place_t;
  hdr_queue: place_t;
  hdr_stage: place_t;
  fill_queue: place_t;

  -- reference
  gold: array [line_t] of value_t;
  resets_done: 0..RESETS;

-- channel helpers

procedure Push(var c: chan_t; m: msg_t);
begin
  assert c.count < CHAN_DEPTH "channel overflow";
  c.slot[c.count] := m;
  c.count := c.count + 1;
end;

procedure Pop(var c: chan_t);
begin
  for i: 0..CHAN_DEPTH-2 do
    if i + 1 < c.count then
      c.slot[i] := c.slot[i + 1];
    endif;
  endfor;
  c.count := c.count - 1;
  undefine c.slot[c.count];
end;

procedure Flush(var c: chan_t);
begin
  c.count := 0;
  undefine c.slot;
end;

function Room(c: chan_t): boolean;
begin
  return c.count < CHAN_DEPTH;
end;

function InChan(c: chan_t; l: line_t): boolean;
begin
  return exists i: 0..CHAN_DEPTH-1 do i < c.count & c.slot[i].line = l endexists;
end;

-- place helpers

procedure Take(var p: place_t; a: agent_t; m: msg_t);
begin
  assert !p.full "place overflow";
  p.full := true;
  p.agent := a;
  p.m := m;
end;

procedure Vacate(var p: place_t);
begin
  undefine p;
  p.full := false;
end;

procedure Move(var from: place_t; var into: place_t);
begin
  into := from;
  Vacate(from);
end;

function Holds(p: place_t; a: agent_t; l: line_t): boolean;
begin
  return p.full & p.agent = a & p.m.line = l;
end;

-- a whole write-back of the agent taken by the home and not yet judged by the line table
function HeaderPending(a: agent_t; l: line_t): boolean;
begin
  return Holds(wb_queue, a, l) | Holds(hdr_queue, a, l) | Holds(hdr_stage, a, l);
end;

function AnyHeaderPending(a: agent_t): boolean;
begin
  return exists l: line_t do HeaderPending(a, l) endexists;
end;

function AckTaken(a: agent_t; l: line_t): boolean;
begin
  return Holds(ack_queue, a, l) | Holds(ack_stage, a, l);
end;

function DataInHome(l: line_t): boolean;
begin
  return exists a: agent_t do HeaderPending(a, l) endexists;
end;

function PlacesEmpty(): boolean;
begin
  return !req_skid.full & !req_stage.full & !ack_queue.full & !ack_stage.full
       & !wb_queue.full & !hdr_queue.full & !hdr_stage.full & !fill_queue.full;
end;

-- entry helpers

procedure MakeEmpty(var e: entry_t);
begin
  e.owned := false;
  undefine e.owner;
  for a: agent_t do
    e.sharers[a] := false;
  endfor;
end;

function Empty(e: entry_t): boolean;
begin
  return !e.owned & forall a: agent_t do !e.sharers[a] endforall;
end;

procedure Scrub(var e: entry_t; a: agent_t);
begin
  if e.owned & e.owner = a then
    MakeEmpty(e);
  endif;
  e.sharers[a] := false;
end;

function WayOf(l: line_t): 0..NUM_WAYS;
var found: 0..NUM_WAYS;
begin
  found := NUM_WAYS;
  for w: way_t do
    if sf[w].valid & sf[w].line = l then
      found := w;
    endif;
  endfor;
  return found;
end;

-- lookup result, with agents under a sweep treated as holding nothing
function Lookup(l: line_t): entry_t;
var e: entry_t;
var w: 0..NUM_WAYS;
begin
  w := WayOf(l);
  if w = NUM_WAYS then
    MakeEmpty(e);
  else
    e := sf[w].entry;
    for a: agent_t do
      if sweeping[a] & !AnyHeaderPending(a) then
        Scrub(e, a);
      endif;
    endfor;
  endif;
  return e;
end;

procedure WriteEntry(l: line_t; e: entry_t);
var w: 0..NUM_WAYS;
begin
  w := WayOf(l);
  assert w != NUM_WAYS "entry written without a way";
  if Empty(e) then
    undefine sf[w];
    sf[w].valid := false;
  else
    sf[w].entry := e;
  endif;
end;

-- agent side predicates

function Owns(a: agent_t; l: line_t): boolean;
begin
  return held[a][l].hold = A_OWNED;
end;

function HasCopy(a: agent_t; l: line_t): boolean;
begin
  return held[a][l].hold != A_INVALID;
end;

function OwnerDataInFlight(a: agent_t; l: line_t): boolean;
begin
  return InChan(writeback[a], l)
       | exists i: 0..CHAN_DEPTH-1 do
           i < snoop_rsp[a].count & snoop_rsp[a].slot[i].line = l & snoop_rsp[a].slot[i].hit
         endexists;
end;

function WbPoolFree(): boolean;
begin
  return WB_POOL > 1 | !exists l: line_t do trans[l].kind = T_WRITEBACK endexists;
end;

function EvictPoolFree(): boolean;
begin
  return EVICT_POOL > 1 | !exists l: line_t do trans[l].kind = T_EVICT endexists;
end;

function LineIdle(l: line_t): boolean;
begin
  return trans[l].kind = T_NONE & queue_count[l] = 0;
end;

function Quiet(): boolean;
begin
  return forall a: agent_t do
           request[a].count = 0 & fill[a].count = 0 & compack[a].count = 0
           & writeback[a].count = 0 & snoop[a].count = 0 & snoop_rsp[a].count = 0
         endforall
       & forall l: line_t do LineIdle(l) endforall
       & PlacesEmpty();
end;

-- home actions

procedure SendSnoop(a: agent_t; l: line_t; k: snoop_kind_t);
var m: msg_t;
begin
  if ready[a] then
    undefine m;
    m.line := l;
    m.kind := k;
    Push(snoop[a], m);
    trans[l].snooped[a] := true;
  endif;
end;

procedure FreeTrans(l: line_t);
begin
  undefine trans[l];
  trans[l].kind := T_NONE;
end;

procedure NewTrans(l: line_t; k: kind_t; a: agent_t);
begin
  undefine trans[l];
  trans[l].kind := k;
  trans[l].agent := a;
  trans[l].phase := P_COLLECT;
  for b: agent_t do
    trans[l].snooped[b] := false;
  endfor;
  trans[l].owner_done := false;
  trans[l].owner_kept := false;
  trans[l].from_agent := false;
  trans[l].need_way := false;
  trans[l].evicting := false;
  trans[l].requester_reset := false;
  trans[l].late := false;
end;

-- the line's own data came back to the home from the recorded owner
procedure OwnerData(l: line_t; v: value_t; d: boolean);
begin
  trans[l].owner_done := true;
  trans[l].data := v;
  trans[l].from_agent := true;
  trans[l].dirty := d;
end;

-- owner data goes to memory even when ownership passes, because the next
-- owner sets dirty only for its own changes
procedure WriteOwnerData(l: line_t);
begin
  if trans[l].from_agent & trans[l].dirty then
    mem[l] := trans[l].data;
  endif;
end;

-- new entry once every response and write-back is in
function NewEntry(l: line_t): entry_t;
var t: trans_t;
var e: entry_t;
begin
  t := trans[l];
  MakeEmpty(e);
  if t.recorded.owned then
    if t.recorded.owner != t.agent & t.owner_kept then
      e.sharers[t.recorded.owner] := true;
    endif;
  else
    e := t.recorded;
  endif;
  if t.opcode = READ_OWN then
    MakeEmpty(e);
  endif;
  if !t.requester_reset then
    if t.opcode = READ_OWN then
      e.owned := true;
      e.owner := t.agent;
    else
      e.sharers[t.agent] := true;
    endif;
  endif;
  return e;
end;

procedure StartNext(l: line_t);
var q: queued_t;
var e: entry_t;
begin
  q := queue[l][0];
  for i: 0..NUM_AGENTS-2 do
    if i + 1 < queue_count[l] then
      queue[l][i] := queue[l][i + 1];
    endif;
  endfor;
  queue_count[l] := queue_count[l] - 1;
  undefine queue[l][queue_count[l]];

  NewTrans(l, T_REQUEST, q.agent);
  trans[l].opcode := q.opcode;
  trans[l].ticket := q.ticket;
  e := Lookup(l);
  trans[l].recorded := e;
  trans[l].need_way := WayOf(l) = NUM_WAYS;

  if e.owned then
    if e.owner != q.agent then
      if q.opcode = READ_OWN then
        SendSnoop(e.owner, l, INVALIDATE);
      else
        SendSnoop(e.owner, l, SHARE);
      endif;
    endif;
  else
    if q.opcode = READ_OWN then
      for b: agent_t do
        if e.sharers[b] & b != q.agent then
          SendSnoop(b, l, INVALIDATE);
        endif;
      endfor;
    endif;
    trans[l].data := mem[l];
  endif;
end;

-- new entry, late write-back and end
procedure Complete(l: line_t);
var e: entry_t;
begin
  e := NewEntry(l);
  if trans[l].late then
    if trans[l].late_dirty then
      mem[l] := trans[l].late_value;
    endif;
    Scrub(e, trans[l].agent);
  endif;
  WriteEntry(l, e);
  FreeTrans(l);
end;

function Collected(l: line_t): boolean;
begin
  return (forall b: agent_t do !trans[l].snooped[b] endforall)
       & (trans[l].recorded.owned -> trans[l].owner_done);
end;

startstate "reset"
begin
  for a: agent_t do
    undefine request[a];
    undefine fill[a];
    undefine compack[a];
    undefine writeback[a];
    undefine snoop[a];
    undefine snoop_rsp[a];
    Flush(request[a]);
    Flush(fill[a]);
    Flush(compack[a]);
    Flush(writeback[a]);
    Flush(snoop[a]);
    Flush(snoop_rsp[a]);
    ready[a] := true;
    budget[a] := REQUESTS;
    sweeping[a] := false;
    was_reset[a] := false;
    for l: line_t do
      undefine held[a][l];
      held[a][l].hold := A_INVALID;
      held[a][l].pending := false;
    endfor;
  endfor;
  for w: way_t do
    undefine sf[w];
    sf[w].valid := false;
  endfor;
  for l: line_t do
    mem[l] := 0;
    gold[l] := 0;
    FreeTrans(l);
    undefine queue[l];
    queue_count[l] := 0;
    next_ticket[l] := 0;
  endfor;
  resets_done := 0;
  total_budget := TOTAL_REQUESTS;
  Vacate(req_skid);
  Vacate(req_stage);
  Vacate(ack_queue);
  Vacate(ack_stage);
  Vacate(wb_queue);
  Vacate(hdr_queue);
  Vacate(hdr_stage);
  Vacate(fill_queue);
end;

-- agents

ruleset a: agent_t; l: line_t; o: opcode_t do
  rule "agent sends a request"
    ready[a] & budget[a] > 0 & total_budget > 0 & !held[a][l].pending & Room(request[a])
    & !InChan(compack[a], l)
    & (held[a][l].hold = A_INVALID | (held[a][l].hold = A_SHARED & o = READ_OWN))
    & (a = FAU -> o = READ_OWN)
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.line := l;
    m.opcode := o;
    Push(request[a], m);
    held[a][l].pending := true;
    held[a][l].opcode := o;
    budget[a] := budget[a] - 1;
    total_budget := total_budget - 1;
  end;
endruleset;

-- the agent sends its CompAck as it takes the fill, and an owner may change
-- the line at once
ruleset a: agent_t; change: boolean do
  rule "agent takes a fill"
    ready[a] & fill[a].count > 0 & Room(compack[a])
    & (change -> (fill[a].slot[0].owned & fill[a].slot[0].value < MAX_VALUE))
  ==>
  var m: msg_t;
  var c: msg_t;
  begin
    m := fill[a].slot[0];
    alias h: held[a][m.line] do
      if !h.pending then
        error "fill without a request";
      endif;
      if m.owned != (h.opcode = READ_OWN) then
        error "fill grants a state that was not asked for";
      endif;
      if m.owned then
        h.hold := A_OWNED;
      else
        h.hold := A_SHARED;
      endif;
      h.value := m.value;
      h.dirty := false;
      if change then
        h.value := m.value + 1;
        h.dirty := true;
        gold[m.line] := h.value;
      endif;
      h.pending := false;
      undefine h.opcode;
    endalias;
    undefine c;
    c.line := m.line;
    Push(compack[a], c);
    Pop(fill[a]);
  end;
endruleset;

ruleset a: agent_t; l: line_t do
  rule "owner writes the line back"
    ready[a] & held[a][l].hold = A_OWNED & Room(writeback[a])
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.line := l;
    m.dirty := held[a][l].dirty;
    m.value := held[a][l].value;
    Push(writeback[a], m);
    held[a][l].hold := A_INVALID;
    undefine held[a][l].value;
    undefine held[a][l].dirty;
  end;
endruleset;

ruleset a: agent_t; l: line_t do
  rule "sharer drops its copy"
    ready[a] & held[a][l].hold = A_SHARED & !held[a][l].pending
  ==>
  begin
    held[a][l].hold := A_INVALID;
    undefine held[a][l].value;
    undefine held[a][l].dirty;
  end;
endruleset;

-- the FAU treats every snoop as INVALIDATE and never keeps a copy
ruleset a: agent_t; keep: boolean do
  rule "agent answers a snoop"
    ready[a] & snoop[a].count > 0 & Room(snoop_rsp[a])
    & (keep -> (a != FAU & snoop[a].slot[0].kind = SHARE))
  ==>
  var m: msg_t;
  var r: msg_t;
  begin
    m := snoop[a].slot[0];
    undefine r;
    r.line := m.line;
    r.hit := false;
    r.kept := false;
    alias h: held[a][m.line] do
      if InChan(compack[a], m.line) then
        error "snoop before the CompAck was accepted";
      endif;
      switch h.hold
      case A_OWNED:
        r.hit := true;
        r.value := h.value;
        if keep then
          r.kept := true;
          h.hold := A_SHARED;
          h.dirty := false;
        else
          h.hold := A_INVALID;
          undefine h.value;
          undefine h.dirty;
        endif;
      case A_SHARED:
        if m.kind = INVALIDATE | a = FAU | !keep then
          h.hold := A_INVALID;
          undefine h.value;
          undefine h.dirty;
        endif;
      case A_INVALID:
      endswitch;
    endalias;
    Push(snoop_rsp[a], r);
    Pop(snoop[a]);
  end;
endruleset;

-- the fabric empties the agent's queues both ways and the home takes back
-- what the agent held in the same step; what the home has already taken from
-- the agent stays in its places, except requests and fills
ruleset a: agent_t do
  rule "agent reset"
    ready[a] & !was_reset[a] & resets_done < RESETS
  ==>
  var lost: array [line_t] of boolean;
  var kept: array [0..NUM_AGENTS-1] of queued_t;
  var count: 0..NUM_AGENTS;
  begin
    resets_done := resets_done + 1;
    ready[a] := false;
    was_reset[a] := true;
    sweeping[a] := true;
    for l: line_t do
      lost[l] := Owns(a, l) | OwnerDataInFlight(a, l);
      undefine held[a][l];
      held[a][l].hold := A_INVALID;
      held[a][l].pending := false;
    endfor;
    Flush(request[a]);
    Flush(fill[a]);
    Flush(compack[a]);
    Flush(writeback[a]);
    Flush(snoop[a]);
    Flush(snoop_rsp[a]);

    -- requests not started and fills not sent are withdrawn
    if req_skid.full & req_skid.agent = a then
      Vacate(req_skid);
    endif;
    if req_stage.full & req_stage.agent = a then
      Vacate(req_stage);
    endif;
    if fill_queue.full & fill_queue.agent = a then
      Vacate(fill_queue);
    endif;

    -- queued requests of the agent are completed without a fill
    for l: line_t do
      count := 0;
      undefine kept;
      for i: 0..NUM_AGENTS-1 do
        if i < queue_count[l] then
          if queue[l][i].agent != a then
            kept[count] := queue[l][i];
            count := count + 1;
          endif;
        endif;
      endfor;
      undefine queue[l];
      for i: 0..NUM_AGENTS-1 do
        if i < count then
          queue[l][i] := kept[i];
        endif;
      endfor;
      queue_count[l] := count;
    endfor;

    -- active transactions
    for l: line_t do
      if trans[l].kind = T_REQUEST | trans[l].kind = T_EVICT then
        trans[l].snooped[a] := false;
        if trans[l].recorded.owned & trans[l].recorded.owner = a then
          -- the owner's data is lost only when no write-back of the owner is
          -- still on its way through the home
          if !trans[l].owner_done & !AnyHeaderPending(a) then
            trans[l].owner_done := true;
            trans[l].data := mem[l];
            trans[l].from_agent := false;
            trans[l].dirty := false;
          endif;
          trans[l].owner_kept := false;
        endif;
        trans[l].recorded.sharers[a] := false;
        if trans[l].kind = T_REQUEST & trans[l].agent = a then
          trans[l].requester_reset := true;
          -- a write-back kept for a CompAck that the home never took is
          -- dropped with the requester's other updates
          if trans[l].phase = P_ACK & !AckTaken(a, l)
             & (trans[l].late | HeaderPending(a, l)) then
            lost[l] := true;
          endif;
          if ACK_QUEUE_DROPS_ON_RESET & Holds(ack_queue, a, l) then
            Vacate(ack_queue);
          endif;
        endif;
      endif;
      if lost[l] then
        gold[l] := mem[l];
      endif;
    endfor;
  end;
endruleset;

-- a reset requester's transaction that was filled ends without a CompAck
-- once its own write-backs taken before the reset have joined it
ruleset l: line_t do
  rule "line table ends the transaction of a reset requester"
    trans[l].kind = T_REQUEST & trans[l].requester_reset & trans[l].phase = P_ACK
    & !AckTaken(trans[l].agent, l) & !HeaderPending(trans[l].agent, l)
  ==>
  begin
    trans[l].late := false;
    undefine trans[l].late_value;
    undefine trans[l].late_dirty;
    Complete(l);
  end;
endruleset;

-- a reset owner whose write-backs have all been judged has nothing more to give
ruleset l: line_t do
  rule "home gives up the data of a reset owner"
    (trans[l].kind = T_REQUEST | trans[l].kind = T_EVICT)
    & trans[l].recorded.owned & !ready[trans[l].recorded.owner] & !trans[l].owner_done
    & !AnyHeaderPending(trans[l].recorded.owner)
  ==>
  begin
    trans[l].owner_done := true;
    trans[l].data := mem[l];
    trans[l].from_agent := false;
    trans[l].dirty := false;
  end;
endruleset;

ruleset a: agent_t do
  rule "home sweeps the agent out of the snoop filter"
    !ready[a] & sweeping[a] & !AnyHeaderPending(a)
  ==>
  begin
    for l: line_t do
      if (trans[l].kind = T_REQUEST | trans[l].kind = T_EVICT)
         & trans[l].recorded.owned & trans[l].recorded.owner = a & !trans[l].owner_done then
        trans[l].owner_done := true;
        trans[l].data := mem[l];
        trans[l].from_agent := false;
        trans[l].dirty := false;
      endif;
    endfor;
    for w: way_t do
      if sf[w].valid then
        Scrub(sf[w].entry, a);
        if Empty(sf[w].entry) & trans[sf[w].line].kind = T_NONE then
          undefine sf[w];
          sf[w].valid := false;
        endif;
      endif;
    endfor;
    sweeping[a] := false;
  end;
endruleset;

ruleset a: agent_t do
  rule "agent raises ready"
    !ready[a] & !sweeping[a]
  ==>
  begin
    ready[a] := true;
  end;
endruleset;

-- home intake: each message passes the places of its kind in order

ruleset a: agent_t do
  rule "home takes a request"
    ready[a] & request[a].count > 0 & !req_skid.full
  ==>
  begin
    Take(req_skid, a, request[a].slot[0]);
    Pop(request[a]);
  end;
endruleset;

rule "ingress passes a request to the line table"
  req_skid.full & !req_stage.full
==>
begin
  Move(req_skid, req_stage);
end;

rule "line table queues a request"
  req_stage.full & queue_count[req_stage.m.line] < NUM_AGENTS
==>
var a: agent_t;
var m: msg_t;
begin
  a := req_stage.agent;
  m := req_stage.m;
  -- the CompAck of the agent's previous grant of the line may still be in
  -- the home, so only a request that has not been filled is a second one
  if (exists i: 0..NUM_AGENTS-1 do i < queue_count[m.line] & queue[m.line][i].agent = a endexists)
     | (trans[m.line].kind = T_REQUEST & trans[m.line].agent = a & trans[m.line].phase = P_COLLECT
        & !trans[m.line].requester_reset) then
    error "second request of an agent for a line";
  endif;
  alias q: queue[m.line][queue_count[m.line]] do
    q.agent := a;
    q.opcode := m.opcode;
    q.ticket := next_ticket[m.line];
  endalias;
  queue_count[m.line] := queue_count[m.line] + 1;
  next_ticket[m.line] := next_ticket[m.line] + 1;
  Vacate(req_stage);
end;

ruleset a: agent_t do
  rule "home takes a CompAck"
    ready[a] & compack[a].count > 0 & !ack_queue.full
  ==>
  begin
    Take(ack_queue, a, compack[a].slot[0]);
    Pop(compack[a]);
  end;
endruleset;

rule "ingress passes a CompAck to the line table"
  ack_queue.full & !ack_stage.full
==>
begin
  Move(ack_queue, ack_stage);
end;

rule "line table takes a CompAck"
  ack_stage.full
==>
var a: agent_t;
var l: line_t;
begin
  a := ack_stage.agent;
  l := ack_stage.m.line;
  if !(trans[l].kind = T_REQUEST & trans[l].agent = a & trans[l].phase = P_ACK) then
    error "unexpected CompAck";
  endif;
  Vacate(ack_stage);
  trans[l].phase := P_DRAIN;
end;

ruleset a: agent_t do
  rule "home takes a write-back"
    ready[a] & writeback[a].count > 0 & !wb_queue.full
  ==>
  begin
    Take(wb_queue, a, writeback[a].slot[0]);
    Pop(writeback[a]);
  end;
endruleset;

rule "ingress passes a write-back to the data path"
  wb_queue.full & !hdr_queue.full
==>
begin
  Move(wb_queue, hdr_queue);
end;

rule "data path passes a write-back header to the line table"
  hdr_queue.full & !hdr_stage.full
==>
begin
  Move(hdr_queue, hdr_stage);
end;

-- a header waits in the stage while its line's transaction writes its entry,
-- except the requester's own after the requester was reset
function HeaderHeld(): boolean;
begin
  return trans[hdr_stage.m.line].kind = T_REQUEST & trans[hdr_stage.m.line].phase = P_DRAIN
       & !(trans[hdr_stage.m.line].requester_reset
           & trans[hdr_stage.m.line].agent = hdr_stage.agent);
end;

rule "line table judges a write-back header"
  hdr_stage.full & !HeaderHeld()
  & (trans[hdr_stage.m.line].kind = T_NONE -> WbPoolFree())
==>
var a: agent_t;
var m: msg_t;
var l: line_t;
var e: entry_t;
begin
  a := hdr_stage.agent;
  m := hdr_stage.m;
  l := m.line;
  alias t: trans[l] do
    if t.kind != T_NONE & t.kind != T_WRITEBACK
       & t.recorded.owned & t.recorded.owner = a & !t.owner_done then
      OwnerData(l, m.value, m.dirty);
    elsif t.kind = T_REQUEST & t.agent = a & t.phase = P_ACK & !t.late then
      if t.opcode != READ_OWN then
        error "write-back of a line granted shared";
      endif;
      t.late := true;
      t.late_value := m.value;
      t.late_dirty := m.dirty;
    elsif t.kind = T_REQUEST & t.agent = a & t.phase = P_DRAIN then
      -- the reset requester's own write-back, taken in the drain
      if m.dirty then
        mem[l] := m.value;
      endif;
    elsif t.kind = T_NONE then
      e := Lookup(l);
      if !(e.owned & e.owner = a) then
        error "write-back from an agent that is not the owner";
      endif;
      NewTrans(l, T_WRITEBACK, a);
      t.data := m.value;
      t.dirty := m.dirty;
    else
      error "write-back that no transaction expects";
    endif;
  endalias;
  Vacate(hdr_stage);
end;

-- the entry is written once the CompAck is in, after a reset requester's
-- write-backs still on their way through the home
ruleset l: line_t do
  rule "line table writes the entry of a transaction"
    trans[l].kind = T_REQUEST & trans[l].phase = P_DRAIN
    & !(trans[l].requester_reset & HeaderPending(trans[l].agent, l)
        & !(HEADER_STAGE_ENDS_DRAIN & hdr_stage.full & hdr_stage.m.line = l
            & hdr_stage.agent != trans[l].agent))
  ==>
  begin
    Complete(l);
  end;
endruleset;

rule "data path sends a fill"
  fill_queue.full & Room(fill[fill_queue.agent])
==>
begin
  Push(fill[fill_queue.agent], fill_queue.m);
  Vacate(fill_queue);
end;

ruleset a: agent_t do
  rule "home takes a snoop response"
    ready[a] & snoop_rsp[a].count > 0
  ==>
  var m: msg_t;
  var l: line_t;
  begin
    m := snoop_rsp[a].slot[0];
    l := m.line;
    alias t: trans[l] do
      if !((t.kind = T_REQUEST | t.kind = T_EVICT) & t.snooped[a]) then
        error "snoop response from an agent that was not snooped";
      endif;
      t.snooped[a] := false;
      if m.hit then
        if !(t.recorded.owned & t.recorded.owner = a) | t.owner_done then
          error "snoop hit from an agent that is not the owner";
        endif;
        -- a hit carries no dirty flag, so it counts as dirty
        OwnerData(l, m.value, true);
        t.owner_kept := m.kept;
      endif;
    endalias;
    Pop(snoop_rsp[a]);
  end;
endruleset;

-- home transactions

ruleset l: line_t do
  rule "home starts the next request of a line"
    trans[l].kind = T_NONE & queue_count[l] > 0
  ==>
  begin
    StartNext(l);
  end;
endruleset;

ruleset l: line_t do
  rule "home completes a write-back transaction"
    trans[l].kind = T_WRITEBACK
  ==>
  var e: entry_t;
  begin
    if trans[l].dirty then
      mem[l] := trans[l].data;
    endif;
    e := sf[WayOf(l)].entry;
    Scrub(e, trans[l].agent);
    WriteEntry(l, e);
    FreeTrans(l);
  end;
endruleset;

-- a free way goes to the waiting transaction, otherwise a victim whose line
-- is idle is evicted from the eviction pool
ruleset l: line_t; w: way_t do
  rule "home allocates a way"
    trans[l].kind = T_REQUEST & trans[l].need_way & !trans[l].evicting & !sf[w].valid
  ==>
  begin
    sf[w].valid := true;
    sf[w].line := l;
    MakeEmpty(sf[w].entry);
    trans[l].need_way := false;
  end;
endruleset;

ruleset l: line_t; w: way_t do
  rule "home starts an eviction"
    trans[l].kind = T_REQUEST & trans[l].need_way & !trans[l].evicting & sf[w].valid
    & trans[sf[w].line].kind = T_NONE
    & (forall u: way_t do sf[u].valid endforall)
    & EvictPoolFree()
  ==>
  var v: line_t;
  var e: entry_t;
  begin
    v := sf[w].line;
    e := Lookup(v);
    NewTrans(v, T_EVICT, FAU);
    undefine trans[v].agent;
    trans[v].recorded := e;
    trans[v].for_line := l;
    trans[l].evicting := true;
    if e.owned then
      SendSnoop(e.owner, v, INVALIDATE);
    else
      for b: agent_t do
        if e.sharers[b] then
          SendSnoop(b, v, INVALIDATE);
        endif;
      endfor;
    endif;
  end;
endruleset;

ruleset v: line_t do
  rule "home completes an eviction"
    trans[v].kind = T_EVICT & Collected(v)
  ==>
  var l: line_t;
  var w: way_t;
  begin
    WriteOwnerData(v);
    l := trans[v].for_line;
    w := WayOf(v);
    sf[w].line := l;
    MakeEmpty(sf[w].entry);
    trans[l].need_way := false;
    trans[l].evicting := false;
    FreeTrans(v);
  end;
endruleset;

ruleset l: line_t do
  rule "home sends the fill"
    trans[l].kind = T_REQUEST & trans[l].phase = P_COLLECT & Collected(l)
    & !trans[l].need_way & !trans[l].requester_reset & !fill_queue.full
  ==>
  var m: msg_t;
  var t: trans_t;
  begin
    t := trans[l];
    if t.data != gold[l] then
      error "fill carries stale data";
    endif;
    if exists i: 0..NUM_AGENTS-1 do i < queue_count[l] & queue[l][i].ticket < t.ticket endexists then
      error "grant out of arrival order";
    endif;
    WriteOwnerData(l);
    undefine m;
    m.line := l;
    m.owned := t.opcode = READ_OWN;
    m.value := t.data;
    Take(fill_queue, t.agent, m);
    trans[l].phase := P_ACK;
  end;
endruleset;

ruleset l: line_t do
  rule "home completes a transaction of a reset requester"
    trans[l].kind = T_REQUEST & trans[l].phase = P_COLLECT & Collected(l)
    & !trans[l].need_way & trans[l].requester_reset
  ==>
  begin
    WriteOwnerData(l);
    Complete(l);
  end;
endruleset;

-- safety

invariant "single writer, multiple readers"
  forall l: line_t do forall a: agent_t do forall b: agent_t do
    (a != b & Owns(a, l)) -> !HasCopy(b, l)
  endforall endforall endforall;

invariant "every copy holds the last written value"
  forall l: line_t do forall a: agent_t do
    (held[a][l].hold = A_SHARED | held[a][l].hold = A_OWNED) -> held[a][l].value = gold[l]
  endforall endforall;

invariant "memory is current when no agent or transaction has the line"
  forall l: line_t do
    (trans[l].kind = T_NONE
     & forall a: agent_t do !Owns(a, l) & !OwnerDataInFlight(a, l) endforall
     & !DataInHome(l))
    -> mem[l] = gold[l]
  endforall;

invariant "the snoop filter names every owner of an idle line"
  forall l: line_t do forall a: agent_t do
    (trans[l].kind = T_NONE & !sweeping[a]
     & (Owns(a, l) | InChan(writeback[a], l) | HeaderPending(a, l)))
    -> (WayOf(l) != NUM_WAYS & sf[WayOf(l)].entry.owned & sf[WayOf(l)].entry.owner = a)
  endforall endforall;

invariant "the snoop filter names every sharer of an idle line"
  forall l: line_t do forall a: agent_t do
    (trans[l].kind = T_NONE & !sweeping[a] & held[a][l].hold = A_SHARED)
    -> (WayOf(l) != NUM_WAYS & sf[WayOf(l)].entry.sharers[a])
  endforall endforall;

invariant "an idle line has no empty way"
  forall w: way_t do
    sf[w].valid -> (trans[sf[w].line].kind != T_NONE | !Empty(sf[w].entry))
  endforall;

-- progress

liveness "every request is served"
  forall l: line_t do LineIdle(l) endforall;

liveness "every agent comes back from reset"
  forall a: agent_t do ready[a] endforall;

liveness "all channels go quiet"
  Quiet();

-- reachability of the crossings the model exists for

cover "write-back crosses a snoop"
  exists l: line_t do
    trans[l].kind = T_REQUEST & trans[l].recorded.owned & trans[l].recorded.owner != trans[l].agent
    & trans[l].owner_done & trans[l].from_agent & trans[l].snooped[trans[l].recorded.owner]
  endexists;

cover "owner re-requests before its write-back arrives"
  exists l: line_t do
    trans[l].kind = T_REQUEST & trans[l].recorded.owned & trans[l].recorded.owner = trans[l].agent
    & !trans[l].owner_done
  endexists;

cover "eviction waits for a write-back"
  exists v: line_t do
    trans[v].kind = T_EVICT & trans[v].recorded.owned & !trans[v].owner_done
    & !trans[v].snooped[trans[v].recorded.owner]
  endexists;

cover "owner keeps a shared copy"
  exists l: line_t do trans[l].kind = T_REQUEST & trans[l].owner_kept endexists;

cover "owner drops its copy on SHARE"
  exists l: line_t do
    trans[l].kind = T_REQUEST & trans[l].opcode = READ_SHARED & trans[l].owner_done
    & !trans[l].owner_kept
  endexists;

cover "write-back overtakes its CompAck"
  exists l: line_t do trans[l].kind = T_REQUEST & trans[l].late endexists;

cover "reset requester collects another agent's data"
  exists l: line_t do
    trans[l].kind = T_REQUEST & trans[l].requester_reset & trans[l].from_agent
  endexists;

cover "lookup during a sweep"
  exists l: line_t do exists a: agent_t do
    sweeping[a] & trans[l].kind = T_REQUEST & trans[l].phase = P_COLLECT
  endexists endexists;

cover "write-back of a reset agent waits in the home"
  exists a: agent_t do !ready[a] & AnyHeaderPending(a) endexists;

cover "second agent reset while the first is in progress"
  exists a: agent_t do exists b: agent_t do a != b & !ready[a] & !ready[b] endexists endexists;

cover "CompAck taken before its agent's reset waits in the home"
  exists a: agent_t do exists l: line_t do !ready[a] & AckTaken(a, l) endexists endexists;

cover "reset requester's write-back kept for a CompAck taken before the reset"
  exists l: line_t do
    trans[l].kind = T_REQUEST & trans[l].requester_reset & trans[l].late
    & AckTaken(trans[l].agent, l)
  endexists;

cover "reset requester waits in the drain for its own write-back"
  exists l: line_t do
    trans[l].kind = T_REQUEST & trans[l].phase = P_DRAIN & trans[l].requester_reset
    & HeaderPending(trans[l].agent, l)
  endexists;

cover "request of a reset agent withdrawn from the home"
  exists a: agent_t do !ready[a] & sweeping[a] & (req_skid.full | req_stage.full) endexists;
