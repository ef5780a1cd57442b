typedef enum int {
  AGENT_INVALID,
  AGENT_SHARED,
  AGENT_OWNED
} agent_state_e;

class home_agent;
  int                     id;
  home_config             cfg;
  bit                     active;
  bit                     in_reset;
  int                     remaining;
  line_t                  pool[$];

  agent_state_e           state[line_t];
  line_data_t             data[line_t];
  bit                     dirty[line_t];

  home_request            by_trk[int];
  home_request            by_line[line_t];
  int                     acks_open[line_t];
  int                     next_trk;

  home_request            req_q[$];
  home_ack_msg            ack_q[$];
  home_wb_msg             wb_q[$];
  home_snp_answer         snoops[$];
  home_snp_answer         rsp_q[$];

  bit                     fill_open;
  int                     fill_trk;
  bit             [255:0] fill_low;

  // script controls
  bit                     hold_snoops;
  bit                     hold_acks;
  bit                     hold_wbs;
  int                     keep_choice = -1;
  bit                     evict_on_snoop[line_t];

  line_t                  changed[$];
  home_snp_t              seen_snoops[$];
  longint                 seen_cycles[$];
  home_request            completed[$];
  longint                 writes_made;
  longint                 evictions;

  function new(int id, home_config cfg);
    this.id  = id;
    this.cfg = cfg;
  endfunction

  function agent_state_e state_of(line_t line);
    return state.exists(line) ? state[line] : AGENT_INVALID;
  endfunction

  function int held_count();
    return state.num() + by_line.num();
  endfunction

  function bit busy();
    return by_trk.num() > 0 || req_q.size() > 0 || ack_q.size() > 0 || wb_q.size() > 0
        || snoops.size() > 0 || rsp_q.size() > 0;
  endfunction

  function bit can_request(line_t line, home_op_e op);
    agent_state_e s = state_of(line);
    if (in_reset || by_line.exists(line) || by_trk.num() >= 64) return 0;
    if (acks_open.exists(line) && acks_open[line] > 0) return 0;
    if (op == HOME_OP_READ_SHARED) return s == AGENT_INVALID;
    return s != AGENT_OWNED;
  endfunction

  function int alloc_trk();
    repeat (64) begin
      int trk = next_trk;
      next_trk = (next_trk + 1) % 64;
      if (!by_trk.exists(trk)) return trk;
    end
    return -1;
  endfunction

  function home_request request(line_t line, home_op_e op);
    home_request r;
    if (!can_request(line, op)) begin
      home_report::error($sformatf("agent %0d may not request line %h now (state %s)", id, line,
                                   state_of(line).name()));
      return null;
    end
    r = new();
    r.agent = id;
    r.trk = alloc_trk();
    r.op = op;
    r.line = line;
    r.queued_cycle = home_report::cycle;
    by_trk[r.trk] = r;
    by_line[line] = r;
    req_q.push_back(r);
    return r;
  endfunction

  function void write(line_t line);
    if (state_of(line) != AGENT_OWNED) begin
      home_report::error($sformatf("agent %0d may not write line %h", id, line));
      return;
    end
    data[line][64*$urandom_range(7)+:64] = {$urandom(), $urandom()};
    dirty[line] = 1;
    writes_made++;
  endfunction

  function void drop(line_t line);
    changed.push_back(line);
    state.delete(line);
    data.delete(line);
    dirty.delete(line);
  endfunction

  // an owned line leaves by write-back, a shared one silently
  function home_wb_msg evict(line_t line, bit hold = 0);
    home_wb_msg wb;
    agent_state_e s = state_of(line);
    if (s == AGENT_SHARED) drop(line);
    if (s != AGENT_OWNED) return null;
    wb = new();
    wb.agent = id;
    wb.line = line;
    wb.dirty = dirty[line] || cfg.always_dirty;
    wb.data = data[line];
    wb.due = home_report::cycle + longint'($urandom_range(cfg.wb_delay_max));
    wb.held = hold || hold_wbs;
    wb_q.push_back(wb);
    drop(line);
    evictions++;
    return wb;
  endfunction

  function void take_fill(home_fill_t fill);
    home_request r;
    line_t line;
    home_ack_msg ack;
    if (fill.beat == 1'b0) begin
      fill_open = 1;
      fill_trk = int'(fill.trk);
      fill_low = fill.data;
      return;
    end
    if (!fill_open || fill_trk != int'(fill.trk) || !by_trk.exists(int'(fill.trk))) begin
      fill_open = 0;
      return;
    end
    fill_open = 0;
    r = by_trk[int'(fill.trk)];
    line = r.line;
    state[line] = fill.grant == HOME_GRANT_OWNED ? AGENT_OWNED : AGENT_SHARED;
    changed.push_back(line);
    data[line] = {fill.data, fill_low};
    dirty[line] = 0;
    by_trk.delete(r.trk);
    by_line.delete(line);
    r.installed = 1;
    completed.push_back(r);

    ack = new();
    ack.agent = id;
    ack.line = line;
    ack.due = home_report::cycle + longint'($urandom_range(cfg.ack_delay_max));
    ack.held = hold_acks;
    ack_q.push_back(ack);
    if (acks_open.exists(line)) acks_open[line]++;
    else acks_open[line] = 1;
  endfunction

  function void ack_taken(line_t line);
    if (acks_open.exists(line) && acks_open[line] > 1) acks_open[line]--;
    else acks_open.delete(line);
  endfunction

  function void take_snoop(home_snp_t snp);
    home_snp_answer answer = new();
    seen_snoops.push_back(snp);
    seen_cycles.push_back(home_report::cycle);
    answer.agent = id;
    answer.id = int'(snp.id);
    answer.line = snp.line;
    answer.kind = snp.kind;
    answer.due = home_report::cycle + longint'($urandom_range(cfg.snoop_delay_max));
    answer.held = hold_snoops;
    snoops.push_back(answer);
  endfunction

  function bit keep_on_share();
    if (keep_choice >= 0) return keep_choice[0];
    return $urandom_range(99) < cfg.keep_pct;
  endfunction

  // the answer reflects the state at the moment it is decided
  function void answer(home_snp_answer a);
    agent_state_e s = state_of(a.line);
    if (s == AGENT_OWNED && ((evict_on_snoop.exists(a.line) && evict_on_snoop[a.line])
                             || $urandom_range(99) < cfg.crossing_pct)) begin
      void'(evict(a.line));
      evict_on_snoop.delete(a.line);
      s = AGENT_INVALID;
    end
    a.hit = 0;
    a.kept = 0;
    a.data = '0;
    case (s)
      AGENT_OWNED: begin
        a.hit = 1;
        a.data = data[a.line];
        if (a.kind == HOME_SNP_SHARE && keep_on_share()) begin
          a.kept = 1;
          state[a.line] = AGENT_SHARED;
          changed.push_back(a.line);
          dirty[a.line] = 0;
        end else begin
          drop(a.line);
        end
      end
      AGENT_SHARED: begin
        if (a.kind == HOME_SNP_INVALIDATE || !keep_on_share()) drop(a.line);
      end
      default: ;
    endcase
    a.answered = 1;
    rsp_q.push_back(a);
  endfunction

  function void answer_due();
    for (int i = 0; i < snoops.size(); i++) begin
      if (!snoops[i].held && snoops[i].due <= home_report::cycle) begin
        answer(snoops[i]);
        snoops.delete(i);
        i--;
      end
    end
  endfunction

  function line_t pick_held(bit owned_only);
    line_t choices[$];
    foreach (state[line])
      if (!by_line.exists(line) && (!owned_only || state[line] == AGENT_OWNED))
        choices.push_back(line);
    if (choices.size() == 0) return '1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function void random_step();
    line_t line;
    if (remaining > 0 && pool.size() > 0 && by_trk.num() < int'(cfg.max_outstanding)
        && $urandom_range(99) < cfg.req_pct) begin
      home_op_e op;
      line = pool[$urandom_range(pool.size()-1)];
      op = $urandom_range(99) < cfg.read_own_pct ? HOME_OP_READ_OWN : HOME_OP_READ_SHARED;
      if (state_of(line) == AGENT_SHARED) op = HOME_OP_READ_OWN;
      if (can_request(line, op)) begin
        if (held_count() >= int'(cfg.cache_lines)) begin
          line_t victim = pick_held(0);
          if (victim != '1) void'(evict(victim));
        end
        void'(request(line, op));
        remaining--;
      end
    end
    if ($urandom_range(99) < cfg.write_pct) begin
      line = pick_held(1);
      if (line != '1) write(line);
    end
    if ($urandom_range(999) < cfg.evict_pct * 10) begin
      line = pick_held(0);
      if (line != '1) void'(evict(line));
    end
  endfunction

  function void step();
    if (in_reset) return;
    answer_due();
    if (active) random_step();
  endfunction

  // every held line is given up, owned ones by write-back
  function void give_up_all();
    line_t lines[$];
    foreach (state[line]) if (!by_line.exists(line)) lines.push_back(line);
    foreach (lines[i]) void'(evict(lines[i]));
  endfunction

  function void release_all();
    hold_snoops = 0;
    hold_acks = 0;
    hold_wbs = 0;
    foreach (snoops[i]) snoops[i].held = 0;
    foreach (ack_q[i]) ack_q[i].held = 0;
    foreach (wb_q[i]) wb_q[i].held = 0;
  endfunction

  function void reset();
    foreach (by_trk[trk]) by_trk[trk].dropped = 1;
    foreach (state[line]) changed.push_back(line);
    state.delete();
    data.delete();
    dirty.delete();
    by_trk.delete();
    by_line.delete();
    acks_open.delete();
    req_q.delete();
    ack_q.delete();
    wb_q.delete();
    snoops.delete();
    rsp_q.delete();
    evict_on_snoop.delete();
    fill_open = 0;
  endfunction
endclass
