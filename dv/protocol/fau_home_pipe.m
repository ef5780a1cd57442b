const
  NUM_AGENTS: 2;
  NUM_LINES: 3;
  NUM_WAYS: 2;
  NUM_GEN: 2;
  LTE_WB: 2;
  LTE_EVICT: 3;
  NUM_LTE: 4;
  REQUESTS: 2;
  WRITEBACKS: 1;
  MAX_GIVEBACK: 2;
  QUEUE_DEPTH: 4;
  -- 1 makes the sweep skip claimed ways
  SWEEP_SKIPS_CLAIMED: 0;
  NO_ARRIVAL: NUM_LINES * NUM_AGENTS * 2;
  EV_WRITEBACK: NO_ARRIVAL;
  EV_RESET: EV_WRITEBACK + NUM_LINES;
  EV_NONE: EV_RESET + 1;

type
  agent_t: 0..NUM_AGENTS-1;
  line_t: 0..NUM_LINES-1;
  way_t: 0..NUM_WAYS-1;
  lte_t: 0..NUM_LTE-1;
  lte_opt_t: 0..NUM_LTE;
  line_opt_t: 0..NUM_LINES;
  slot_t: 0..QUEUE_DEPTH-1;
  slot_opt_t: 0..QUEUE_DEPTH;

  sf_state_t: enum { SF_INVALID, SF_SHARED, SF_OWNED };
  way_kind_t: enum { W_HIT, W_FREE, W_VICTIM, W_NONE };
  kind_t: enum { K_REQ, K_WB, K_EVICT };
  txn_state_t: enum { T_IDLE, T_LOOKUP, T_RESULT, T_WAY, T_VICTIM, T_VSEARCH, T_RELEASE,
                      T_RELEASED, T_RUN, T_UPDATE, T_UPDATED, T_DONE };

  holders_t: array [agent_t] of boolean;
  flags_t: array [lte_t] of boolean;

  -- an INVALID way keeps line 0 and no holders, so equal rows compare equal
  way_rec_t: record
    state: sf_state_t;
    line: line_t;
    holders: holders_t;
  end;

  ways_t: array [way_t] of way_rec_t;

  txn_t: record
    state: txn_state_t;
    kind: kind_t;
    line: line_t;
    agent: agent_t;
    own: boolean;
    way: way_t;
    rec: way_rec_t;
    victim_line: line_t;
    displaced: line_opt_t;
    claim_held: boolean;
    way_wait: boolean;
    skip: boolean;
    gone: boolean;
    wb_clear: boolean;
    evict_owner: lte_t;
    gives: 0..MAX_GIVEBACK;
    queued: boolean;
    queued_agent: agent_t;
    queued_own: boolean;
  end;

  pick_t: record
    valid: boolean;
    lte: lte_t;
  end;

  update_t: record
    valid: boolean;
    issuer: lte_t;
    owner: lte_t;
    kind: kind_t;
    line: line_t;
    way: way_t;
    write: boolean;
    release: boolean;
    entry: way_rec_t;
    evict: boolean;
    displaced: line_opt_t;
  end;

  -- an update as it waits, its claim already released
  queued_t: record
    valid: boolean;
    passed: boolean;
    kind: kind_t;
    line: line_t;
    way: way_t;
    write: boolean;
    release: boolean;
    entry: way_rec_t;
    displaced: line_opt_t;
  end;

  queue_t: array [slot_t] of queued_t;

  read_stage_t: record
    valid: boolean;
    lte: lte_t;
    waiter: boolean;
  end;

  park_reg_t: record
    valid: boolean;
    lte: lte_t;
    waiter: boolean;
  end;

  compare_stage_t: record
    valid: boolean;
    lte: lte_t;
    waiter: boolean;
    hazard: boolean;
    ways: ways_t;
    tree: boolean;
  end;

  result_t: record
    valid: boolean;
    lte: lte_t;
    kind: way_kind_t;
    way: way_t;
    entry: way_rec_t;
    victim_line: line_t;
  end;

  claim_t: record
    valid: boolean;
    way: way_t;
  end;

  park_t: record
    valid: boolean;
    wait: boolean;
    head: boolean;
    woken: boolean;
    busy: boolean;
    linked: boolean;
    next: lte_t;
    alloc: boolean;
  end;

  sweep_t: record
    active: boolean;
    done_valid: boolean;
    next_row: 0..1;
    read: boolean;
    held: boolean;
    change: array [way_t] of boolean;
    clears: array [way_t] of boolean;
    holders: array [way_t] of holders_t;
    copy: ways_t;
  end;

var
  sf: ways_t;
  tree: boolean;
  claim: array [lte_t] of claim_t;
  park: array [lte_t] of park_t;
  park_reg: park_reg_t;
  queue: queue_t;
  l0: pick_t;
  l1: read_stage_t;
  l2: compare_stage_t;
  result: result_t;
  sweep: sweep_t;
  park_ptr: lte_t;

  txn: array [lte_t] of txn_t;
  lookup_pick: pick_t;
  update_pick: update_t;
  victim_pick: pick_t;
  victim_check: pick_t;
  lookup_ptr: lte_t;
  update_ptr: lte_t;
  victim_ptr: lte_t;

  sweep_mask: boolean;
  requests_left: 0..REQUESTS;
  writebacks_left: 0..WRITEBACKS;
  resets_left: 0..1;
  owned_since_reset: array [line_t] of boolean;

function Valid(r: way_rec_t): boolean;
begin
  return r.state != SF_INVALID;
end;

function SameWay(a: way_rec_t; b: way_rec_t): boolean;
begin
  return a.state = b.state & a.line = b.line
       & forall g: agent_t do a.holders[g] = b.holders[g] endforall;
end;

function Empty(h: holders_t): boolean;
begin
  return forall g: agent_t do !h[g] endforall;
end;

function FirstHolder(h: holders_t): agent_t;
begin
  for g: agent_t do
    if h[g] then
      return g;
    endif;
  endfor;
  return 0;
end;

procedure ClearWay(var r: way_rec_t);
begin
  r.state := SF_INVALID;
  r.line := 0;
  for g: agent_t do
    r.holders[g] := false;
  endfor;
end;

-- update queue, with the one bank of the model
function SlotBlocked(k: slot_t): boolean;
begin
  return queue[k].valid & queue[k].write & (park_reg.valid | l0.valid);
end;

function SlotReady(k: slot_t): boolean;
begin
  return queue[k].valid & (queue[k].passed | !SlotBlocked(k));
end;

function QueuePick(): slot_opt_t;
begin
  for k: slot_t do
    if SlotReady(k) then
      return k;
    endif;
  endfor;
  return QUEUE_DEPTH;
end;

function QueueWrites(): boolean;
var
  k: slot_opt_t;
begin
  k := QueuePick();
  return k != QUEUE_DEPTH & queue[k].write;
end;

procedure ClearSlot(var q: queued_t);
begin
  undefine q;
  q.valid := false;
end;

-- round-robin arbiter: the first requester at or above the pointer, else the lowest
function Arbitrate(ptr: lte_t; want: flags_t): lte_opt_t;
begin
  for e: lte_t do
    if e >= ptr & want[e] then
      return e;
    endif;
  endfor;
  for e: lte_t do
    if want[e] then
      return e;
    endif;
  endfor;
  return NUM_LTE;
end;

function NextPtr(g: lte_t): lte_t;
begin
  if g = NUM_LTE - 1 then
    return 0;
  endif;
  return g + 1;
end;

function Active(e: lte_t): boolean;
begin
  return txn[e].state != T_IDLE;
end;

function LineActive(l: line_t): boolean;
begin
  return exists e: lte_t do Active(e) & txn[e].line = l endexists;
end;

function AgentAsks(g: agent_t; l: line_t): boolean;
begin
  return exists e: lte_t do
    Active(e) & txn[e].kind = K_REQ & txn[e].line = l
    & ((txn[e].agent = g & !txn[e].skip) | (txn[e].queued & txn[e].queued_agent = g))
  endexists;
end;

function AgentReady(g: agent_t): boolean;
begin
  return g != 0 | !sweep_mask;
end;

function ArrivalOk(a: 0..NO_ARRIVAL): boolean;
var
  l: line_t;
  g: agent_t;
begin
  if a = NO_ARRIVAL then
    return true;
  endif;
  l := a / (NUM_AGENTS * 2);
  g := (a / 2) % NUM_AGENTS;
  if requests_left = 0 | !AgentReady(g) | AgentAsks(g, l) then
    return false;
  endif;
  if LineActive(l) then
    return exists e: 0..NUM_GEN-1 do
      Active(e) & txn[e].line = l & !txn[e].queued
    endexists;
  endif;
  return exists e: 0..NUM_GEN-1 do !Active(e) endexists;
end;

function WritebackOk(l: line_opt_t): boolean;
begin
  if l = NUM_LINES then
    return true;
  endif;
  return writebacks_left > 0 & !Active(LTE_WB) & !LineActive(l)
       & exists w: way_t do
           sf[w].state = SF_OWNED & sf[w].line = l & AgentReady(FirstHolder(sf[w].holders))
         endexists;
end;

function CollectOk(c: lte_opt_t): boolean;
begin
  if c = NUM_LTE then
    return true;
  endif;
  return txn[c].state = T_RUN & (txn[c].kind != K_REQ | !txn[c].way_wait);
end;

procedure IdleTxn(var t: txn_t);
begin
  undefine t;
  t.state := T_IDLE;
  t.queued := false;
end;

procedure StartRequest(var t: txn_t; l: line_t; g: agent_t; own: boolean; held: boolean;
                       w: way_t);
begin
  undefine t;
  if held then
    t.way := w;
  endif;
  t.way_wait := false;
  t.displaced := NUM_LINES;
  t.kind := K_REQ;
  t.line := l;
  t.agent := g;
  t.own := own;
  t.queued := false;
  t.claim_held := held;
  t.gives := 0;
  t.gone := false;
  t.skip := !AgentReady(g);
  if t.skip then
    if held then
      t.state := T_RELEASE;
    else
      t.state := T_DONE;
    endif;
  else
    t.state := T_LOOKUP;
  endif;
end;

function NewEntry(t: txn_t): way_rec_t;
var
  r: way_rec_t;
begin
  r.line := t.line;
  for g: agent_t do
    r.holders[g] := (g = t.agent);
    if !t.own & t.rec.state = SF_SHARED & t.rec.holders[g] then
      r.holders[g] := true;
    endif;
  endfor;
  if sweep_mask then
    r.holders[0] := false;
  endif;
  if t.gone then
    r.holders[t.agent] := false;
  endif;
  if t.own then
    r.state := SF_OWNED;
  else
    r.state := SF_SHARED;
  endif;
  if Empty(r.holders) then
    ClearWay(r);
  endif;
  return r;
end;

function Quiet(): boolean;
begin
  return forall e: lte_t do !Active(e) & !park[e].valid endforall
       & !lookup_pick.valid & !update_pick.valid & !queue[0].valid & !park_reg.valid
       & !l0.valid & !l1.valid & !l2.valid
       & !result.valid & !victim_pick.valid & !victim_check.valid & !sweep.active;
end;

startstate "filter holds lines 1 and 2"
begin
  for w: way_t do
    ClearWay(sf[w]);
  endfor;
  sf[0].state := SF_OWNED;
  sf[0].line := 1;
  sf[0].holders[0] := true;
  sf[1].state := SF_SHARED;
  sf[1].line := 2;
  sf[1].holders[0] := true;
  sf[1].holders[1] := true;
  tree := false;
  for e: lte_t do
    undefine claim[e];
    claim[e].valid := false;
    undefine park[e];
    park[e].valid := false;
    park[e].wait := false;
    park[e].head := false;
    park[e].woken := false;
    park[e].busy := false;
    park[e].linked := false;
    IdleTxn(txn[e]);
  endfor;
  undefine park_reg;
  park_reg.valid := false;
  for k: slot_t do
    ClearSlot(queue[k]);
  endfor;
  undefine l0;
  l0.valid := false;
  undefine l1;
  l1.valid := false;
  undefine l2;
  l2.valid := false;
  undefine result;
  result.valid := false;
  undefine sweep;
  sweep.active := false;
  sweep.done_valid := false;
  sweep.next_row := 1;
  sweep.read := false;
  sweep.held := false;
  park_ptr := 0;
  undefine lookup_pick;
  lookup_pick.valid := false;
  undefine update_pick;
  update_pick.valid := false;
  undefine victim_pick;
  victim_pick.valid := false;
  undefine victim_check;
  victim_check.valid := false;
  lookup_ptr := 0;
  update_ptr := 0;
  victim_ptr := 0;
  sweep_mask := false;
  requests_left := REQUESTS;
  writebacks_left := WRITEBACKS;
  resets_left := 1;
  for l: line_t do
    owned_since_reset[l] := false;
  endfor;
end;

function EventOk(ev: 0..EV_NONE): boolean;
begin
  if ev < NO_ARRIVAL then
    return ArrivalOk(ev);
  elsif ev < EV_RESET then
    return WritebackOk(ev - EV_WRITEBACK);
  elsif ev = EV_RESET then
    return resets_left > 0 & !sweep_mask;
  endif;
  return true;
end;

-- free choices of the cycle: one event (a request by line, agent and ReadOwn, a
-- write-back of the recorded owner, or the reset of agent 0) and the entry whose
-- responses are all in. The top value of each range means none.
ruleset event: 0..EV_NONE; collect: lte_opt_t do
rule "clock"
  EventOk(event) & CollectOk(collect)
==>
var
  arrive: 0..NO_ARRIVAL;
  wb_line: line_opt_t;
  reset: boolean;
  n_sf: ways_t;
  n_tree: boolean;
  n_claim: array [lte_t] of claim_t;
  n_park: array [lte_t] of park_t;
  n_park_reg: park_reg_t;
  n_queue: queue_t;
  n_l0: pick_t;
  n_l1: read_stage_t;
  n_l2: compare_stage_t;
  n_result: result_t;
  n_sweep: sweep_t;
  n_txn: array [lte_t] of txn_t;
  n_lookup_pick: pick_t;
  n_update_pick: update_t;
  n_victim_pick: pick_t;
  n_sweep_mask: boolean;

  update_ready: boolean;
  update_take: boolean;
  take_touch: boolean;
  queue_pending: boolean;
  queue_pick: slot_opt_t;
  queue_mark: array [slot_t] of boolean;
  update_now: queued_t;
  update_apply: boolean;
  update_write: boolean;
  update_release: boolean;
  update_open: boolean;
  next_slot: slot_opt_t;

  runnable: flags_t;
  park_issue: lte_opt_t;
  park_go: boolean;
  park_free: boolean;
  l0_issue: boolean;
  l0_direct: boolean;
  lookup_ready: boolean;
  issue_valid: boolean;
  issue_lte: lte_t;
  issue_waiter: boolean;
  bank_free: boolean;
  sweep_busy: boolean;

  claimed_any: array [way_t] of boolean;
  read_change: array [way_t] of boolean;
  read_clear: array [way_t] of boolean;
  read_stale: array [way_t] of boolean;
  write_ways: array [way_t] of boolean;
  write_any: boolean;
  write_go: boolean;
  held_leave: boolean;
  capture: boolean;
  capture_lost: boolean;
  read_go: boolean;
  bank_idle: boolean;
  sweep_start: boolean;

  l2_line: line_t;
  l2_alloc: boolean;
  claimed: array [way_t] of boolean;
  hit_any: boolean;
  hit_way: way_t;
  free_any: boolean;
  free_way: way_t;
  victim_any: boolean;
  victim_way: way_t;
  set_waiters: boolean;
  hazard: boolean;
  replay: boolean;
  blocked: boolean;
  go: boolean;
  join: boolean;
  fail: boolean;
  done: boolean;
  l2_kind: way_kind_t;
  l2_way: way_t;
  l2_claim: boolean;
  entry: way_rec_t;
  view: ways_t;
  tail: lte_t;

  want: flags_t;
  lookup_gnt: lte_opt_t;
  lookup_open: boolean;
  update_gnt: lte_opt_t;
  victim_gnt: lte_opt_t;
  victim_busy: boolean;
  victim_started: boolean;
  alloc_wb: boolean;
  chooser: lte_t;
  a_line: line_t;
  a_agent: agent_t;
  a_own: boolean;
  slot: lte_opt_t;
  t: txn_t;
  u: queued_t;
begin
  arrive := NO_ARRIVAL;
  wb_line := NUM_LINES;
  reset := event = EV_RESET;
  if event < NO_ARRIVAL then
    arrive := event;
  elsif event < EV_RESET then
    wb_line := event - EV_WRITEBACK;
  endif;

  n_sf := sf;
  n_tree := tree;
  n_claim := claim;
  n_park := park;
  n_l0 := l0;
  n_sweep := sweep;
  n_txn := txn;
  n_sweep_mask := sweep_mask;

  -- update queue
  update_ready := !queue[QUEUE_DEPTH-1].valid;
  update_take := update_pick.valid & update_ready;
  take_touch := update_take & (update_pick.write | update_pick.release);
  queue_pending := exists k: slot_t do
    queue[k].valid & (queue[k].write | queue[k].release)
  endexists;
  queue_pick := QueuePick();
  update_apply := queue_pick != QUEUE_DEPTH;
  undefine update_now;
  update_now.valid := false;
  if update_apply then
    update_now := queue[queue_pick];
    if update_now.write then
      if sweep_mask then
        update_now.entry.holders[0] := false;
      endif;
      if Empty(update_now.entry.holders) then
        ClearWay(update_now.entry);
      endif;
      assert !exists k: slot_t do k < queue_pick & queue[k].valid & queue[k].write endexists
        "updates of one bank written out of order";
    endif;
  endif;
  update_write := update_apply & update_now.write;
  update_release := update_apply & update_now.release;

  -- a slot that gives way without another write goes at its next turn
  for k: slot_t do
    queue_mark[k] := queue[k].valid & (queue[k].passed | (SlotBlocked(k) & !update_write));
  endfor;

  -- accept stage: an update write takes the bank, then the parked lookup, then L0,
  -- then the sweep, then a new lookup past the empty input register
  park_go := park_reg.valid & !update_write;
  park_free := !park_reg.valid | park_go;
  for e: lte_t do
    runnable[e] := park[e].valid & !park[e].busy
                 & (!park[e].wait | (park[e].head & park[e].woken));
  endfor;
  park_issue := NUM_LTE;
  if park_free then
    park_issue := Arbitrate(park_ptr, runnable);
  endif;
  l0_issue := l0.valid & !park_go & !update_write;
  bank_free := !update_write & !park_go & !l0_issue;

  -- sweep. Its read data is the row at the start of this cycle, because no other unit used the
  -- bank in the cycle of the read.
  for w: way_t do
    claimed_any[w] := exists e: lte_t do claim[e].valid & claim[e].way = w endexists;
    read_change[w] := Valid(sf[w]) & sf[w].holders[0];
    read_clear[w] := read_change[w] & !sf[w].holders[1];
    read_stale[w] := update_write & update_now.way = w;
    write_ways[w] := sweep.held & sweep.change[w] & !read_stale[w]
                   & (SWEEP_SKIPS_CLAIMED = 0 | !claimed_any[w]);
  endfor;
  write_any := exists w: way_t do write_ways[w] endexists;
  write_go := sweep.held & write_any & bank_free;
  held_leave := sweep.held & (!write_any | bank_free);
  capture := sweep.read & (!sweep.held | held_leave);
  capture_lost := sweep.read & !capture;
  read_go := sweep.active & sweep.next_row = 0 & bank_free & !write_go & !capture_lost;
  bank_idle := sweep.next_row = 1 & !sweep.read & !sweep.held;
  sweep_start := !sweep.active & !sweep.done_valid & sweep_mask;
  sweep_busy := read_go | write_go;

  l0_direct := lookup_pick.valid & !l0.valid & !park_go & !update_write & !sweep_busy;
  lookup_ready := !l0.valid | l0_issue;
  issue_valid := park_go | l0_issue | l0_direct;
  issue_lte := 0;
  issue_waiter := false;
  if park_go then
    issue_lte := park_reg.lte;
    issue_waiter := park_reg.waiter;
  elsif l0_issue then
    issue_lte := l0.lte;
  elsif l0_direct then
    issue_lte := lookup_pick.lte;
  endif;

  -- compare stage
  replay := false;
  join := false;
  fail := false;
  done := false;
  l2_claim := false;
  l2_kind := W_NONE;
  l2_way := 0;
  set_waiters := false;
  if l2.valid then
    l2_line := txn[l2.lte].line;
    l2_alloc := txn[l2.lte].kind = K_REQ;
    hit_any := false;
    hit_way := 0;
    free_any := false;
    free_way := 0;
    victim_any := false;
    for w: way_t do
      claimed[w] := exists e: lte_t do
        e != l2.lte & claim[e].valid & claim[e].way = w
      endexists;
      if !hit_any & Valid(l2.ways[w]) & l2.ways[w].line = l2_line then
        hit_any := true;
        hit_way := w;
      endif;
      if !free_any & !Valid(l2.ways[w]) & !claimed[w] then
        free_any := true;
        free_way := w;
      endif;
      if Valid(l2.ways[w]) & !claimed[w] then
        victim_any := true;
      endif;
    endfor;
    -- two-way tree: the bit names the way to replace, unless only the other is a candidate
    if (l2.tree & Valid(l2.ways[1]) & !claimed[1]) | !(Valid(l2.ways[0]) & !claimed[0]) then
      victim_way := 1;
    else
      victim_way := 0;
    endif;
    set_waiters := exists e: lte_t do e != l2.lte & park[e].valid & park[e].wait endexists;
    hazard := l2.hazard | take_touch | write_go;
    replay := hazard | (hit_any & claimed[hit_way]);
    blocked := !hit_any & l2_alloc
             & ((!l2.waiter & set_waiters) | (!free_any & !victim_any));
    go := !replay;
    join := go & blocked & !l2.waiter;
    fail := go & blocked & l2.waiter;
    done := go & !blocked;
    if hit_any then
      l2_kind := W_HIT;
      l2_way := hit_way;
    elsif !l2_alloc | blocked then
      l2_kind := W_NONE;
    elsif free_any then
      l2_kind := W_FREE;
      l2_way := free_way;
    else
      l2_kind := W_VICTIM;
      l2_way := victim_way;
    endif;
    l2_claim := done & l2_kind != W_NONE;

    -- the table's view of the row includes every update taken
    if done | join then
      view := sf;
      for k: slot_t do
        if queue[k].valid & queue[k].write then
          view[queue[k].way] := queue[k].entry;
          if sweep_mask then
            view[queue[k].way].holders[0] := false;
          endif;
          if Empty(view[queue[k].way].holders) then
            ClearWay(view[queue[k].way]);
          endif;
        endif;
      endfor;
      for w: way_t do
        assert SameWay(l2.ways[w], view[w]) "lookup acts on a row older than a write";
      endfor;
    endif;
    if l2_claim then
      assert !claimed[l2_way] "lookup takes a way claimed by another entry";
    endif;
  endif;

  -- claims and pseudo-LRU, a claim winning over its own release
  if update_take & update_pick.release then
    undefine n_claim[update_pick.owner];
    n_claim[update_pick.owner].valid := false;
  endif;
  if l2_claim then
    n_claim[l2.lte].valid := true;
    n_claim[l2.lte].way := l2_way;
    n_tree := (l2_way = 0);
  endif;

  -- result stage
  undefine n_result;
  n_result.valid := false;
  if done | join then
    entry := l2.ways[l2_way];
    if sweep_mask then
      entry.holders[0] := false;
    endif;
    if l2_kind = W_FREE | l2_kind = W_NONE | Empty(entry.holders) then
      ClearWay(entry);
    endif;
    assert (resets_left = 0 & !sweep_mask & entry.state = SF_OWNED & entry.holders[0])
           -> owned_since_reset[entry.line]
      "lookup returns a swept agent as owner";
    n_result.valid := true;
    n_result.lte := l2.lte;
    n_result.kind := l2_kind;
    n_result.way := l2_way;
    n_result.entry := entry;
    if l2_kind = W_VICTIM then
      n_result.victim_line := l2.ways[l2_way].line;
    else
      n_result.victim_line := 0;
    endif;
  endif;

  -- waiting list, in the order of the design's assignments, and its pick register
  undefine n_park_reg;
  n_park_reg.valid := false;
  if park_issue != NUM_LTE then
    n_park_reg.valid := true;
    n_park_reg.lte := park_issue;
    n_park_reg.waiter := park[park_issue].wait;
  elsif park_reg.valid & !park_go then
    n_park_reg := park_reg;
  endif;
  if park_issue != NUM_LTE then
    if park[park_issue].wait then
      n_park[park_issue].busy := true;
      n_park[park_issue].woken := false;
    else
      n_park[park_issue].valid := false;
    endif;
    park_ptr := NextPtr(park_issue);
  endif;
  if update_release then
    for e: lte_t do
      if park[e].valid & park[e].wait & park[e].head then
        n_park[e].woken := true;
      endif;
    endfor;
  endif;
  if l2.valid & replay then
    n_park[l2.lte].valid := true;
    n_park[l2.lte].busy := false;
    n_park[l2.lte].alloc := l2_alloc;
    if l2.waiter then
      n_park[l2.lte].woken := true;
    else
      n_park[l2.lte].wait := false;
    endif;
  endif;
  if fail then
    n_park[l2.lte].busy := false;
  endif;
  if join then
    tail := 0;
    for e: lte_t do
      if e != l2.lte & park[e].valid & park[e].wait & !park[e].linked then
        tail := e;
      endif;
    endfor;
    n_park[l2.lte].valid := true;
    n_park[l2.lte].wait := true;
    n_park[l2.lte].head := !set_waiters;
    n_park[l2.lte].woken := false;
    n_park[l2.lte].busy := false;
    n_park[l2.lte].linked := false;
    n_park[l2.lte].alloc := l2_alloc;
    if set_waiters then
      n_park[tail].linked := true;
      n_park[tail].next := l2.lte;
    endif;
  endif;
  if done & l2.waiter then
    n_park[l2.lte].valid := false;
    n_park[l2.lte].wait := false;
    n_park[l2.lte].head := false;
    n_park[l2.lte].busy := false;
    n_park[l2.lte].linked := false;
    if park[l2.lte].linked then
      n_park[park[l2.lte].next].head := true;
      n_park[park[l2.lte].next].woken := true;
    endif;
  endif;
  for e: lte_t do
    if !n_park[e].valid then
      undefine n_park[e].next;
      undefine n_park[e].alloc;
    elsif !n_park[e].linked then
      undefine n_park[e].next;
    endif;
  endfor;

  -- read stage to compare stage, with the tree write of this cycle forwarded
  undefine n_l2;
  n_l2.valid := false;
  if l1.valid then
    n_l2.valid := true;
    n_l2.lte := l1.lte;
    n_l2.waiter := l1.waiter;
    n_l2.hazard := queue_pending | take_touch | write_go;
    n_l2.ways := sf;
    n_l2.tree := n_tree;
  endif;

  undefine n_l1;
  n_l1.valid := false;
  if issue_valid then
    n_l1.valid := true;
    n_l1.lte := issue_lte;
    n_l1.waiter := issue_waiter;
  endif;

  -- an empty input register is passed by a lookup whose bank is free
  if lookup_pick.valid & lookup_ready & !l0_direct then
    n_l0 := lookup_pick;
  elsif l0_issue then
    undefine n_l0;
    n_l0.valid := false;
  endif;

  -- array writes
  if update_write then
    u := update_now;
    if u.kind = K_REQ then
      assert !Valid(sf[u.way]) | sf[u.way].line = u.line | sf[u.way].line = u.displaced
        "final update overwrites another line's entry";
    elsif u.kind = K_EVICT then
      assert !Valid(sf[u.way]) | sf[u.way].line = u.line "eviction clears another line's entry";
    else
      assert Valid(sf[u.way]) & sf[u.way].line = u.line "write-back clears another line's entry";
    endif;
    n_sf[u.way] := u.entry;
  elsif write_go then
    for w: way_t do
      if write_ways[w] then
        assert SameWay(sweep.copy[w], sf[w]) "sweep writes back an entry older than an update";
        n_sf[w].holders := sweep.holders[w];
        if sweep.clears[w] then
          ClearWay(n_sf[w]);
        endif;
      endif;
    endfor;
  endif;

  -- sweep registers
  n_sweep.read := read_go;
  if sweep_start then
    n_sweep.next_row := 0;
  elsif capture_lost then
    n_sweep.next_row := 0;
  elsif read_go then
    n_sweep.next_row := 1;
  endif;
  if capture then
    n_sweep.held := true;
    for w: way_t do
      n_sweep.change[w] := read_change[w] & !read_stale[w];
      n_sweep.clears[w] := read_clear[w];
      n_sweep.holders[w] := sf[w].holders;
      n_sweep.holders[w][0] := false;
      n_sweep.copy[w] := sf[w];
    endfor;
  elsif held_leave then
    n_sweep.held := false;
  elsif sweep.held then
    for w: way_t do
      n_sweep.change[w] := sweep.change[w] & !read_stale[w];
    endfor;
  endif;
  if !n_sweep.held then
    undefine n_sweep.change;
    undefine n_sweep.clears;
    undefine n_sweep.holders;
    undefine n_sweep.copy;
  endif;
  n_sweep.done_valid := sweep.active & bank_idle;
  if sweep_start then
    n_sweep.active := true;
  elsif sweep.active & bank_idle then
    n_sweep.active := false;
  endif;
  if sweep.done_valid then
    n_sweep_mask := false;
  endif;

  -- lookup pick, held until the filter is ready
  for e: lte_t do
    want[e] := txn[e].state = T_LOOKUP;
  endfor;
  lookup_gnt := NUM_LTE;
  lookup_open := !lookup_pick.valid | lookup_ready;
  if (exists e: lte_t do want[e] endexists) & lookup_open then
    lookup_gnt := Arbitrate(lookup_ptr, want);
    lookup_ptr := NextPtr(lookup_gnt);
    n_lookup_pick.valid := true;
    n_lookup_pick.lte := lookup_gnt;
    n_txn[lookup_gnt].state := T_RESULT;
  elsif lookup_ready then
    undefine n_lookup_pick;
    n_lookup_pick.valid := false;
  else
    n_lookup_pick := lookup_pick;
  endif;

  -- queue: the written slot leaves, the rest move up, swept agents are cleared and the update
  -- taken goes into the first free slot
  next_slot := 0;
  for k: slot_t do
    if update_apply & k >= queue_pick then
      if k < QUEUE_DEPTH - 1 then
        n_queue[k] := queue[k+1];
        n_queue[k].passed := queue_mark[k+1];
      else
        ClearSlot(n_queue[k]);
      endif;
    else
      n_queue[k] := queue[k];
      n_queue[k].passed := queue_mark[k];
    endif;
    if n_queue[k].valid then
      next_slot := k + 1;
      if n_queue[k].write & sweep_mask then
        n_queue[k].entry.holders[0] := false;
      endif;
    else
      ClearSlot(n_queue[k]);
    endif;
  endfor;
  if update_take then
    assert next_slot < QUEUE_DEPTH "update taken with the queue full";
    undefine u;
    u.valid := true;
    u.passed := false;
    u.write := update_pick.write;
    u.release := update_pick.release;
    if u.write then
      u.kind := update_pick.kind;
      u.line := update_pick.line;
      u.way := update_pick.way;
      u.entry := update_pick.entry;
      if sweep_mask then
        u.entry.holders[0] := false;
      endif;
      if u.kind = K_REQ then
        u.displaced := update_pick.displaced;
      endif;
    endif;
    n_queue[next_slot] := u;
  endif;

  -- update pick, loaded when empty or taken
  for e: lte_t do
    want[e] := txn[e].state = T_UPDATE | txn[e].state = T_RELEASE;
  endfor;
  update_open := !update_pick.valid | update_ready;
  update_gnt := NUM_LTE;
  if update_open then
    update_gnt := Arbitrate(update_ptr, want);
  endif;
  undefine n_update_pick;
  n_update_pick.valid := false;
  if !update_open then
    n_update_pick := update_pick;
  elsif update_gnt != NUM_LTE then
    update_ptr := NextPtr(update_gnt);
    t := txn[update_gnt];
    n_update_pick.valid := true;
    n_update_pick.issuer := update_gnt;
    n_update_pick.owner := update_gnt;
    n_update_pick.kind := t.kind;
    n_update_pick.line := t.line;
    n_update_pick.way := t.way;
    n_update_pick.evict := false;
    n_update_pick.displaced := NUM_LINES;
    ClearWay(n_update_pick.entry);
    if t.state = T_RELEASE then
      n_update_pick.write := false;
      n_update_pick.release := true;
      n_txn[update_gnt].state := T_RELEASED;
    else
      n_txn[update_gnt].state := T_UPDATED;
      if t.kind = K_REQ then
        n_update_pick.write := true;
        n_update_pick.entry := NewEntry(t);
        n_update_pick.release := !Valid(n_update_pick.entry) | !t.queued;
        n_update_pick.displaced := t.displaced;
        if t.own & t.agent = 0 & !t.gone & !sweep_mask & !reset then
          owned_since_reset[t.line] := true;
        endif;
      elsif t.kind = K_WB then
        n_update_pick.write := t.wb_clear;
        n_update_pick.release := true;
      else
        n_update_pick.owner := t.evict_owner;
        n_update_pick.write := true;
        n_update_pick.release := false;
        n_update_pick.evict := true;
      endif;
    endif;
    if n_update_pick.release then
      n_txn[update_gnt].claim_held := false;
    endif;
  endif;
  if !n_update_pick.valid then
    undefine n_update_pick;
    n_update_pick.valid := false;
  elsif !n_update_pick.write then
    undefine n_update_pick.entry;
  endif;

  -- victim pick, then the compare with the active lines a cycle later
  for e: lte_t do
    want[e] := txn[e].state = T_VICTIM;
  endfor;
  victim_gnt := Arbitrate(victim_ptr, want);
  undefine n_victim_pick;
  n_victim_pick.valid := false;
  if victim_gnt != NUM_LTE then
    victim_ptr := NextPtr(victim_gnt);
    n_victim_pick.valid := true;
    n_victim_pick.lte := victim_gnt;
    n_txn[victim_gnt].state := T_VSEARCH;
  endif;

  alloc_wb := wb_line != NUM_LINES;
  victim_started := false;
  if victim_check.valid then
    chooser := victim_check.lte;
    victim_busy := LineActive(txn[chooser].victim_line);
    victim_started := !victim_busy & !Active(LTE_EVICT) & !alloc_wb;
    if victim_busy then
      n_txn[chooser].state := T_RELEASE;
      if txn[chooser].gives < MAX_GIVEBACK then
        n_txn[chooser].gives := txn[chooser].gives + 1;
      endif;
    elsif victim_started then
      n_txn[chooser].state := T_RUN;
      n_txn[chooser].way_wait := true;
      n_txn[LTE_EVICT].state := T_RUN;
      n_txn[LTE_EVICT].kind := K_EVICT;
      n_txn[LTE_EVICT].line := txn[chooser].victim_line;
      n_txn[LTE_EVICT].way := txn[chooser].way;
      n_txn[LTE_EVICT].evict_owner := chooser;
    else
      n_txn[chooser].state := T_VICTIM;
    endif;
  endif;

  -- results, releases taken, way hand-over, collection
  if result.valid then
    assert txn[result.lte].state = T_RESULT | txn[result.lte].state = T_WAY
      "result for an entry that does not wait for one";
  endif;
  for e: lte_t do
    t := txn[e];
    if result.valid & result.lte = e & (t.state = T_RESULT | t.state = T_WAY) then
      n_txn[e].way := result.way;
      n_txn[e].claim_held := result.kind != W_NONE;
      n_txn[e].rec := result.entry;
      if result.kind != W_HIT then
        ClearWay(n_txn[e].rec);
      endif;
      if t.kind = K_WB then
        if result.kind = W_HIT then
          n_txn[e].state := T_UPDATE;
          n_txn[e].wb_clear := result.entry.state = SF_OWNED
                             & FirstHolder(result.entry.holders) = t.agent;
        else
          n_txn[e].state := T_DONE;
        endif;
      elsif result.kind = W_HIT | result.kind = W_FREE then
        n_txn[e].state := T_RUN;
      elsif result.kind = W_VICTIM & !Valid(result.entry) then
        n_txn[e].state := T_RUN;
        n_txn[e].displaced := result.victim_line;
      elsif result.kind = W_VICTIM then
        n_txn[e].state := T_VICTIM;
        n_txn[e].victim_line := result.victim_line;
      else
        n_txn[e].state := T_WAY;
      endif;
    endif;
    if update_take & update_pick.issuer = e then
      if t.state = T_RELEASED then
        if t.skip then
          n_txn[e].state := T_DONE;
        else
          n_txn[e].state := T_LOOKUP;
        endif;
      elsif t.state = T_UPDATED then
        n_txn[e].state := T_DONE;
      endif;
    endif;
    if update_take & update_pick.evict & update_pick.owner = e then
      n_txn[e].way_wait := false;
    endif;
    if collect = e then
      n_txn[e].state := T_UPDATE;
    endif;
    if reset & Active(e) & t.kind = K_REQ & t.agent = 0 then
      n_txn[e].gone := true;
    endif;
  endfor;

  -- reset of agent 0, which holds nothing from now on
  if reset then
    resets_left := 0;
    n_sweep_mask := true;
    for l: line_t do
      owned_since_reset[l] := false;
    endfor;
  endif;

  -- requests and write-backs, after an eviction or write-back has taken the allocation
  -- port. A new entry's lookup goes straight into the lookup pick when no lookup waits.
  if arrive != NO_ARRIVAL then
    a_line := arrive / (NUM_AGENTS * 2);
    a_agent := (arrive / 2) % NUM_AGENTS;
    a_own := (arrive % 2) = 1;
    slot := NUM_LTE;
    for e: 0..NUM_GEN-1 do
      if Active(e) & txn[e].line = a_line then
        slot := e;
      endif;
    endfor;
    if slot != NUM_LTE then
      n_txn[slot].queued := true;
      n_txn[slot].queued_agent := a_agent;
      n_txn[slot].queued_own := a_own;
      requests_left := requests_left - 1;
    elsif !alloc_wb & !victim_started then
      for e: 0..NUM_GEN-1 do
        if slot = NUM_LTE & !Active(e) then
          slot := e;
        endif;
      endfor;
      StartRequest(n_txn[slot], a_line, a_agent, a_own, false, 0);
      requests_left := requests_left - 1;
      if n_txn[slot].state = T_LOOKUP & lookup_gnt = NUM_LTE & lookup_open then
        n_lookup_pick.valid := true;
        n_lookup_pick.lte := slot;
        n_txn[slot].state := T_RESULT;
      endif;
    endif;
  endif;
  if alloc_wb then
    undefine n_txn[LTE_WB];
    n_txn[LTE_WB].kind := K_WB;
    n_txn[LTE_WB].state := T_LOOKUP;
    n_txn[LTE_WB].line := wb_line;
    n_txn[LTE_WB].queued := false;
    n_txn[LTE_WB].gives := 0;
    for w: way_t do
      if sf[w].state = SF_OWNED & sf[w].line = wb_line then
        n_txn[LTE_WB].agent := FirstHolder(sf[w].holders);
      endif;
    endfor;
    writebacks_left := writebacks_left - 1;
    if lookup_gnt = NUM_LTE & lookup_open then
      n_lookup_pick.valid := true;
      n_lookup_pick.lte := LTE_WB;
      n_txn[LTE_WB].state := T_RESULT;
    endif;
  endif;

  -- end of a transaction: the next request of the queue starts with the claim kept
  for e: lte_t do
    if txn[e].state = T_DONE then
      t := n_txn[e];
      if t.kind = K_REQ & t.queued & t.claim_held then
        StartRequest(n_txn[e], t.line, t.queued_agent, t.queued_own, true, t.way);
      elsif t.kind = K_REQ & t.queued then
        StartRequest(n_txn[e], t.line, t.queued_agent, t.queued_own, false, 0);
      else
        IdleTxn(n_txn[e]);
      endif;
    endif;
  endfor;

  sf := n_sf;
  tree := n_tree;
  claim := n_claim;
  park := n_park;
  park_reg := n_park_reg;
  queue := n_queue;
  l0 := n_l0;
  l1 := n_l1;
  l2 := n_l2;
  result := n_result;
  sweep := n_sweep;
  txn := n_txn;
  lookup_pick := n_lookup_pick;
  update_pick := n_update_pick;
  victim_check := victim_pick;
  victim_pick := n_victim_pick;
  sweep_mask := n_sweep_mask;
end;
endruleset;

-- safety

invariant "no two entries claim one way"
  forall e: lte_t do forall f: lte_t do
    (e != f & claim[e].valid & claim[f].valid) -> claim[e].way != claim[f].way
  endforall endforall;

invariant "a line has at most one valid way"
  forall v: way_t do forall w: way_t do
    (v != w & Valid(sf[v]) & Valid(sf[w])) -> sf[v].line != sf[w].line
  endforall endforall;

invariant "an entry that holds a way holds its claim"
  forall e: lte_t do
    (Active(e) & txn[e].kind = K_REQ
     & (txn[e].state = T_VICTIM | txn[e].state = T_VSEARCH | txn[e].state = T_RELEASE
        | txn[e].state = T_RELEASED | txn[e].state = T_RUN | txn[e].state = T_UPDATE
        | txn[e].state = T_UPDATED))
    -> (claim[e].valid & claim[e].way = txn[e].way)
  endforall;

invariant "no unclaimed way names a swept agent as owner"
  forall w: way_t do
    (resets_left = 0 & !sweep_mask & sf[w].state = SF_OWNED & sf[w].holders[0]
     & !exists e: lte_t do claim[e].valid & claim[e].way = w endexists)
    -> owned_since_reset[sf[w].line]
  endforall;

-- progress

liveness "every waiting allocation gets a way"
  forall e: lte_t do txn[e].state != T_WAY endforall;

liveness "every transaction ends"
  Quiet();

-- reachability

cover "hit on a claimed way is replayed"
  exists e: lte_t do park[e].valid & !park[e].wait & txn[e].kind = K_REQ endexists;

cover "chooser gives its victim way back"
  exists e: lte_t do Active(e) & txn[e].kind = K_REQ & txn[e].gives > 0 endexists;

cover "chooser gives a way back twice"
  exists e: lte_t do Active(e) & txn[e].kind = K_REQ & txn[e].gives > 1 endexists;

cover "waiter woken by a release"
  exists e: lte_t do park[e].wait & park[e].woken endexists;

cover "lookup replayed for a write after its read"
  l2.valid & l2.hazard;

cover "eviction hands its way over"
  update_pick.valid & update_pick.evict;

cover "sweep holds a row with a claimed way"
  sweep.held & exists w: way_t do
    sweep.change[w] & exists e: lte_t do claim[e].valid & claim[e].way = w endexists
  endexists;

cover "update lands on the row the sweep holds"
  sweep.held & exists k: slot_t do
    QueuePick() = k & queue[k].write & sweep.change[queue[k].way]
  endexists;

cover "update gives way to the lookup in the input register"
  l0.valid & !park_reg.valid & exists k: slot_t do SlotBlocked(k) & !queue[k].passed endexists;

cover "marked update with the input register still waiting"
  l0.valid & exists k: slot_t do queue[k].valid & queue[k].passed endexists;

cover "parked lookup waits for an update write"
  park_reg.valid & QueueWrites();

cover "marked update that releases a claim"
  exists k: slot_t do queue[k].valid & queue[k].passed & queue[k].release endexists;

cover "two updates wait"
  queue[1].valid;

cover "claim released while its update waits"
  exists k: slot_t do queue[k].valid & queue[k].write & queue[k].release endexists;

cover "lookup compared while a released update waits"
  l2.valid & exists k: slot_t do queue[k].valid & queue[k].write & queue[k].release endexists;

cover "waiting update names an agent being swept"
  sweep_mask & exists k: slot_t do
    queue[k].valid & queue[k].write & queue[k].entry.holders[0]
  endexists;

cover "lookup waits in the input register behind a sweep read"
  l0.valid & sweep.read;

cover "write-back clears its way"
  update_pick.valid & update_pick.kind = K_WB & update_pick.write;

cover "victim with swept holders taken without an eviction"
  exists e: lte_t do Active(e) & txn[e].kind = K_REQ & txn[e].displaced != NUM_LINES endexists;
