const
  NUM_LINES: 3;
  NUM_WAYS: 2;
  NUM_LTE: 3;
  RESERVED: 2;
  PASSTHRU_LINE: 2;
  NUM_OPS: 4;
  NUM_SNOOPS: 2;
  NUM_LANDING: 2;
  TAG_DEPTH: 3;

type
  line_t: 0..NUM_LINES-1;
  way_t: 0..NUM_WAYS-1;
  lte_t: 0..NUM_LTE-1;
  slot_t: 0..NUM_LANDING-1;
  count_t: 0..NUM_OPS;

  lstate_t: enum { LOOKUP, WAIT_WAY, FILL, READY, SNOOPED, RELEASE };
  fold_t: enum { FOLD_NONE, FOLD_READ, FOLD_WRITE };
  lookup_t: enum { LK_ACTIVATE, LK_MERGE, LK_SNOOP };
  result_t: enum { RES_HIT, RES_MISS, RES_NO_WAY, RES_MERGED, RES_EVICTING };
  snoop_phase_t: enum { SP_CAM, SP_LOOKUP, SP_WAIT, SP_DRAIN };
  owner_t: enum { H_HOME, H_UNIT };
  hsnoop_t: enum { HS_IDLE, HS_SENT, HS_MISS };

  -- bank clients below the ALU write, in falling rank
  client_t: enum { C_SNOOP, C_ALU_READ, C_FILL, C_VICTIM, C_FOLD, C_NONE };

  op_t: record
    valid: boolean;
    line: line_t;
    way: way_t;
    seq: count_t;
    data: count_t;
  end;

  lte_rec_t: record
    valid: boolean;
    line: line_t;
    state: lstate_t;
    way: way_t;
    count: count_t;
    head: count_t;
    head_merge: boolean;
    fresh: boolean;
    ack_pending: boolean;
    readown_sent: boolean;
    fold: fold_t;
  end;

  way_rec_t: record
    valid: boolean;
    tag: line_t;
    pinned: boolean;
    evicting: boolean;
    partial: count_t;
    data: count_t;
  end;

  landing_rec_t: record
    valid: boolean;
    entry: lte_t;
    line: line_t;
    beats: 0..2;
    data: count_t;
  end;

  input_rec_t: record
    valid: boolean;
    line: line_t;
    merge: boolean;
    seq: count_t;
  end;

  tag_rec_t: record
    valid: boolean;
    kind: lookup_t;
    entry: lte_t;
    result: result_t;
    way: way_t;
    partial: boolean;
  end;

  snoop_rec_t: record
    valid: boolean;
    line: line_t;
    phase: snoop_phase_t;
    entry: lte_t;
  end;

  wb_rec_t: record
    valid: boolean;
    line: line_t;
    data: count_t;
    beat: 0..1;
  end;

var
  input: input_rec_t;
  lte: array [lte_t] of lte_rec_t;
  way: array [way_t] of way_rec_t;
  tagpipe: array [0..TAG_DEPTH-1] of tag_rec_t;
  stage_i: op_t;
  stage_r: op_t;
  stage_d: op_t;
  stage_x: op_t;
  stage_w: op_t;
  landing: array [slot_t] of landing_rec_t;
  tracker_busy: boolean;
  tracker_entry: lte_t;
  wb: wb_rec_t;
  snoop: snoop_rec_t;
  refused: array [client_t] of 0..2;
  bank_hold: boolean;
  lru: way_t;

  -- home
  home_owner: array [line_t] of owner_t;
  home_mem: array [line_t] of count_t;
  home_req: array [line_t] of boolean;
  home_ack_wait: array [line_t] of boolean;
  home_snoop: array [line_t] of hsnoop_t;
  home_fill_busy: boolean;

  -- reference
  arrived: array [line_t] of count_t;
  done: array [line_t] of count_t;
  answered: array [line_t] of count_t;
  ops_left: count_t;
  snoops_left: 0..NUM_SNOOPS;

-- queries on the current state

function InAlu(l: line_t): boolean;
begin
  return (stage_i.valid & stage_i.line = l) | (stage_r.valid & stage_r.line = l)
       | (stage_d.valid & stage_d.line = l) | (stage_x.valid & stage_x.line = l)
       | (stage_w.valid & stage_w.line = l);
end;

function WayInAlu(w: way_t): boolean;
begin
  return (stage_i.valid & stage_i.way = w) | (stage_r.valid & stage_r.way = w)
       | (stage_d.valid & stage_d.way = w) | (stage_x.valid & stage_x.way = w)
       | (stage_w.valid & stage_w.way = w);
end;

function NeedsRead(): boolean;
begin
  return stage_r.valid
       & !(stage_d.valid & stage_d.way = stage_r.way)
       & !(stage_x.valid & stage_x.way = stage_r.way)
       & !(stage_w.valid & stage_w.way = stage_r.way);
end;

function CanIssue(e: lte_t): boolean;
begin
  return lte[e].valid & lte[e].state = READY & lte[e].fold = FOLD_NONE & lte[e].count > 0
       & !lte[e].head_merge;
end;

function FreshWaiting(): boolean;
begin
  return exists e: lte_t do CanIssue(e) & lte[e].fresh endexists;
end;

-- victim rank: invalid, then without a partial, then any, never pinned or in the ALU
function VictimRank(ways: array [way_t] of way_rec_t; w: way_t): 0..3;
begin
  if ways[w].pinned | WayInAlu(w) then
    return 0;
  elsif !ways[w].valid then
    return 3;
  elsif ways[w].partial = 0 then
    return 2;
  else
    return 1;
  endif;
end;

function Victim(ways: array [way_t] of way_rec_t): 0..NUM_WAYS;
var best: 0..NUM_WAYS;
begin
  best := NUM_WAYS;
  for w: way_t do
    if VictimRank(ways, w) > 0 then
      if best = NUM_WAYS then
        best := w;
      elsif VictimRank(ways, w) > VictimRank(ways, best)
            | (VictimRank(ways, w) = VictimRank(ways, best) & w = lru) then
        best := w;
      endif;
    endif;
  endfor;
  return best;
end;

function Drained(l: line_t): boolean;
begin
  return !InAlu(l);
end;

function VictimPending(w: way_t): boolean;
begin
  return way[w].valid & way[w].evicting;
end;

function FillReady(s: slot_t): boolean;
begin
  return landing[s].valid & landing[s].beats = 2 & !way[lte[landing[s].entry].way].valid;
end;

function FoldWants(): 0..NUM_LTE;
begin
  for e: lte_t do
    if lte[e].valid & lte[e].fold != FOLD_NONE then
      return e;
    endif;
  endfor;
  return NUM_LTE;
end;

function Grant(): client_t;
begin
  if stage_w.valid then
    return C_NONE;
  elsif snoop.valid & snoop.phase = SP_DRAIN & Drained(snoop.line) then
    return C_SNOOP;
  elsif NeedsRead() then
    return C_ALU_READ;
  elsif exists s: slot_t do FillReady(s) endexists then
    return C_FILL;
  elsif !wb.valid & exists v: way_t do VictimPending(v) endexists then
    return C_VICTIM;
  elsif FoldWants() != NUM_LTE then
    return C_FOLD;
  else
    return C_NONE;
  endif;
end;

function IssueChoiceOk(p: 0..NUM_LTE): boolean;
var stall: boolean;
begin
  stall := stage_i.valid & stage_r.valid & NeedsRead() & Grant() != C_ALU_READ;
  if stall | bank_hold | !(exists e: lte_t do CanIssue(e) endexists) then
    return p = NUM_LTE;
  endif;
  if p = NUM_LTE then
    return false;
  endif;
  return CanIssue(p) & (FreshWaiting() -> lte[p].fresh);
end;

function Quiet(): boolean;
begin
  return ops_left = 0 & !input.valid & !snoop.valid & !wb.valid
       & (forall t: 0..TAG_DEPTH-1 do !tagpipe[t].valid endforall)
       & (forall l: line_t do answered[l] = arrived[l] & home_snoop[l] = HS_IDLE endforall);
end;

startstate "reset"
begin
  undefine input;
  input.valid := false;
  undefine lte;
  for e: lte_t do
    lte[e].valid := false;
  endfor;
  undefine way;
  for w: way_t do
    way[w].valid := false;
    way[w].pinned := false;
    way[w].evicting := false;
    way[w].partial := 0;
  endfor;
  undefine tagpipe;
  for t: 0..TAG_DEPTH-1 do
    tagpipe[t].valid := false;
  endfor;
  undefine stage_i;
  undefine stage_r;
  undefine stage_d;
  undefine stage_x;
  undefine stage_w;
  stage_i.valid := false;
  stage_r.valid := false;
  stage_d.valid := false;
  stage_x.valid := false;
  stage_w.valid := false;
  undefine landing;
  for s: slot_t do
    landing[s].valid := false;
  endfor;
  tracker_busy := false;
  undefine tracker_entry;
  undefine wb;
  wb.valid := false;
  undefine snoop;
  snoop.valid := false;
  for c: client_t do
    refused[c] := 0;
  endfor;
  bank_hold := false;
  lru := 0;
  for l: line_t do
    home_owner[l] := H_HOME;
    home_mem[l] := 0;
    home_req[l] := false;
    home_ack_wait[l] := false;
    home_snoop[l] := HS_IDLE;
    arrived[l] := 0;
    done[l] := 0;
    answered[l] := 0;
  endfor;
  home_fill_busy := false;
  ops_left := NUM_OPS;
  snoops_left := NUM_SNOOPS;
end;

-- the parameters are this cycle's free choices (a request at the input, a snoop,
-- a fill start, the issuing entry), and the top value of a range means none
ruleset arrive: 0..2*NUM_LINES; snp: 0..NUM_LINES; fill: boolean; pick: 0..NUM_LTE do
rule "clock"
  -- arrivals only into an empty input register, adds to PASSTHRU lines never merge
  (arrive = 2*NUM_LINES
   | (ops_left > 0 & !input.valid
      & !(arrive >= NUM_LINES & arrive - NUM_LINES = PASSTHRU_LINE)))
  & (snp = NUM_LINES
     | (snoops_left > 0 & !snoop.valid & home_owner[snp] = H_UNIT
        & !home_ack_wait[snp] & home_snoop[snp] = HS_IDLE))
  & (!fill | (!home_fill_busy
              & exists l: line_t do home_req[l] & home_owner[l] = H_HOME
                                    & home_snoop[l] = HS_IDLE endexists
              & exists s: slot_t do !landing[s].valid endexists))
  & IssueChoiceOk(pick)
==>
var
  n_input: input_rec_t;
  n_lte: array [lte_t] of lte_rec_t;
  n_way: array [way_t] of way_rec_t;
  n_tag: tag_rec_t;
  n_i: op_t;
  n_r: op_t;
  n_d: op_t;
  n_x: op_t;
  n_w: op_t;
  n_landing: array [slot_t] of landing_rec_t;
  n_wb: wb_rec_t;
  n_snoop: snoop_rec_t;
  grant: client_t;
  fill_slot: 0..NUM_LANDING;
  victim_way: 0..NUM_WAYS;
  fold_entry: 0..NUM_LTE;
  r_moves: boolean;
  i_moves: boolean;
  slot_taken: boolean;
  e: 0..NUM_LTE;
  f: 0..NUM_LTE;
  w: way_t;
  l: line_t;
  found: boolean;
  hit_way: way_t;
  lk_kind: lookup_t;
  lk_entry: lte_t;
  lk_line: line_t;
  rsp_hit: boolean;
  rsp_line: line_t;
  rsp_data: count_t;
  rsp_valid: boolean;
  out: tag_rec_t;
begin
  n_input := input;
  n_lte := lte;
  n_way := way;
  undefine n_tag;
  n_tag.valid := false;
  out := tagpipe[TAG_DEPTH-1];
  n_i := stage_i;
  n_r := stage_r;
  n_d := stage_d;
  n_x := stage_x;
  n_w := stage_w;
  n_landing := landing;
  n_wb := wb;
  n_snoop := snoop;
  rsp_valid := false;
  undefine rsp_line;
  undefine rsp_data;
  rsp_hit := false;

  -- bank arbitration, one bank for every row
  fill_slot := NUM_LANDING;
  for s: slot_t do
    if fill_slot = NUM_LANDING & FillReady(s) then
      fill_slot := s;
    endif;
  endfor;
  victim_way := NUM_WAYS;
  for v: way_t do
    if victim_way = NUM_WAYS & VictimPending(v) & !wb.valid then
      victim_way := v;
    endif;
  endfor;
  fold_entry := FoldWants();

  grant := Grant();

  -- refusal counts and bank hold
  bank_hold := false;
  for c: client_t do
    if c != C_NONE then
      if c != grant
         & ((c = C_SNOOP & snoop.valid & snoop.phase = SP_DRAIN & Drained(snoop.line))
            | (c = C_ALU_READ & NeedsRead())
            | (c = C_FILL & fill_slot != NUM_LANDING)
            | (c = C_VICTIM & victim_way != NUM_WAYS)
            | (c = C_FOLD & fold_entry != NUM_LTE)) then
        if refused[c] = 1 then
          refused[c] := 0;
          bank_hold := true;
        else
          refused[c] := 1;
        endif;
      else
        refused[c] := 0;
      endif;
    endif;
  endfor;

  -- stage W writes the row and answers
  if stage_w.valid then
    l := stage_w.line;
    if home_owner[l] != H_UNIT | !way[stage_w.way].valid | way[stage_w.way].tag != l then
      error "write to a line the unit does not own";
    endif;
    n_way[stage_w.way].data := stage_w.data;
    done[l] := done[l] + 1;
    answered[l] := answered[l] + 1;
  endif;

  -- stage X executes, forwarding from its own result and from W
  n_w := stage_x;
  if stage_x.valid then
    l := stage_x.line;
    if home_owner[l] != H_UNIT | !way[stage_x.way].valid | way[stage_x.way].tag != l then
      error "op executes on a line the unit does not own";
    endif;
    if stage_x.data != stage_x.seq then
      error "op saw a value that no order explains";
    endif;
    n_w.data := stage_x.data + 1;
  endif;

  n_x := stage_d;
  if stage_d.valid then
    if stage_x.valid & stage_x.way = stage_d.way then
      n_x.data := stage_x.data + 1;
    elsif stage_w.valid & stage_w.way = stage_d.way then
      n_x.data := stage_w.data;
    endif;
  endif;

  -- stage R reads the bank unless an older op of the row is ahead
  r_moves := true;
  if stage_r.valid then
    if NeedsRead() then
      if grant = C_ALU_READ then
        n_d := stage_r;
        n_d.data := way[stage_r.way].data;
      else
        r_moves := false;
        n_d.valid := false;
      endif;
    else
      n_d := stage_r;
      if stage_w.valid & stage_w.way = stage_r.way then
        n_d.data := stage_w.data;
      else
        undefine n_d.data;
      endif;
    endif;
  else
    undefine n_d;
    n_d.valid := false;
  endif;

  i_moves := r_moves | !stage_r.valid;
  if i_moves then
    n_r := stage_i;
    undefine n_i;
    n_i.valid := false;
  endif;

  -- issue
  if pick != NUM_LTE then
    e := pick;
    n_i.valid := true;
    n_i.line := lte[e].line;
    n_i.way := lte[e].way;
    n_i.seq := lte[e].head;
    undefine n_i.data;
    lru := 1 - lte[e].way;
    n_lte[e].count := lte[e].count - 1;
    if lte[e].count = 1 then
      undefine n_lte[e].head;
    else
      n_lte[e].head := lte[e].head + 1;
    endif;
    if lte[e].fresh then
      n_lte[e].fresh := false;
      n_lte[e].ack_pending := true;
    endif;
  endif;

  -- CompAck is taken by the home in the cycle after it is sent
  for x: lte_t do
    if lte[x].valid & lte[x].ack_pending then
      n_lte[x].ack_pending := false;
      home_ack_wait[lte[x].line] := false;
    endif;
  endfor;

  -- fold, two bank slots
  if grant = C_FOLD then
    f := fold_entry;
    if lte[f].fold = FOLD_READ then
      n_lte[f].fold := FOLD_WRITE;
    else
      w := lte[f].way;
      n_way[w].data := way[w].data + way[w].partial;
      n_way[w].partial := 0;
      n_lte[f].fold := FOLD_NONE;
    endif;
  endif;

  -- fill install from the landing buffer
  if grant = C_FILL then
    e := landing[fill_slot].entry;
    w := lte[e].way;
    n_way[w].valid := true;
    n_way[w].tag := landing[fill_slot].line;
    n_way[w].data := landing[fill_slot].data;
    n_way[w].partial := 0;
    n_way[w].evicting := false;
    lru := 1 - w;
    undefine n_landing[fill_slot];
    n_landing[fill_slot].valid := false;
    if n_lte[e].state = FILL then
      n_lte[e].state := READY;
      n_lte[e].fresh := true;
      n_lte[e].readown_sent := false;
    else
      error "fill installed for an entry that is not in FILL";
    endif;
  endif;

  -- victim or release read through the fold adder
  if grant = C_VICTIM then
    w := victim_way;
    n_wb.valid := true;
    n_wb.line := way[w].tag;
    n_wb.data := way[w].data + way[w].partial;
    n_wb.beat := 0;
    n_way[w].valid := false;
    n_way[w].evicting := false;
    n_way[w].partial := 0;
    undefine n_way[w].tag;
    undefine n_way[w].data;
    for x: lte_t do
      if lte[x].valid & lte[x].state = RELEASE & lte[x].way = w then
        if lte[x].count > 0 then
          n_lte[x].state := FILL;
          n_lte[x].readown_sent := false;
        else
          n_way[w].pinned := false;
          undefine n_lte[x];
          n_lte[x].valid := false;
        endif;
      endif;
    endfor;
  endif;

  -- write-back beats, the home accepts one per cycle
  if wb.valid then
    if wb.beat = 0 then
      n_wb.beat := 1;
    else
      l := wb.line;
      if home_owner[l] != H_UNIT then
        error "write-back for a line the home does not count as held";
      endif;
      if wb.data != done[l] then
        error "write-back data lost or duplicated an update";
      endif;
      home_mem[l] := wb.data;
      home_owner[l] := H_HOME;
      if home_snoop[l] = HS_MISS then
        home_snoop[l] := HS_IDLE;
      endif;
      undefine n_wb;
      n_wb.valid := false;
    endif;
  endif;

  -- snoop read and answer
  if grant = C_SNOOP then
    e := snoop.entry;
    w := lte[e].way;
    if !way[w].valid | way[w].tag != snoop.line then
      error "snoop read of a way that does not hold the line";
    endif;
    rsp_valid := true;
    rsp_hit := true;
    rsp_line := snoop.line;
    rsp_data := way[w].data + way[w].partial;
    n_way[w].valid := false;
    n_way[w].partial := 0;
    n_way[w].evicting := false;
    undefine n_way[w].tag;
    undefine n_way[w].data;
    if lte[e].count > 0 then
      n_lte[e].state := FILL;
      n_lte[e].readown_sent := false;
      n_lte[e].fold := FOLD_NONE;
    else
      n_way[w].pinned := false;
      undefine n_lte[e];
      n_lte[e].valid := false;
    endif;
    undefine n_snoop;
    n_snoop.valid := false;
  endif;

  -- tag pipeline result, issued TAG_DEPTH cycles ago
  if out.valid then
    e := out.entry;
    if out.kind = LK_SNOOP then
      switch out.result
      case RES_MISS:
        rsp_valid := true;
        rsp_hit := false;
        rsp_line := snoop.line;
        if snoop.entry = RESERVED then
          undefine n_lte[RESERVED];
          n_lte[RESERVED].valid := false;
        endif;
        undefine n_snoop;
        n_snoop.valid := false;
      case RES_EVICTING:
        n_snoop.phase := SP_LOOKUP;
      case RES_HIT:
        f := snoop.entry;
        if !n_lte[f].valid | n_lte[f].line != snoop.line
           | !(f = RESERVED | n_lte[f].state = READY) then
          error "snoop hit for an entry that does not hold the line";
        endif;
        n_lte[f].state := SNOOPED;
        n_lte[f].way := out.way;
        n_lte[f].fold := FOLD_NONE;
        n_snoop.phase := SP_DRAIN;
      endswitch;
    else
      switch out.result
      case RES_MERGED:
        n_lte[e].head_merge := false;
        n_lte[e].count := lte[e].count - 1;
        if lte[e].count = 1 then
          undefine n_lte[e];
          n_lte[e].valid := false;
        else
          n_lte[e].head := lte[e].head + 1;
          n_lte[e].state := LOOKUP;
        endif;
      case RES_HIT:
        n_lte[e].head_merge := false;
        n_lte[e].state := READY;
        n_lte[e].way := out.way;
        if out.partial then
          n_lte[e].fold := FOLD_READ;
        endif;
      case RES_MISS:
        n_lte[e].head_merge := false;
        n_lte[e].state := FILL;
        n_lte[e].way := out.way;
        n_lte[e].readown_sent := false;
      case RES_NO_WAY:
        n_lte[e].state := WAIT_WAY;
      endswitch;
    endif;
  endif;

  -- snoop response to the home
  if rsp_valid then
    l := rsp_line;
    if home_snoop[l] != HS_SENT then
      error "snoop answered twice";
    endif;
    if rsp_hit then
      if home_owner[l] != H_UNIT then
        error "snoop hit for a line the home does not count as held";
      endif;
      if rsp_data != done[l] then
        error "snoop data lost or duplicated an update";
      endif;
      home_mem[l] := rsp_data;
      home_owner[l] := H_HOME;
      home_snoop[l] := HS_IDLE;
    elsif home_owner[l] = H_UNIT then
      home_snoop[l] := HS_MISS;
    else
      home_snoop[l] := HS_IDLE;
    endif;
  endif;

  -- retirement and PASSTHRU release
  for x: 0..NUM_LTE-1 do
    if lte[x].valid & n_lte[x].valid & lte[x].state = READY & n_lte[x].state = READY
       & lte[x].count = 0 & n_lte[x].count = 0 & !lte[x].ack_pending & !lte[x].fresh
       & lte[x].fold = FOLD_NONE & Drained(lte[x].line) & pick != x
       & !(snoop.valid & snoop.line = lte[x].line) then
      w := lte[x].way;
      if lte[x].line = PASSTHRU_LINE then
        n_lte[x].state := RELEASE;
        n_way[w].evicting := true;
      else
        n_way[w].pinned := false;
        undefine n_lte[x];
        n_lte[x].valid := false;
      endif;
    endif;
  endfor;

  -- ReadOwn from the single tracker
  if !tracker_busy then
    found := false;
    for x: lte_t do
      if !found & n_lte[x].valid & n_lte[x].state = FILL & !n_lte[x].readown_sent then
        found := true;
        n_lte[x].readown_sent := true;
        tracker_busy := true;
        tracker_entry := x;
        if home_req[n_lte[x].line] then
          error "second ReadOwn for a line";
        endif;
        home_req[n_lte[x].line] := true;
      endif;
    endfor;
  endif;

  -- fill beats from the home into the landing buffer
  if home_fill_busy then
    for s: slot_t do
      if landing[s].valid & landing[s].beats = 1 then
        n_landing[s].beats := 2;
      endif;
    endfor;
    home_fill_busy := false;
    tracker_busy := false;
    undefine tracker_entry;
  endif;
  if fill then
    found := false;
    for x: line_t do
      if !found & home_req[x] & home_owner[x] = H_HOME & home_snoop[x] = HS_IDLE then
        found := true;
        l := x;
      endif;
    endfor;
    home_req[l] := false;
    home_owner[l] := H_UNIT;
    home_ack_wait[l] := true;
    home_fill_busy := true;
    if !tracker_busy | lte[tracker_entry].line != l then
      error "fill for a tracker without a ReadOwn";
    endif;
    found := false;
    for s: slot_t do
      if !found & !n_landing[s].valid then
        found := true;
        n_landing[s].valid := true;
        n_landing[s].entry := tracker_entry;
        n_landing[s].line := l;
        n_landing[s].beats := 1;
        n_landing[s].data := home_mem[l];
      endif;
    endfor;
  endif;

  -- one lookup per cycle into the ordered tag pipeline, snoops first
  slot_taken := false;
  if snoop.valid & snoop.phase = SP_CAM then
    f := NUM_LTE;
    for x: lte_t do
      if n_lte[x].valid & n_lte[x].line = snoop.line then
        f := x;
      endif;
    endfor;
    if f = NUM_LTE then
      f := RESERVED;
      n_lte[f].valid := true;
      n_lte[f].line := snoop.line;
      n_lte[f].state := LOOKUP;
      undefine n_lte[f].way;
      n_lte[f].count := 0;
      undefine n_lte[f].head;
      n_lte[f].head_merge := false;
      n_lte[f].fresh := false;
      n_lte[f].ack_pending := false;
      n_lte[f].readown_sent := false;
      n_lte[f].fold := FOLD_NONE;
    endif;
    -- an entry waiting for its own lookup result goes first
    if f = RESERVED | n_lte[f].state != LOOKUP then
      slot_taken := true;
      n_snoop.entry := f;
    endif;
  elsif snoop.valid & n_snoop.valid & snoop.phase = SP_LOOKUP & n_snoop.phase = SP_LOOKUP then
    slot_taken := true;
  endif;
  if slot_taken then
    lk_kind := LK_SNOOP;
    lk_line := snoop.line;
    lk_entry := RESERVED;
    n_snoop.phase := SP_WAIT;
  endif;

  -- scheduler input: CAM, then allocation
  if input.valid & !slot_taken then
    e := NUM_LTE;
    f := NUM_LTE;
    for x: lte_t do
      if n_lte[x].valid & n_lte[x].line = input.line then
        e := x;
      endif;
    endfor;
    for x: 0..NUM_LTE-2 do
      if f = NUM_LTE & !n_lte[x].valid then
        f := x;
      endif;
    endfor;
    if e = NUM_LTE then
      if f != NUM_LTE then
        slot_taken := true;
        lk_entry := f;
        lk_line := input.line;
        n_lte[f].valid := true;
        n_lte[f].line := input.line;
        n_lte[f].state := LOOKUP;
        undefine n_lte[f].way;
        n_lte[f].count := 1;
        n_lte[f].head := input.seq;
        n_lte[f].head_merge := input.merge;
        n_lte[f].fresh := false;
        n_lte[f].ack_pending := false;
        n_lte[f].readown_sent := false;
        n_lte[f].fold := FOLD_NONE;
        if input.merge then
          lk_kind := LK_MERGE;
        else
          lk_kind := LK_ACTIVATE;
        endif;
        undefine n_input;
        n_input.valid := false;
      endif;
    elsif e != RESERVED then
      if n_lte[e].count = 0 then
        n_lte[e].head := input.seq;
      endif;
      n_lte[e].count := n_lte[e].count + 1;
      undefine n_input;
      n_input.valid := false;
    endif;
  endif;

  -- lines that wait for a way, or re-activate after a merge
  if !slot_taken then
    for x: 0..NUM_LTE-2 do
      if !slot_taken & lte[x].valid & n_lte[x].valid
         & ((lte[x].state = WAIT_WAY & n_lte[x].state = WAIT_WAY)
            | (lte[x].state = LOOKUP & n_lte[x].state = LOOKUP))
         & !(exists t: 0..TAG_DEPTH-1 do
               tagpipe[t].valid & tagpipe[t].kind != LK_SNOOP & tagpipe[t].entry = x
             endexists) then
        slot_taken := true;
        lk_kind := LK_ACTIVATE;
        lk_entry := x;
        lk_line := lte[x].line;
      endif;
    endfor;
  endif;

  -- the slot acts on the store state of the end of this cycle
  if slot_taken then
    n_tag.valid := true;
    n_tag.kind := lk_kind;
    n_tag.entry := lk_entry;
    n_tag.partial := false;
    undefine n_tag.way;
    found := false;
    for v: way_t do
      if n_way[v].valid & n_way[v].tag = lk_line then
        found := true;
        hit_way := v;
      endif;
    endfor;
    if lk_kind = LK_SNOOP then
      if found & !n_way[hit_way].evicting then
        n_tag.result := RES_HIT;
        n_tag.way := hit_way;
        n_way[hit_way].pinned := true;
      elsif found | (n_wb.valid & n_wb.line = lk_line & n_wb.beat = 0) then
        n_tag.result := RES_EVICTING;
      else
        n_tag.result := RES_MISS;
      endif;
    elsif found & !n_way[hit_way].evicting then
      if lk_kind = LK_MERGE & n_lte[lk_entry].count = 1 then
        n_way[hit_way].partial := n_way[hit_way].partial + 1;
        if home_owner[lk_line] != H_UNIT then
          error "merge into a line the unit does not own";
        endif;
        if done[lk_line] != n_lte[lk_entry].head then
          error "merged add out of order";
        endif;
        done[lk_line] := done[lk_line] + 1;
        answered[lk_line] := answered[lk_line] + 1;
        n_tag.result := RES_MERGED;
        n_tag.way := hit_way;
      else
        n_tag.result := RES_HIT;
        n_tag.way := hit_way;
        n_tag.partial := n_way[hit_way].partial > 0;
        n_way[hit_way].pinned := true;
      endif;
    else
      victim_way := Victim(n_way);
      if victim_way = NUM_WAYS then
        n_tag.result := RES_NO_WAY;
      else
        n_tag.result := RES_MISS;
        n_tag.way := victim_way;
        n_way[victim_way].pinned := true;
        if n_way[victim_way].valid then
          n_way[victim_way].evicting := true;
        endif;
      endif;
    endif;
  endif;

  -- new request at the input register
  if arrive != 2*NUM_LINES then
    n_input.valid := true;
    if arrive < NUM_LINES then
      n_input.line := arrive;
      n_input.merge := false;
    else
      n_input.line := arrive - NUM_LINES;
      n_input.merge := true;
    endif;
    n_input.seq := arrived[n_input.line];
    arrived[n_input.line] := arrived[n_input.line] + 1;
    ops_left := ops_left - 1;
  endif;

  -- new snoop from the home, one at a time
  if snp != NUM_LINES then
    n_snoop.valid := true;
    n_snoop.line := snp;
    n_snoop.phase := SP_CAM;
    undefine n_snoop.entry;
    home_snoop[snp] := HS_SENT;
    snoops_left := snoops_left - 1;
  endif;

  input := n_input;
  lte := n_lte;
  way := n_way;
  for t: 1..TAG_DEPTH-1 do
    tagpipe[TAG_DEPTH-t] := tagpipe[TAG_DEPTH-t-1];
  endfor;
  tagpipe[0] := n_tag;
  stage_i := n_i;
  stage_r := n_r;
  stage_d := n_d;
  stage_x := n_x;
  stage_w := n_w;
  landing := n_landing;
  wb := n_wb;
  snoop := n_snoop;
end;
endruleset;

-- safety

invariant "a valid way belongs to a line the home counts as held"
  forall w: way_t do way[w].valid -> home_owner[way[w].tag] = H_UNIT endforall;

invariant "fill data only for a line the home counts as held"
  forall s: slot_t do landing[s].valid -> home_owner[landing[s].line] = H_UNIT endforall;

invariant "a partial lives only in a valid way"
  forall w: way_t do way[w].partial > 0 -> way[w].valid endforall;

invariant "a line is in at most one way"
  forall v: way_t do forall w: way_t do
    (v != w & way[v].valid & way[w].valid) -> way[v].tag != way[w].tag
  endforall endforall;

invariant "one line table entry per line"
  forall e: lte_t do forall f: lte_t do
    (e != f & lte[e].valid & lte[f].valid) -> lte[e].line != lte[f].line
  endforall endforall;

invariant "an active line is pinned"
  forall e: lte_t do
    (lte[e].valid & (lte[e].state = READY | lte[e].state = FILL | lte[e].state = SNOOPED
                     | lte[e].state = RELEASE)) -> way[lte[e].way].pinned
  endforall;

invariant "no more answers than requests"
  forall l: line_t do answered[l] <= arrived[l] & done[l] = answered[l] endforall;

-- progress

liveness "every request is answered and every snoop is answered"
  Quiet();

-- reachability of the cases the model exists for

cover "snoop takes the reserved entry"
  lte[RESERVED].valid;

cover "snoop takes a line with queued ops"
  exists e: lte_t do lte[e].valid & lte[e].state = SNOOPED & lte[e].count > 0 endexists;

cover "snoop waits for a write-back to start"
  snoop.valid & snoop.phase = SP_LOOKUP & wb.valid & wb.line = snoop.line;

cover "snoop waits for the lookup of its line's entry"
  snoop.valid & snoop.phase = SP_CAM;

cover "partial open"
  exists w: way_t do way[w].partial > 0 endexists;

cover "fold writes"
  exists e: lte_t do lte[e].valid & lte[e].fold = FOLD_WRITE endexists;

cover "PASSTHRU release with ops queued behind it"
  exists e: lte_t do lte[e].valid & lte[e].state = RELEASE & lte[e].count > 0 endexists;

cover "victim evicting while its replacement is requested"
  exists w: way_t do way[w].valid & way[w].evicting & tracker_busy endexists;

cover "line waits for a way"
  exists e: lte_t do lte[e].valid & lte[e].state = WAIT_WAY endexists;

cover "bank hold"
  bank_hold;

cover "refused read stalls R"
  stage_i.valid & stage_r.valid & NeedsRead() & Grant() != C_ALU_READ;

cover "back-to-back forwarding"
  stage_x.valid & stage_d.valid & stage_x.way = stage_d.way;

cover "re-request while the home still counts the line as held"
  exists e: lte_t do
    lte[e].valid & lte[e].state = FILL & lte[e].readown_sent & home_owner[lte[e].line] = H_UNIT
  endexists;
