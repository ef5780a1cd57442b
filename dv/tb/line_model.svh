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

// dynamic refinement of one line after "Approaches to Stand-alone Verification of
// Multicore Microprocessor Caches", section 4.1.2. A candidate places an operation
// only once its response is known, so out-of-order responses need no search.
// Epoch e starts with fill e and ends with line-out e (write-back or snoop hit).
class line_model;
  line_t      line;
  tb_op       window          [$];
  line_data_t out_data        [$];
  longint     out_first       [$];
  longint     out_last        [$];
  line_data_t fill_data       [$];
  longint     fill_cycle      [$];
  line_cand   cands           [$];
  tb_config   cfg;
  bit         failed;
  static int  peak_candidates;

  function new(line_t line, tb_config cfg);
    line_cand c = new();
    this.line = line;
    this.cfg = cfg;
    c.epoch = 0;
    c.data = '0;
    cands.push_back(c);
  endfunction

  function void fail(string msg);
    if (failed) return;
    failed = 1;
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

  // a candidate without forced moves that holds an answered operation which no
  // unanswered one can precede can only go on through its optional moves. Those are
  // explored as candidates of their own, so this one is dropped.
  function bit redundant(line_cand s);
    longint blocked = first_unplaced_response(s);
    longint unanswered = first_unanswered_issue();
    if (s.epoch >= fill_data.size()) return 0;
    if (out_data.size() > s.epoch && (blocked < 0 || out_last[s.epoch] < blocked))
      blocked = out_last[s.epoch];
    return blocked >= 0 && (unanswered < 0 || unanswered >= blocked);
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
    return c;
  endfunction

  function line_cand advance(line_cand s);
    line_cand c = s.copy();
    c.epoch++;
    c.late = 0;
    c.data = (fill_data.size() > c.epoch) ? fill_data[c.epoch] : '0;
    return c;
  endfunction

  function void moves(line_cand s, ref line_cand forced[$], ref tb_op forced_by[$],
                      ref line_cand optional[$], output bit line_out_move);
    bit     closed_epoch;
    bit     obligations_met;
    longint first_unplaced;

    line_out_move = 0;
    if (s.epoch >= fill_data.size()) return;
    closed_epoch   = out_data.size() > s.epoch;
    first_unplaced = first_unplaced_response(s);

    foreach (window[i]) begin
      tb_op         o = window[i];
      bit   [127:0] old;
      bit   [127:0] value;

      if (!o.responded || s.placed.exists(o.id)) continue;
      if (closed_epoch && o.issue_cycle >= out_last[s.epoch]) continue;

      // An operation answered after the line left may still have executed before it.
      // Only a few such operations are allowed per line-out, because an operation whose
      // value matches on both sides of the line-out would otherwise double the candidates.
      if (closed_epoch && o.rsp_cycle > out_first[s.epoch] && s.late >= int'(cfg.max_late))
        continue;
      if (!eligible(s, i, first_unplaced)) continue;

      old = read_operand(s.data, o.offset, o.nbytes);
      if (o.is_waitne()) begin
        if (old == o.rsp_data && old != (o.flit.payload[127:0] & size_mask(o.flit.hdr.size))) begin
          forced.push_back(place(s, o, s.data));
          forced_by.push_back(o);
        end
      end else begin
        value = amo_result(o.opcode(), o.flit.hdr.size, old, o.flit.payload);
        if (o.flit.hdr.nr) begin
          optional.push_back(place(s, o, write_operand(s.data, o.offset, o.nbytes, value)));
        end else if (old == o.rsp_data) begin
          forced.push_back(place(s, o, write_operand(s.data, o.offset, o.nbytes, value)));
          forced_by.push_back(o);
        end
      end
    end

    if (closed_epoch && s.data == out_data[s.epoch]) begin
      obligations_met = 1;
      foreach (window[i]) begin
        if (window[i].responded && window[i].rsp_cycle < out_first[s.epoch] && !s.placed.exists(
                window[i].id
            )) begin
          obligations_met = 0;
        end
      end
      if (obligations_met) begin
        forced.push_back(advance(s));
        forced_by.push_back(null);
        line_out_move = 1;
      end
    end
  endfunction

  // Forced moves on disjoint bytes commute and stay forced after each other, so only
  // the first one and those that conflict with it are branched on.
  function bit conflict(tb_op first, tb_op other);
    if (first == null || other == null) return 1;
    return first.offset < other.offset + other.nbytes && other.offset < first.offset + first.nbytes;
  endfunction

  function bit quiet();
    foreach (window[i]) if (!window[i].responded) return 0;
    return 1;
  endfunction

  // expand every candidate until it has no forced move left
  function void refine();
    line_cand work      [$];
    line_cand result    [$];
    bit       seen      [string];
    int       steps = 0;

    if (failed) return;
    foreach (cands[i]) begin
      string k = cands[i].key();
      if (!seen.exists(k)) begin
        seen[k] = 1;
        work.push_back(cands[i]);
      end
    end

    while (work.size() > 0) begin
      line_cand s = work.pop_front();
      line_cand forced               [$];
      tb_op     forced_by            [$];
      line_cand optional             [$];
      bit       line_out_move;

      steps++;
      if (steps > cfg.max_steps) begin
        fail($sformatf("candidate search exceeded %0d steps", cfg.max_steps));
        return;
      end
      moves(s, forced, forced_by, optional, line_out_move);

      // a line-out does not close the epoch while an operation issued before it is
      // unanswered, because that operation may have executed ahead of the write-back
      if ((forced.size() == 0 || line_out_move) && !redundant(s)) result.push_back(s);
      foreach (forced[i]) begin
        string k;
        if (i > 0 && !conflict(forced_by[0], forced_by[i])) continue;
        k = forced[i].key();
        if (!seen.exists(k)) begin
          seen[k] = 1;
          work.push_back(forced[i]);
        end
      end
      foreach (optional[i]) begin
        string k = optional[i].key();
        if (!seen.exists(k)) begin
          seen[k] = 1;
          work.push_back(optional[i]);
        end
      end
    end

    // once nothing is in flight, every observation must be explained
    if (quiet()) begin
      line_cand complete[$];
      foreach (result[i]) begin
        bit all_placed = result[i].epoch == out_data.size();
        foreach (window[j]) if (!result[i].placed.exists(window[j].id)) all_placed = 0;
        if (all_placed) complete.push_back(result[i]);
      end
      result = complete;
    end

    cands = result;
    if (cands.size() > peak_candidates) peak_candidates = cands.size();
    if (cands.size() == 0) begin
      fail("no serialization explains the responses and line data");
      return;
    end
    if (cands.size() > cfg.max_candidates) begin
      fail($sformatf("%0d candidates exceed the limit of %0d", cands.size(), cfg.max_candidates));
      return;
    end
    retire();
    if (window.size() > 600) fail("more than 600 operations unexplained");
  endfunction

  // drop operations that every candidate has placed
  function void retire();
    tb_op kept[$];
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
  endfunction

  function void add_op(tb_op o);
    window.push_back(o);
  endfunction

  function void response(tb_op o);
    if (o.is_waitne() && o.rsp_status != ST_OK) begin
      tb_op kept[$];
      foreach (window[i]) if (window[i] != o) kept.push_back(window[i]);
      window = kept;
    end
    refine();
  endfunction

  function void line_in(line_data_t data);
    fill_data.push_back(data);
    fill_cycle.push_back(tb_report::cycle);
    foreach (cands[i]) if (cands[i].epoch == fill_data.size() - 1) cands[i].data = data;
    refine();
  endfunction

  function void line_out(line_data_t data, longint first, longint last);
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
