typedef enum int {
  ROLE_READER,
  ROLE_WRITER,
  ROLE_DRAIN
} plug_role_e;

typedef enum int {
  HOLD_INVALID,
  HOLD_SHARED,
  HOLD_OWNED
} plug_hold_e;

// one caching agent beside the FAU, with a small cache of whole lines
class plug_agent;
  int             id;
  plug_role_e     role;
  line_t          lines         [$];
  int unsigned    request_pct;
  int unsigned    own_pct       = 60;
  int unsigned    writeback_pct = 4;
  int unsigned    drop_pct      = 4;
  int unsigned    kept_pct      = 50;
  int unsigned    early_wb_pct  = 20;
  int unsigned    max_pending   = 4;
  bit             enabled;

  plug_hold_e     hold          [line_t];
  line_data_t     data          [line_t];
  bit             pending       [line_t];
  longint         pending_since [line_t];
  bit             ack_owed      [line_t];
  bit             wb_owed       [line_t];
  line_t          trk_line      [int];
  bit             trk_own       [int];
  bit     [255:0] fill_beat0    [int];
  line_t          force_lines   [$];

  longint         requests;
  longint         fills;
  longint         snoops;
  longint         snoop_hits;
  longint         writebacks;

  function new(int id, plug_role_e role, int unsigned request_pct);
    this.id = id;
    this.role = role;
    this.request_pct = request_pct;
  endfunction

  function plug_hold_e state(line_t line);
    return hold.exists(line) ? hold[line] : HOLD_INVALID;
  endfunction

  function bit busy();
    return pending.num() > 0 || ack_owed.num() > 0 || wb_owed.num() > 0 || force_lines.size() > 0;
  endfunction

  function int free_tracker();
    for (int t = 0; t < (1 << HOME_TRK_W); t++) if (!trk_line.exists(t)) return t;
    return -1;
  endfunction

  // nothing the request would grant is held, and no CompAck or write-back of the line is owed
  function bit may_request(line_t line);
    return state(line) == HOLD_INVALID && !pending.exists(line) && !ack_owed.exists(line) &&
        !wb_owed.exists(line);
  endfunction

  function home_req_t request(line_t line, bit own);
    home_req_t r;
    int trk = free_tracker();
    r.agent = HOME_AGENT_W'(id);
    r.trk = HOME_TRK_W'(trk);
    r.op = own ? HOME_OP_READ_OWN : HOME_OP_READ_SHARED;
    r.line = line;
    trk_line[trk] = line;
    trk_own[trk] = own;
    pending[line] = 1;
    pending_since[line] = tb_report::cycle;
    requests++;
    return r;
  endfunction

  // the next request of this cycle, if any
  function bit next_request(output home_req_t r);
    line_t line;
    if (pending.num() >= int'(max_pending) || free_tracker() < 0) return 0;
    if (role == ROLE_DRAIN) begin
      while (force_lines.size() > 0) begin
        line = force_lines.pop_front();
        if (may_request(line)) begin
          r = request(line, 0);
          return 1;
        end
      end
      return 0;
    end
    if (!enabled || lines.size() == 0 || $urandom_range(99) >= request_pct) return 0;
    line = lines[$urandom_range(lines.size()-1)];
    if (!may_request(line)) return 0;
    r = request(line, role == ROLE_WRITER && $urandom_range(99) < own_pct);
    return 1;
  endfunction

  // both beats are in: keep the line and owe the CompAck
  function bit fill_beat(home_fill_t f, output home_ack_t ack);
    int trk = int'(f.trk);
    line_t line;
    if (!trk_line.exists(trk)) begin
      tb_report::error($sformatf("agent %0d: fill for tracker %0d without a request", id, trk));
      return 0;
    end
    if (!f.beat) begin
      fill_beat0[trk] = f.data;
      return 0;
    end
    if (!fill_beat0.exists(trk)) begin
      tb_report::error($sformatf("agent %0d: fill beat 1 of tracker %0d without beat 0", id, trk));
      return 0;
    end
    line = trk_line[trk];
    if ((f.grant == HOME_GRANT_OWNED) != trk_own[trk])
      tb_report::error($sformatf("agent %0d: line %h granted %0d for op %0d", id, line, f.grant,
                                 trk_own[trk]));
    data[line] = {f.data, fill_beat0[trk]};
    fill_beat0.delete(trk);
    trk_line.delete(trk);
    trk_own.delete(trk);
    pending.delete(line);
    pending_since.delete(line);
    fills++;
    if (f.grant == HOME_GRANT_OWNED) begin
      // every owned line is changed, so each write-back is dirty
      line_data_t d = data[line];
      int word = $urandom_range(7);
      d[word*64+:64] = d[word*64+:64] ^ (rand64() | 64'd1);
      data[line] = d;
      hold[line] = HOLD_OWNED;
    end else begin
      hold[line] = HOLD_SHARED;
    end
    ack_owed[line] = 1;
    ack.agent = HOME_AGENT_W'(id);
    ack.line = line;
    return 1;
  endfunction

  function void ack_taken(line_t line);
    ack_owed.delete(line);
    if (role == ROLE_DRAIN) hold.delete(line);
  endfunction

  // the answer to a snoop, one or two beats
  function void snoop(home_snp_t s, ref home_snprsp_t beats[$]);
    home_snprsp_t r;
    plug_hold_e now = state(s.line);
    snoops++;
    r.agent = HOME_AGENT_W'(id);
    r.id = s.id;
    r.kept = 1'b0;
    r.beat = 1'b0;
    r.hit = 1'b0;
    r.data = '0;
    if (now == HOLD_OWNED && !wb_owed.exists(s.line)) begin
      snoop_hits++;
      r.hit = 1'b1;
      if (s.kind == HOME_SNP_SHARE && $urandom_range(99) < kept_pct) begin
        r.kept = 1'b1;
        hold[s.line] = HOLD_SHARED;
      end else begin
        hold.delete(s.line);
      end
      r.data = data[s.line][255:0];
      beats.push_back(r);
      r.beat = 1'b1;
      r.data = data[s.line][511:256];
      beats.push_back(r);
      return;
    end
    if (now == HOLD_SHARED && s.kind == HOME_SNP_INVALIDATE) hold.delete(s.line);
    beats.push_back(r);
  endfunction

  // a write-back decided this cycle, if any
  function bit next_writeback(bit all, ref home_wb_t beats[$], input bit has_early = 0,
                              input line_t early = '0);
    line_t line;
    home_wb_t w;
    if (lines.size() == 0) return 0;
    if (has_early) begin
      line = early;
      if (state(line) != HOLD_OWNED || wb_owed.exists(line)) return 0;
    end else if (all) begin
      bit found = 0;
      foreach (hold[l]) begin
        if (hold[l] == HOLD_OWNED && !wb_owed.exists(l)) begin
          line = l;
          found = 1;
          break;
        end
      end
      if (!found) return 0;
    end else begin
      if ($urandom_range(99) >= writeback_pct) return 0;
      line = lines[$urandom_range(lines.size()-1)];
      if (state(line) != HOLD_OWNED || wb_owed.exists(line)) return 0;
    end
    wb_owed[line] = 1;
    writebacks++;
    w.agent = HOME_AGENT_W'(id);
    w.line = line;
    w.dirty = 1'b1;
    w.beat = 1'b0;
    w.data = data[line][255:0];
    beats.push_back(w);
    w.beat = 1'b1;
    w.data = data[line][511:256];
    beats.push_back(w);
    return 1;
  endfunction

  function void wb_taken(line_t line);
    wb_owed.delete(line);
    hold.delete(line);
  endfunction

  // SHARED copies leave without a message
  function void drop_silently();
    line_t line;
    if (lines.size() == 0 || $urandom_range(99) >= drop_pct) return;
    line = lines[$urandom_range(lines.size()-1)];
    if (state(line) == HOLD_SHARED && !ack_owed.exists(line)) hold.delete(line);
  endfunction

  function bit watchdog(int unsigned limit);
    foreach (pending_since[l]) begin
      if (tb_report::cycle - pending_since[l] >= longint'(limit)) begin
        tb_report::error($sformatf("agent %0d: request for line %h unanswered after %0d cycles",
                                   id, l, limit));
        return 1;
      end
    end
    return 0;
  endfunction
endclass
