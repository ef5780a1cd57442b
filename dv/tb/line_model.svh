// new value of the operand bytes after one operation
function automatic bit [127:0] amo_result(fau_op_e opcode, fau_size_e size, bit [127:0] old,
                                          bit [PAYLOAD_W-1:0] payload);
  bit [127:0] mask = size_mask(size);
  bit [127:0] a = payload[127:0] & mask;
  bit [127:0] b = payload[255:128] & mask;
  bit [127:0] m = old & mask;
  bit less_signed;
  bit less_unsigned;

  if (size == SZ_W) begin
    less_signed   = $signed(m[31:0]) < $signed(a[31:0]);
    less_unsigned = m[31:0] < a[31:0];
  end else begin
    less_signed   = $signed(m[63:0]) < $signed(a[63:0]);
    less_unsigned = m[63:0] < a[63:0];
  end

  case (opcode)
    OP_SWAP: return a;
    OP_ADD:  return (m + a) & mask;
    OP_AND:  return m & a;
    OP_OR:   return m | a;
    OP_XOR:  return m ^ a;
    OP_MIN:  return less_signed ? m : a;
    OP_MAX:  return less_signed ? a : m;
    OP_MINU: return less_unsigned ? m : a;
    OP_MAXU: return less_unsigned ? a : m;
    OP_CAS:  return (m == a) ? b : m;
    default: return m;
  endcase
endfunction

typedef enum int {
  LINE_OP,
  LINE_ANSWER,
  LINE_IN,
  LINE_OUT
} line_event_e;

typedef struct {
  line_event_e kind;
  tb_op        op;
  line_data_t  data;
  longint      first;
  longint      last;
} line_event_t;

// dynamic refinement of one line after "Approaches to Stand-alone Verification of
// Multicore Microprocessor Caches", section 4.1.2. A candidate places an operation
// only once its response is known, so out-of-order responses need no search.
// Epoch e starts with fill e and ends with line-out e (write-back or snoop hit).
//
// The fast search drops a candidate once an answered operation with effect is forced
// in it, unless an unanswered operation that leaves those bytes unchanged may still
// come first. Where it finds no serialization, the events since the line last left
// the unit with no operation open are replayed with the exact search, which keeps
// every candidate that an unanswered operation could still extend and branches on
// every move.
class line_model;
  line_t       line;
  tb_op        window            [$];
  line_data_t  out_data          [$];
  longint      out_first         [$];
  longint      out_last          [$];
  line_data_t  fill_data         [$];
  longint      fill_cycle        [$];
  line_cand    cands             [$];
  bit          cand_keys[string];
  tb_config    cfg;
  bit          failed;
  bit          silent;
  string       failure;
  bit          exact;
  bit          replaying;
  line_cand    base_cands        [$];
  int          base_fills;
  int          base_outs;
  line_event_t log               [$];
  int          since_retire;
  static int   peak_candidates;
  static int   replays;

  function new(line_t line, tb_config cfg);
    line_cand c = new();
    this.line = line;
    this.cfg = cfg;
    c.epoch = 0;
    c.data = '0;
    cands.push_back(c);
    cand_keys[c.key()] = 1;
    checkpoint();
  endfunction

  function void fail(string msg);
    if (failed) return;
    failed  = 1;
    failure = msg;
    if (silent) return;
    tb_report::error($sformatf("line %h: %s", line, msg));
    foreach (window[i]) begin
      if (i < 40) begin
        int placed_in = 0;
        foreach (cands[j]) if (cands[j].placed.exists(window[i].id)) placed_in++;
        $display("    %s issued %0d answered %0d status %0d data %h, placed in %0d",
                 window[i].describe(), window[i].issue_cycle,
                 window[i].responded ? window[i].rsp_cycle : -1, window[i].rsp_status,
                 window[i].rsp_data, placed_in);
      end
    end
    $display("    %0d candidates, %0d fills, %0d line-outs", cands.size(), fill_data.size(),
             out_data.size());
    foreach (fill_data[e]) begin
      if (e >= fill_data.size() - 3) begin
        $display("    epoch %0d: fill in %0d %h", e, fill_cycle[e], fill_data[e]);
        if (e < out_data.size())
          $display(
              "    epoch %0d: out in %0d to %0d %h", e, out_first[e], out_last[e], out_data[e]
          );
      end
    end
  endfunction

  // earliest response among operations the candidate has not placed
  function longint first_unplaced_response(line_cand s);
    longint first = -1;
    foreach (window[i]) begin
      if (window[i].responded && !s.placed.exists(
              window[i].id
          ) && (first < 0 || window[i].rsp_cycle < first)) begin
        first = window[i].rsp_cycle;
      end
    end
    return first;
  endfunction

  function longint first_unanswered_issue();
    longint first = -1;
    foreach (window[i]) begin
      if (!window[i].responded && (first < 0 || window[i].issue_cycle < first))
        first = window[i].issue_cycle;
    end
    return first;
  endfunction

  // an unanswered operation can be placed in the candidate only if it was issued before
  // this cycle
  function longint blocked_at(line_cand s);
    longint blocked = s.first_unplaced;
    if (out_data.size() > s.epoch && (blocked < 0 || out_last[s.epoch] < blocked))
      blocked = out_last[s.epoch];
    return blocked;
  endfunction

  // A candidate in which no unanswered operation can be placed goes on only through
  // its moves, which are candidates of their own.
  function bit redundant(line_cand s, longint unanswered);
    longint blocked = blocked_at(s);
    if (s.epoch >= fill_data.size()) return 0;
    return blocked >= 0 && (unanswered < 0 || unanswered >= blocked);
  endfunction

  function bit overlap(tb_op first, tb_op other);
    return first.offset < other.offset + other.nbytes && other.offset < first.offset + first.nbytes;
  endfunction

  // an unanswered operation that may come before the forced one and leave its bytes
  function bit awaited(line_cand s, tb_op forced);
    longint         blocked = blocked_at(s);
    bit     [127:0] original = read_operand(s.data, forced.offset, forced.nbytes);
    foreach (window[i]) begin
      tb_op               o = window[i];
      bit         [127:0] old;
      line_data_t         data;
      if (o.responded || (blocked >= 0 && o.issue_cycle >= blocked) || !overlap(o, forced))
        continue;
      old = read_operand(s.data, o.offset, o.nbytes);
      if (o.is_waitne()) begin
        if (old != (o.flit.payload[127:0] & size_mask(o.flit.hdr.size))) return 1;
        continue;
      end
      data = write_operand(s.data, o.offset, o.nbytes,
                           amo_result(o.opcode(), o.flit.hdr.size, old, o.flit.payload));
      if (read_operand(data, forced.offset, forced.nbytes) == original) return 1;
    end
    return 0;
  endfunction

  // program order within a requester, and real time: an operation issued after another
  // was answered comes after it
  function bit eligible(line_cand s, int index, longint first_unplaced);
    tb_op o = window[index];
    if (first_unplaced >= 0 && first_unplaced < o.issue_cycle) return 0;
    if (o.is_waitne()) return 1;
    for (int j = 0; j < index; j++) begin
      if (window[j].requester == o.requester && !window[j].is_waitne() && !s.placed.exists(
              window[j].id
          )) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function line_cand place(line_cand s, tb_op o, line_data_t data);
    line_cand c = s.copy();
    c.data = data;
    c.placed[o.id] = 1;
    if (out_data.size() > s.epoch && o.rsp_cycle > out_first[s.epoch]) c.late++;
    if (o.rsp_cycle == s.first_unplaced) c.first_unplaced = first_unplaced_response(c);
    return c;
  endfunction

  function line_cand advance(line_cand s);
    line_cand c = s.copy();
    c.epoch++;
    c.late = 0;
    c.data = (fill_data.size() > c.epoch) ? fill_data[c.epoch] : '0;
    return c;
  endfunction

  // Placing window[index] next, or null. An operation that leaves the line unchanged
  // can be moved to the earliest place where it fits without changing any other value,
  // so a candidate in which it fits is replaced by its successor (no_effect).
  function line_cand move_of(line_cand s, int index, output bit forced, output bit no_effect);
    tb_op               o = window[index];
    bit                 closed_epoch = out_data.size() > s.epoch;
    bit         [127:0] old;
    bit         [127:0] value;
    line_data_t         data;

    forced = 0;
    no_effect = 0;
    if (s.epoch >= fill_data.size() || !o.responded || s.placed.exists(o.id)) return null;
    if (closed_epoch && o.issue_cycle >= out_last[s.epoch]) return null;

    // An operation answered after the line left may still have executed before it.
    // Only a few such operations are allowed per line-out, because an operation whose
    // value matches on both sides of the line-out would otherwise double the candidates.
    if (closed_epoch && o.rsp_cycle > out_first[s.epoch] && s.late >= int'(cfg.max_late))
      return null;
    if (!eligible(s, index, s.first_unplaced)) return null;

    old = read_operand(s.data, o.offset, o.nbytes);
    if (o.is_waitne()) begin
      if (old != o.rsp_data || old == (o.flit.payload[127:0] & size_mask(o.flit.hdr.size)))
        return null;
      forced = 1;
      no_effect = 1;
      return place(s, o, s.data);
    end
    value = amo_result(o.opcode(), o.flit.hdr.size, old, o.flit.payload);
    data  = write_operand(s.data, o.offset, o.nbytes, value);
    if (o.flit.hdr.nr) return place(s, o, data);
    if (old != o.rsp_data) return null;
    forced = 1;
    no_effect = data == s.data;
    return place(s, o, data);
  endfunction

  // The successors to explore and whether the candidate stays. Forced moves on disjoint
  // bytes commute, so the fast search branches only on the first one and those that
  // conflict with it.
  function void moves(line_cand s, longint unanswered, ref line_cand next[$], output bit keep);
    line_cand forced            [$];
    tb_op     forced_by         [$];
    line_cand optional          [$];
    bit       line_out_move = 0;
    bit       waiting           [$];

    keep = 0;
    if (s.epoch >= fill_data.size()) begin
      keep = 1;
      return;
    end
    foreach (window[i]) begin
      bit       is_forced;
      bit       no_effect;
      line_cand c = move_of(s, i, is_forced, no_effect);
      if (c == null) continue;
      if (no_effect) begin
        next.push_back(c);
        return;
      end
      if (is_forced) begin
        forced.push_back(c);
        forced_by.push_back(window[i]);
      end else begin
        optional.push_back(c);
      end
    end

    if (can_leave(s)) begin
      line_out_move = 1;
      next.push_back(advance(s));
    end
    foreach (optional[i]) next.push_back(optional[i]);

    if (exact) begin
      foreach (forced[i]) next.push_back(forced[i]);
      keep = !redundant(s, unanswered);
      return;
    end

    // A forced move that no unanswered operation can precede, on bytes apart from those
    // that one may precede, is taken with the forced moves that conflict with it only.
    foreach (forced_by[i]) waiting.push_back(awaited(s, forced_by[i]));
    foreach (forced_by[i]) begin
      bit alone = !waiting[i];
      foreach (forced_by[j]) if (waiting[j] && overlap(forced_by[i], forced_by[j])) alone = 0;
      if (alone) begin
        foreach (forced[j])
        if (j == i || overlap(forced_by[i], forced_by[j])) next.push_back(forced[j]);
        keep = line_out_move && !redundant(s, unanswered);
        return;
      end
    end
    foreach (forced[i]) begin
      if (i == 0 || overlap(forced_by[0], forced_by[i])) next.push_back(forced[i]);
    end
    if (redundant(s, unanswered)) return;
    keep = forced.size() == 0 || line_out_move;
    foreach (waiting[i]) if (waiting[i]) keep = 1;
    s.awaiting = forced_by;
  endfunction

  // the fast search keeps a candidate with forced moves only while it waits for an
  // operation that may come first, as in moves
  function bit still_awaited(line_cand s, tb_op o, bit forced);
    tb_op ops     [$] = s.awaiting;
    bit   waiting [$];
    bit   any = 0;
    if (forced) ops.push_back(o);
    s.awaiting = ops;
    if (ops.size() == 0 || can_leave(s)) return 1;
    foreach (ops[i]) begin
      waiting.push_back(awaited(s, ops[i]));
      if (waiting[i]) any = 1;
    end
    if (forced && !waiting[ops.size()-1]) begin
      bit alone = 1;
      foreach (ops[i]) if (waiting[i] && overlap(ops[i], o)) alone = 0;
      if (alone) return 0;
    end
    return any;
  endfunction

  // the line-out of the epoch can come next
  function bit can_leave(line_cand s);
    if (out_data.size() <= s.epoch || s.data != out_data[s.epoch]) return 0;
    foreach (window[i]) begin
      if (window[i].responded && window[i].rsp_cycle < out_first[s.epoch] && !s.placed.exists(
              window[i].id
          )) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function bit quiet();
    foreach (window[i]) if (!window[i].responded) return 0;
    return 1;
  endfunction

  // expand the candidates in work until each one is kept or dropped
  function bit explore(ref line_cand work[$], ref line_cand kept[$], input longint unanswered);
    int steps = 0;
    while (work.size() > 0) begin
      line_cand s = work.pop_front();
      line_cand next                 [$];
      bit       keep;

      steps++;
      if (steps > cfg.max_steps) begin
        fail($sformatf("candidate search exceeded %0d steps", cfg.max_steps));
        return 0;
      end
      moves(s, unanswered, next, keep);
      if (keep) kept.push_back(s);
      foreach (next[i]) begin
        string k = next[i].key();
        if (!cand_keys.exists(k)) begin
          cand_keys[k] = 1;
          work.push_back(next[i]);
        end
      end
    end
    return 1;
  endfunction

  // every candidate again, after a fill or a line-out
  function void refine();
    line_cand work[$];
    line_cand kept[$];
    if (failed) return;
    cand_keys.delete();
    foreach (cands[i]) begin
      string k = cands[i].key();
      if (!cand_keys.exists(k)) begin
        cand_keys[k] = 1;
        work.push_back(cands[i]);
      end
    end
    if (!explore(work, kept, first_unanswered_issue())) return;
    settle(kept);
  endfunction

  // Only the new answer can extend a kept candidate, because every other move of it
  // was explored when it was made.
  function void refine_answer(tb_op o);
    line_cand work                                  [$];
    line_cand kept                                  [$];
    longint   unanswered = first_unanswered_issue();
    int       index = -1;

    if (failed) return;
    foreach (window[i]) if (window[i] == o) index = i;
    foreach (cands[i]) begin
      line_cand s = cands[i];
      line_cand c = null;
      bit       forced = 0;
      bit       no_effect = 0;
      if (index >= 0) begin
        if (s.first_unplaced < 0) s.first_unplaced = o.rsp_cycle;
        c = move_of(s, index, forced, no_effect);
      end
      if (c != null && !cand_keys.exists(c.key())) begin
        cand_keys[c.key()] = 1;
        work.push_back(c);
      end
      if (no_effect || redundant(s, unanswered)) continue;
      if (!exact && !still_awaited(s, o, forced)) continue;
      kept.push_back(s);
    end
    if (!explore(work, kept, unanswered)) return;
    settle(kept);
  endfunction

  function void settle(line_cand kept[$]);
    // once nothing is in flight, every observation must be explained
    if (quiet()) begin
      line_cand complete[$];
      foreach (kept[i]) begin
        bit all_placed = kept[i].epoch == out_data.size();
        foreach (window[j]) if (!kept[i].placed.exists(window[j].id)) all_placed = 0;
        if (all_placed) complete.push_back(kept[i]);
      end
      kept = complete;
    end

    cands = kept;
    if (cands.size() > peak_candidates) peak_candidates = cands.size();
    if (cands.size() == 0) begin
      if (!exact && !replaying) replay();
      else fail("no serialization explains the responses and line data");
      return;
    end
    if (cands.size() > cfg.max_candidates) begin
      fail($sformatf("%0d candidates exceed the limit of %0d", cands.size(), cfg.max_candidates));
      return;
    end
    if (++since_retire >= 16 || quiet()) retire();
    if (window.size() > int'(cfg.max_window))
      fail($sformatf("more than %0d operations unexplained", cfg.max_window));
  endfunction

  // drop operations that every candidate has placed
  function void retire();
    tb_op kept[$];
    since_retire = 0;
    foreach (window[i]) begin
      bit everywhere = window[i].responded;
      foreach (cands[j]) if (!cands[j].placed.exists(window[i].id)) everywhere = 0;
      if (everywhere) begin
        foreach (cands[j]) cands[j].placed.delete(window[i].id);
      end else begin
        kept.push_back(window[i]);
      end
    end
    window = kept;
    cand_keys.delete();
    foreach (cands[i]) begin
      cands[i].key_text = "";
      cand_keys[cands[i].key()] = 1;
    end
    if (window.size() == 0 && !replaying && settled()) checkpoint();
  endfunction

  // Between a line-out and the next fill with no operation open, every search holds
  // the same single candidate, so a replay can start there.
  function bit settled();
    foreach (cands[i]) begin
      if (cands[i].epoch != out_data.size() || cands[i].epoch < fill_data.size()) return 0;
    end
    return 1;
  endfunction

  // the state that a replay starts from
  function void checkpoint();
    base_cands.delete();
    foreach (cands[i]) base_cands.push_back(cands[i].copy());
    base_fills = fill_data.size();
    base_outs  = out_data.size();
    log.delete();
    exact = 0;
  endfunction

  // the events since the checkpoint again, with the exact search
  function void replay();
    line_event_t events[$] = log;
    replays++;
    replaying = 1;
    exact = 1;
    foreach (events[i]) if (events[i].kind == LINE_OP) events[i].op.responded = 0;
    window.delete();
    while (fill_data.size() > base_fills) begin
      void'(fill_data.pop_back());
      void'(fill_cycle.pop_back());
    end
    while (out_data.size() > base_outs) begin
      void'(out_data.pop_back());
      void'(out_first.pop_back());
      void'(out_last.pop_back());
    end
    cands.delete();
    cand_keys.delete();
    foreach (base_cands[i]) begin
      cands.push_back(base_cands[i].copy());
      cand_keys[cands[i].key()] = 1;
    end
    foreach (events[i]) begin
      case (events[i].kind)
        LINE_OP: window.push_back(events[i].op);
        LINE_ANSWER: begin
          events[i].op.responded = 1;
          answered(events[i].op);
        end
        LINE_IN: begin
          fill_data.push_back(events[i].data);
          fill_cycle.push_back(events[i].first);
          filled();
        end
        default: begin
          out_data.push_back(events[i].data);
          out_first.push_back(events[i].first);
          out_last.push_back(events[i].last);
          refine();
        end
      endcase
    end
    replaying = 0;
  endfunction

  // the candidate that has placed the most, for stimulus only
  function line_cand latest();
    line_cand best = null;
    foreach (cands[i]) begin
      if (best == null || cands[i].epoch > best.epoch
          || (cands[i].epoch == best.epoch && cands[i].placed.num() > best.placed.num()))
        best = cands[i];
    end
    return best;
  endfunction

  function void record(line_event_e kind, tb_op o, line_data_t data, longint first, longint last);
    line_event_t e;
    e.kind = kind;
    e.op = o;
    e.data = data;
    e.first = first;
    e.last = last;
    log.push_back(e);
  endfunction

  function void add_op(tb_op o);
    record(LINE_OP, o, '0, 0, 0);
    window.push_back(o);
  endfunction

  function void response(tb_op o);
    record(LINE_ANSWER, o, '0, 0, 0);
    answered(o);
  endfunction

  function void answered(tb_op o);
    if (o.is_waitne() && o.rsp_status != ST_OK) begin
      tb_op kept[$];
      foreach (window[i]) if (window[i] != o) kept.push_back(window[i]);
      window = kept;
    end
    refine_answer(o);
  endfunction

  function void line_in(line_data_t data);
    record(LINE_IN, null, data, tb_report::cycle, 0);
    fill_data.push_back(data);
    fill_cycle.push_back(tb_report::cycle);
    filled();
  endfunction

  function void filled();
    foreach (cands[i]) begin
      if (cands[i].epoch == fill_data.size() - 1) begin
        cands[i].data = fill_data[fill_data.size()-1];
        cands[i].key_text = "";
      end
    end
    refine();
  endfunction

  function void line_out(line_data_t data, longint first, longint last);
    record(LINE_OUT, null, data, first, last);
    out_data.push_back(data);
    out_first.push_back(first);
    out_last.push_back(last);
    refine();
  endfunction

  function bit final_check();
    refine();
    if (failed) return 0;
    if (!quiet()) begin
      fail("operations still unanswered at the end");
      return 0;
    end
    if (fill_data.size() != out_data.size()) begin
      fail("line still held by the unit at the end");
      return 0;
    end
    return 1;
  endfunction
endclass
