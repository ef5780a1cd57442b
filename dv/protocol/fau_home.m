const
  NUM_LINES: 2;
  UNIT_OPS: 2;
  AGENT_TURNS: 2;
  RESETS: 1;
  CHAN_DEPTH: 4;
  MAX_VALUE: UNIT_OPS + AGENT_TURNS;

type
  line_t: scalarset(NUM_LINES);
  value_t: 0..MAX_VALUE;
  count_t: 0..UNIT_OPS;
  beat_t: 0..1;

  -- unit view of a line
  hold_t: enum { U_NONE, U_REQ, U_FILL1, U_LANDED, U_NOACK, U_HELD, U_EVICT };

  -- home view of a line
  owner_t: enum { H_HOME, H_UNIT, H_AGENT };
  hsnoop_t: enum { HS_IDLE, HS_SENT, HS_MISS };

  msg_t: record
    line: line_t;
    beat: beat_t;
    hit: boolean;
    value: value_t;
  end;

  chan_t: record
    count: 0..CHAN_DEPTH;
    slot: array [0..CHAN_DEPTH-1] of msg_t;
  end;

var
  -- channels, each in order, independent of each other
  readown: chan_t;
  fill: chan_t;
  compack: chan_t;
  writeback: chan_t;
  snoop: chan_t;
  snoop_rsp: chan_t;

  -- unit
  unit_ready: boolean;
  unit_hold: array [line_t] of hold_t;
  unit_value: array [line_t] of value_t;
  unit_queue: array [line_t] of count_t;
  unit_ack_pending: array [line_t] of boolean;
  unit_wb_busy: boolean;
  unit_wb_line: line_t;
  unit_wb_value: value_t;
  unit_snp_busy: boolean;
  unit_snp_line: line_t;

  -- home
  home_link_reset: boolean;
  home_owner: array [line_t] of owner_t;
  home_mem: array [line_t] of value_t;
  home_unit_req: array [line_t] of boolean;
  home_ack_wait: array [line_t] of boolean;
  home_snoop: array [line_t] of hsnoop_t;
  home_wb_open: boolean;
  home_wb_line: line_t;
  home_wb_value: value_t;
  home_hit_open: boolean;
  home_hit_line: line_t;
  home_hit_value: value_t;

  -- second agent
  agent_want: array [line_t] of boolean;
  agent_value: array [line_t] of value_t;
  agent_turns: array [line_t] of 0..AGENT_TURNS;

  -- reference
  expected: array [line_t] of value_t;
  arrived: array [line_t] of count_t;
  answered: array [line_t] of count_t;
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

procedure SendLine(var c: chan_t; l: line_t);
var m: msg_t;
begin
  undefine m;
  m.line := l;
  Push(c, m);
end;

procedure SendBeat(var c: chan_t; l: line_t; b: beat_t; h: boolean; v: value_t);
var m: msg_t;
begin
  undefine m;
  m.line := l;
  m.beat := b;
  m.hit := h;
  m.value := v;
  Push(c, m);
end;

procedure SendMiss(var c: chan_t; l: line_t);
var m: msg_t;
begin
  undefine m;
  m.line := l;
  m.beat := 0;
  m.hit := false;
  Push(c, m);
end;

function Room(c: chan_t; n: 0..CHAN_DEPTH): boolean;
begin
  return c.count + n <= CHAN_DEPTH;
end;

-- unit predicates

function UnitHasData(l: line_t): boolean;
begin
  return unit_hold[l] = U_NOACK | unit_hold[l] = U_HELD | unit_hold[l] = U_EVICT;
end;

function UnitGranted(l: line_t): boolean;
begin
  return unit_hold[l] = U_FILL1 | unit_hold[l] = U_LANDED | UnitHasData(l);
end;

function WayClaimed(): boolean;
begin
  return exists l: line_t do
    unit_hold[l] = U_REQ | unit_hold[l] = U_FILL1 | unit_hold[l] = U_LANDED | unit_hold[l] = U_NOACK
  endexists;
end;

function VictimBusy(): boolean;
begin
  return exists l: line_t do unit_hold[l] = U_EVICT endexists;
end;

function WbInFlight(l: line_t): boolean;
begin
  return (unit_wb_busy & unit_wb_line = l)
       | (home_wb_open & home_wb_line = l)
       | (exists i: 0..CHAN_DEPTH-1 do i < writeback.count & writeback.slot[i].line = l endexists);
end;

function HitInFlight(l: line_t): boolean;
begin
  return (home_hit_open & home_hit_line = l)
       | (exists i: 0..CHAN_DEPTH-1 do
            i < snoop_rsp.count & snoop_rsp.slot[i].line = l & snoop_rsp.slot[i].hit
          endexists);
end;

function Quiet(): boolean;
begin
  return readown.count = 0 & fill.count = 0 & compack.count = 0 & writeback.count = 0
       & snoop.count = 0 & snoop_rsp.count = 0 & !unit_snp_busy & !unit_wb_busy;
end;

startstate "reset"
begin
  undefine readown;
  undefine fill;
  undefine compack;
  undefine writeback;
  undefine snoop;
  undefine snoop_rsp;
  Flush(readown);
  Flush(fill);
  Flush(compack);
  Flush(writeback);
  Flush(snoop);
  Flush(snoop_rsp);

  unit_ready := true;
  undefine unit_value;
  undefine unit_wb_line;
  undefine unit_wb_value;
  undefine unit_snp_line;
  unit_wb_busy := false;
  unit_snp_busy := false;

  home_link_reset := false;
  home_wb_open := false;
  home_hit_open := false;
  undefine home_wb_line;
  undefine home_wb_value;
  undefine home_hit_line;
  undefine home_hit_value;
  undefine agent_value;
  resets_done := 0;

  for l: line_t do
    unit_hold[l] := U_NONE;
    unit_queue[l] := 0;
    unit_ack_pending[l] := false;
    home_owner[l] := H_HOME;
    home_mem[l] := 0;
    home_unit_req[l] := false;
    home_ack_wait[l] := false;
    home_snoop[l] := HS_IDLE;
    agent_want[l] := false;
    agent_turns[l] := 0;
    expected[l] := 0;
    arrived[l] := 0;
    answered[l] := 0;
  endfor;
end;

-- requests from the fabric

ruleset l: line_t do
  rule "unit accepts a request"
    unit_ready & arrived[l] < UNIT_OPS
  ==>
  begin
    unit_queue[l] := unit_queue[l] + 1;
    arrived[l] := arrived[l] + 1;
  end;
endruleset;

-- activation, victim choice and ReadOwn

ruleset l: line_t do
  rule "unit activates a line"
    unit_ready & unit_hold[l] = U_NONE & unit_queue[l] > 0 & !unit_ack_pending[l]
    & !WayClaimed() & !VictimBusy() & Room(readown, 1)
    & (forall m: line_t do
         unit_hold[m] = U_HELD -> (unit_queue[m] = 0 & !unit_ack_pending[m])
       endforall)
  ==>
  begin
    for m: line_t do
      if unit_hold[m] = U_HELD then
        unit_hold[m] := U_EVICT;
      endif;
    endfor;
    unit_hold[l] := U_REQ;
    SendLine(readown, l);
  end;
endruleset;

-- fills, install and CompAck

rule "unit takes a fill beat"
  unit_ready & fill.count > 0
==>
var l: line_t;
begin
  l := fill.slot[0].line;
  if fill.slot[0].beat = 0 then
    if unit_hold[l] != U_REQ then
      error "fill beat 0 without a ReadOwn";
    endif;
    unit_hold[l] := U_FILL1;
    unit_value[l] := fill.slot[0].value;
  else
    if unit_hold[l] != U_FILL1 then
      error "fill beat 1 without beat 0";
    endif;
    if unit_value[l] != fill.slot[0].value then
      error "fill beats disagree";
    endif;
    unit_hold[l] := U_LANDED;
  endif;
  Pop(fill);
end;

ruleset l: line_t do
  rule "unit installs a landed fill"
    unit_ready & unit_hold[l] = U_LANDED & !VictimBusy()
  ==>
  begin
    unit_hold[l] := U_NOACK;
  end;
endruleset;

ruleset l: line_t do
  rule "unit executes an op"
    unit_ready & (unit_hold[l] = U_NOACK | unit_hold[l] = U_HELD) & unit_queue[l] > 0
    & (unit_hold[l] = U_NOACK -> Room(compack, 1))
  ==>
  begin
    if home_owner[l] != H_UNIT then
      error "unit executes on a line it does not hold";
    endif;
    unit_value[l] := unit_value[l] + 1;
    expected[l] := expected[l] + 1;
    unit_queue[l] := unit_queue[l] - 1;
    answered[l] := answered[l] + 1;
    if unit_hold[l] = U_NOACK then
      unit_hold[l] := U_HELD;
      unit_ack_pending[l] := true;
      SendLine(compack, l);
    endif;
  end;
endruleset;

-- release and write-back

ruleset l: line_t do
  rule "unit releases an idle line"
    unit_ready & unit_hold[l] = U_HELD & unit_queue[l] = 0 & !unit_ack_pending[l]
  ==>
  begin
    unit_hold[l] := U_EVICT;
  end;
endruleset;

ruleset l: line_t do
  rule "unit sends write-back beat 0"
    unit_ready & unit_hold[l] = U_EVICT & !unit_wb_busy & Room(writeback, 1)
  ==>
  begin
    SendBeat(writeback, l, 0, false, unit_value[l]);
    unit_wb_busy := true;
    unit_wb_line := l;
    unit_wb_value := unit_value[l];
    unit_hold[l] := U_NONE;
    undefine unit_value[l];
  end;
endruleset;

rule "unit sends write-back beat 1"
  unit_ready & unit_wb_busy & Room(writeback, 1)
==>
begin
  SendBeat(writeback, unit_wb_line, 1, false, unit_wb_value);
  unit_wb_busy := false;
  undefine unit_wb_line;
  undefine unit_wb_value;
end;

-- snoop sequencer, one snoop at a time

rule "unit takes a snoop"
  unit_ready & !unit_snp_busy & snoop.count > 0
==>
begin
  unit_snp_busy := true;
  unit_snp_line := snoop.slot[0].line;
  Pop(snoop);
end;

rule "unit answers a snoop"
  unit_ready & unit_snp_busy & unit_hold[unit_snp_line] != U_EVICT & Room(snoop_rsp, 2)
==>
var l: line_t;
begin
  l := unit_snp_line;
  switch unit_hold[l]
  case U_NONE, U_REQ:
    SendMiss(snoop_rsp, l);
  case U_HELD:
    if unit_ack_pending[l] then
      error "snoop before the CompAck was accepted";
    endif;
    SendBeat(snoop_rsp, l, 0, true, unit_value[l]);
    SendBeat(snoop_rsp, l, 1, true, unit_value[l]);
    unit_hold[l] := U_NONE;
    undefine unit_value[l];
  else
    error "snoop for a line that is being filled";
  endswitch;
  unit_snp_busy := false;
  undefine unit_snp_line;
end;

-- reset of the unit alone, seen by the home through the ready output

rule "unit reset"
  unit_ready & resets_done < RESETS
==>
begin
  resets_done := resets_done + 1;
  unit_ready := false;
  for l: line_t do
    unit_hold[l] := U_NONE;
    unit_queue[l] := 0;
    unit_ack_pending[l] := false;
    arrived[l] := answered[l];
  endfor;
  undefine unit_value;
  unit_wb_busy := false;
  undefine unit_wb_line;
  undefine unit_wb_value;
  unit_snp_busy := false;
  undefine unit_snp_line;
  Flush(readown);
  Flush(compack);
  Flush(writeback);
  Flush(snoop_rsp);
end;

rule "home resets its side of the link"
  !unit_ready & !home_link_reset
==>
begin
  for l: line_t do
    if home_owner[l] = H_UNIT then
      home_owner[l] := H_HOME;
      expected[l] := home_mem[l];
    endif;
    home_unit_req[l] := false;
    home_ack_wait[l] := false;
    home_snoop[l] := HS_IDLE;
  endfor;
  home_wb_open := false;
  undefine home_wb_line;
  undefine home_wb_value;
  home_hit_open := false;
  undefine home_hit_line;
  undefine home_hit_value;
  Flush(fill);
  Flush(snoop);
  home_link_reset := true;
end;

rule "unit raises ready"
  !unit_ready & home_link_reset
==>
begin
  unit_ready := true;
  home_link_reset := false;
end;

-- home intake, never blocked by another channel

rule "home takes a ReadOwn"
  unit_ready & readown.count > 0
==>
var l: line_t;
begin
  l := readown.slot[0].line;
  if home_unit_req[l] then
    error "second ReadOwn for a line";
  endif;
  home_unit_req[l] := true;
  Pop(readown);
end;

rule "home takes a CompAck"
  unit_ready & compack.count > 0
==>
var l: line_t;
begin
  l := compack.slot[0].line;
  if !home_ack_wait[l] then
    error "unexpected CompAck";
  endif;
  home_ack_wait[l] := false;
  unit_ack_pending[l] := false;
  Pop(compack);
end;

rule "home takes a write-back beat"
  unit_ready & writeback.count > 0
==>
var l: line_t;
begin
  l := writeback.slot[0].line;
  if home_owner[l] != H_UNIT then
    error "write-back for a line the unit does not hold";
  endif;
  if writeback.slot[0].beat = 0 then
    if home_wb_open then
      error "write-back beats interleaved";
    endif;
    home_wb_open := true;
    home_wb_line := l;
    home_wb_value := writeback.slot[0].value;
  else
    if !home_wb_open | home_wb_line != l | home_wb_value != writeback.slot[0].value then
      error "write-back beat 1 does not match beat 0";
    endif;
    if writeback.slot[0].value != expected[l] then
      error "write-back data lost or duplicated an update";
    endif;
    home_mem[l] := writeback.slot[0].value;
    home_owner[l] := H_HOME;
    if home_snoop[l] = HS_MISS then
      home_snoop[l] := HS_IDLE;
    endif;
    home_wb_open := false;
    undefine home_wb_line;
    undefine home_wb_value;
  endif;
  Pop(writeback);
end;

rule "home takes a snoop response beat"
  unit_ready & snoop_rsp.count > 0
==>
var l: line_t;
begin
  l := snoop_rsp.slot[0].line;
  if home_snoop[l] != HS_SENT then
    error "snoop response without a snoop";
  endif;
  if !snoop_rsp.slot[0].hit then
    if home_owner[l] = H_UNIT then
      home_snoop[l] := HS_MISS;
    else
      home_snoop[l] := HS_IDLE;
    endif;
  elsif snoop_rsp.slot[0].beat = 0 then
    if home_owner[l] != H_UNIT then
      error "snoop hit for a line the unit does not hold";
    endif;
    home_hit_open := true;
    home_hit_line := l;
    home_hit_value := snoop_rsp.slot[0].value;
  else
    if !home_hit_open | home_hit_line != l | home_hit_value != snoop_rsp.slot[0].value then
      error "snoop hit beat 1 does not match beat 0";
    endif;
    if snoop_rsp.slot[0].value != expected[l] then
      error "snoop data lost or duplicated an update";
    endif;
    home_mem[l] := snoop_rsp.slot[0].value;
    home_owner[l] := H_HOME;
    home_snoop[l] := HS_IDLE;
    home_hit_open := false;
    undefine home_hit_line;
    undefine home_hit_value;
  endif;
  Pop(snoop_rsp);
end;

-- home decisions

ruleset l: line_t do
  -- a grant waits for the answer to an earlier snoop of the line, which may still be
  -- queued at the unit behind another snoop and would otherwise meet the new fill
  rule "home grants a line to the unit"
    unit_ready & home_owner[l] = H_HOME & home_unit_req[l] & home_snoop[l] = HS_IDLE
    & Room(fill, 2)
  ==>
  begin
    if home_mem[l] != expected[l] then
      error "home grants stale data";
    endif;
    SendBeat(fill, l, 0, false, home_mem[l]);
    SendBeat(fill, l, 1, false, home_mem[l]);
    home_owner[l] := H_UNIT;
    home_unit_req[l] := false;
    home_ack_wait[l] := true;
  end;
endruleset;

ruleset l: line_t do
  rule "home snoops the unit for the agent"
    unit_ready & home_owner[l] = H_UNIT & agent_want[l] & !home_ack_wait[l]
    & home_snoop[l] = HS_IDLE & Room(snoop, 1)
  ==>
  begin
    SendLine(snoop, l);
    home_snoop[l] := HS_SENT;
  end;
endruleset;

-- second agent, served by the home without messages

ruleset l: line_t do
  rule "agent asks for a line"
    !agent_want[l] & home_owner[l] != H_AGENT & agent_turns[l] < AGENT_TURNS
  ==>
  begin
    agent_want[l] := true;
    agent_turns[l] := agent_turns[l] + 1;
  end;
endruleset;

ruleset l: line_t do
  rule "home grants a line to the agent, which adds one"
    home_owner[l] = H_HOME & agent_want[l]
  ==>
  begin
    home_owner[l] := H_AGENT;
    agent_want[l] := false;
    agent_value[l] := home_mem[l] + 1;
    expected[l] := expected[l] + 1;
  end;
endruleset;

ruleset l: line_t do
  rule "agent gives a line back"
    home_owner[l] = H_AGENT
  ==>
  begin
    home_mem[l] := agent_value[l];
    undefine agent_value[l];
    home_owner[l] := H_HOME;
  end;
endruleset;

-- safety

invariant "unit holds data only for lines the home granted it"
  forall l: line_t do UnitGranted(l) -> home_owner[l] = H_UNIT endforall;

invariant "no write-back or snoop data in flight for a line the home took back"
  forall l: line_t do (WbInFlight(l) | HitInFlight(l)) -> home_owner[l] = H_UNIT endforall;

invariant "unit data is current"
  forall l: line_t do UnitHasData(l) -> unit_value[l] = expected[l] endforall;

invariant "agent data is current"
  forall l: line_t do home_owner[l] = H_AGENT -> agent_value[l] = expected[l] endforall;

invariant "home memory is current"
  forall l: line_t do home_owner[l] = H_HOME -> home_mem[l] = expected[l] endforall;

invariant "at most one line holds the way"
  forall l: line_t do forall m: line_t do
    (l != m & UnitGranted(l) & unit_hold[l] != U_EVICT) ->
      !(UnitGranted(m) & unit_hold[m] != U_EVICT)
  endforall endforall;

invariant "one response per request"
  forall l: line_t do answered[l] + unit_queue[l] = arrived[l] endforall;

-- progress

liveness "every request is answered"
  forall l: line_t do unit_queue[l] = 0 endforall;

liveness "every agent request is served"
  forall l: line_t do !agent_want[l] endforall;

liveness "every snoop is answered"
  forall l: line_t do home_snoop[l] = HS_IDLE endforall;

liveness "links go quiet"
  Quiet();

-- reachability of the cases the model exists for

cover "snoop crosses a write-back"
  exists l: line_t do home_snoop[l] = HS_MISS endexists;

cover "snoop waits on an evicting line"
  unit_snp_busy & unit_hold[unit_snp_line] = U_EVICT;

cover "ReadOwn held for a write-back"
  exists l: line_t do home_unit_req[l] & home_owner[l] = H_UNIT endexists;

cover "snoop meets a re-request"
  unit_snp_busy & unit_hold[unit_snp_line] = U_REQ;

cover "CompAck in flight while the line is used"
  exists l: line_t do unit_ack_pending[l] & unit_hold[l] = U_HELD endexists;

cover "home resets the link with lines granted"
  !unit_ready & !home_link_reset & exists l: line_t do home_owner[l] = H_UNIT endexists;
