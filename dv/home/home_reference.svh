// The checks follow the method of "Approaches to Stand-alone Verification of Multicore
// Microprocessor Caches" (Petrochenkov, Stotland and Mushtakov): lines are independent and
// requests to one line are serialized (section 2), and the outside models assert the coherence
// invariants of a line after every change to it (section 4.1.3).
class home_reference;
  home_config     cfg;
  home_mem_access mem;
  home_agent      agents[HOME_AGENTS];

  line_data_t     golden[line_t];
  line_data_t     golden_prior[line_t];
  bit             uncertain[line_t];
  bit             touched[line_t];
  line_t          changed[$];

  home_request    open[int];
  int             fill_beat_trk[HOME_AGENTS];
  int             ack_window[line_t];
  int             ack_window_agent[line_t][int];
  int             snoop_open[line_t][int];
  longint         snoop_sent_cycle[line_t][int];

  // The holders that the home may have on record for a line: agents filled with it and since
  // neither invalidated, left without a copy by a SHARE nor reset. SHARED copies dropped
  // silently stay on record, as they do in the home.
  bit             recorded[line_t][int];

  longint         accepted;
  longint         fills;
  longint         snoops;
  longint         hits;
  longint         fill_interleaves;
  int             last_fill_agent = -1;
  bit             last_fill_open;

  function new(home_config cfg, home_mem_access mem);
    this.cfg = cfg;
    this.mem = mem;
    foreach (fill_beat_trk[i]) fill_beat_trk[i] = -1;
  endfunction

  function line_data_t golden_of(line_t line);
    return golden.exists(line) ? golden[line] : mem.initial_line(line);
  endfunction

  function void set_golden(line_t line, line_data_t data);
    golden_prior[line] = golden_of(line);
    golden[line] = data;
  endfunction

  function void touch(line_t line);
    touched[line] = 1;
    changed.push_back(line);
  endfunction

  static function int key(int agent, int trk);
    return agent * 64 + trk;
  endfunction

  function void on_request(home_request r);
    int k = key(r.agent, r.trk);
    if (open.exists(k))
      home_report::error($sformatf("%s accepted while the same tracker is open", r.describe()));
    r.accepted = 1;
    r.accept_cycle = home_report::cycle;
    r.order = accepted++;
    open[k] = r;
    touch(r.line);
    if (cfg.trace) home_report::info($sformatf("accepted %s", r.describe()));
  endfunction

  function void on_fill(home_fill_t fill, bit agent_ready);
    int a = int'(fill.agent);
    int k = key(a, int'(fill.trk));
    home_request r;
    line_data_t expect_line;
    bit [255:0] expect_beat;

    if (!agent_ready)
      home_report::error($sformatf("fill beat %0d for agent %0d taken while its ready is low",
                                   fill.beat, a));

    // beats of one agent, and whether fills of different agents interleave
    if (last_fill_open && a != last_fill_agent) fill_interleaves++;
    last_fill_agent = a;
    last_fill_open = fill.beat == 1'b0;
    if (fill.beat == 1'b0) begin
      if (fill_beat_trk[a] >= 0)
        home_report::error($sformatf("fill beat 0 for agent %0d trk %0d before beat 1 of trk %0d",
                                     a, fill.trk, fill_beat_trk[a]));
      fill_beat_trk[a] = int'(fill.trk);
    end else begin
      if (fill_beat_trk[a] != int'(fill.trk))
        home_report::error($sformatf("fill beat 1 for agent %0d trk %0d without its beat 0", a,
                                     fill.trk));
      fill_beat_trk[a] = -1;
    end

    if (!open.exists(k)) begin
      home_report::error($sformatf("fill beat %0d for agent %0d trk %0d without a request",
                                   fill.beat, a, fill.trk));
      return;
    end
    r = open[k];
    if ((fill.grant == HOME_GRANT_OWNED) != (r.op == HOME_OP_READ_OWN))
      home_report::error($sformatf("%s granted %s", r.describe(), fill.grant.name()));
    expect_line = golden_of(r.line);
    if (fill.beat == 1'b0) r.low = fill.data;
    if (uncertain.exists(r.line)) expect_line = settle_line(r.line, fill.beat, r.low, fill.data);
    expect_beat = fill.beat ? expect_line[511:256] : expect_line[255:0];
    if (fill.data != expect_beat)
      home_report::error($sformatf("%s fill beat %0d data %h, expected %h", r.describe(),
                                   fill.beat, fill.data, expect_beat));
    if (fill.beat == 1'b0) begin
      r.first_beat_cycle = home_report::cycle;
      return;
    end
    uncertain.delete(r.line);

    r.filled = 1;
    r.grant_owned = fill.grant == HOME_GRANT_OWNED;
    r.fill_cycle = home_report::cycle;
    open.delete(k);
    fills++;
    if (ack_window.exists(r.line)) ack_window[r.line]++;
    else ack_window[r.line] = 1;
    if (ack_window_agent[r.line].exists(a)) ack_window_agent[r.line][a]++;
    else ack_window_agent[r.line][a] = 1;
    if (r.grant_owned) recorded.delete(r.line);
    recorded[r.line][a] = 1;
    touch(r.line);
  endfunction

  function bit on_record(line_t line, int a);
    return recorded.exists(line) && recorded[line].exists(a);
  endfunction

  // After an agent reset the line holds the value last returned to the home, the one before
  // it (a write-back of the reset agent that overtook its CompAck) or what memory held (an
  // update the reset owner never returned). The first fill that follows picks one of them.
  function line_data_t settle_line(line_t line, bit beat, bit [255:0] low, bit [255:0] data);
    line_data_t choices[3];
    choices[0] = golden_of(line);
    choices[1] = mem.peek(line);
    choices[2] = golden_prior.exists(line) ? golden_prior[line] : choices[0];
    foreach (choices[i]) begin
      if (choices[i][255:0] == low && (!beat || choices[i][511:256] == data)) begin
        if (beat) begin
          set_golden(line, choices[i]);
          uncertain.delete(line);
        end
        return choices[i];
      end
    end
    return choices[0];
  endfunction

  function void close_ack_window(line_t line, int a);
    if (!ack_window_agent.exists(line) || !ack_window_agent[line].exists(a)) return;
    if (--ack_window_agent[line][a] == 0) ack_window_agent[line].delete(a);
    if (ack_window_agent[line].num() == 0) ack_window_agent.delete(line);
    if (--ack_window[line] == 0) ack_window.delete(line);
  endfunction

  function void on_ack(int a, line_t line);
    close_ack_window(line, a);
  endfunction

  function void on_snoop(home_snp_t snp, bit agent_ready);
    int a = int'(snp.agent);
    snoops++;
    if (!agent_ready)
      home_report::error($sformatf("snoop of line %h for agent %0d taken while its ready is low",
                                   snp.line, a));
    if (int'(snp.id) >= HOME_LTE)
      home_report::error($sformatf("snoop of line %h to agent %0d with id %0d out of range",
                                   snp.line, a, snp.id));
    if (ack_window.exists(snp.line))
      home_report::error($sformatf("snoop of line %h to agent %0d between a fill and its CompAck",
                                   snp.line, a));
    if (snoop_open.exists(snp.line) && snoop_open[snp.line].exists(a))
      home_report::error($sformatf("second snoop of line %h to agent %0d before the first was answered",
                                   snp.line, a));
    if (agent_ready && !on_record(snp.line, a))
      home_report::error($sformatf("%s of line %h to agent %0d, which holds nothing on the home's record",
                                   snp.kind.name(), snp.line, a));
    snoop_open[snp.line][a] = int'(snp.id);
    snoop_sent_cycle[snp.line][a] = home_report::cycle;
    touch(snp.line);
  endfunction

  function void on_snoop_answer(home_snp_answer answer);
    if ((answer.kind == HOME_SNP_INVALIDATE || !answer.kept) && on_record(answer.line, answer.agent))
      recorded[answer.line].delete(answer.agent);
    if (snoop_open.exists(answer.line)) begin
      snoop_open[answer.line].delete(answer.agent);
      snoop_sent_cycle[answer.line].delete(answer.agent);
      if (snoop_open[answer.line].num() == 0) begin
        snoop_open.delete(answer.line);
        snoop_sent_cycle.delete(answer.line);
      end
    end
    if (answer.hit) begin
      set_golden(answer.line, answer.data);
      uncertain.delete(answer.line);
      hits++;
    end
    touch(answer.line);
  endfunction

  function void on_wb(home_wb_msg wb);
    if (wb.dirty || uncertain.exists(wb.line)) begin
      set_golden(wb.line, wb.data);
      uncertain.delete(wb.line);
    end
    else if (wb.data != golden_of(wb.line))
      home_report::error($sformatf("agent %0d clean write-back of line %h differs from the line's value",
                                   wb.agent, wb.line));
    touch(wb.line);
  endfunction

  // what the agent held and asked for is taken back
  function void agent_reset(int a);
    int keys[$];
    line_t lines[$];
    home_agent g = agents[a];

    // every line the agent could own or was about to return
    foreach (g.state[line]) lines.push_back(line);
    foreach (g.by_line[line]) lines.push_back(line);
    foreach (g.wb_q[i]) lines.push_back(g.wb_q[i].line);
    foreach (g.rsp_q[i]) lines.push_back(g.rsp_q[i].line);
    foreach (g.snoops[i]) lines.push_back(g.snoops[i].line);
    foreach (g.acks_open[line]) lines.push_back(line);
    foreach (open[k]) if (open[k].agent == a) lines.push_back(open[k].line);
    foreach (lines[i]) begin
      uncertain[lines[i]] = 1;
      touch(lines[i]);
    end

    foreach (open[k]) if (open[k].agent == a) keys.push_back(k);
    foreach (keys[i]) begin
      open[keys[i]].dropped = 1;
      open.delete(keys[i]);
    end
    fill_beat_trk[a] = -1;
    lines.delete();
    foreach (ack_window_agent[line]) if (ack_window_agent[line].exists(a)) lines.push_back(line);
    foreach (lines[i]) begin
      while (ack_window_agent.exists(lines[i]) && ack_window_agent[lines[i]].exists(a))
        close_ack_window(lines[i], a);
    end
    foreach (snoop_open[line]) if (snoop_open[line].exists(a)) snoop_open[line].delete(a);
    foreach (recorded[line]) if (recorded[line].exists(a)) recorded[line].delete(a);
  endfunction

  // after a reset of the home, memory is the only copy left
  function void home_reset();
    open.delete();
    foreach (fill_beat_trk[i]) fill_beat_trk[i] = -1;
    ack_window.delete();
    ack_window_agent.delete();
    snoop_open.delete();
    snoop_sent_cycle.delete();
    recorded.delete();
    foreach (golden[line]) golden[line] = mem.peek(line);
    uncertain.delete();
    last_fill_open = 0;
  endfunction

  // single writer or several readers, over the agents' own states
  function void check_changed();
    bit done[line_t];
    foreach (changed[i]) begin
      line_t line = changed[i];
      int owners = 0;
      int sharers = 0;
      string who = "";
      if (done.exists(line)) continue;
      done[line] = 1;
      foreach (agents[a]) begin
        agent_state_e s;
        if (agents[a] == null) continue;
        s = agents[a].state_of(line);
        if (s == AGENT_OWNED) begin
          owners++;
          who = {who, $sformatf(" %0d:O", a)};
        end else if (s == AGENT_SHARED) begin
          sharers++;
          who = {who, $sformatf(" %0d:S", a)};
        end
      end
      if (owners > 1 || (owners == 1 && sharers > 0))
        home_report::error($sformatf("line %h held by%s", line, who));
    end
    changed.delete();
  endfunction

  function int open_count();
    return open.num();
  endfunction

  function void check_all_answered();
    int shown = 0;
    foreach (open[k]) begin
      if (shown++ < 8) home_report::error($sformatf("%s accepted at %0d never filled",
                                                    open[k].describe(), open[k].accept_cycle));
    end
  endfunction

  function int check_memory();
    int wrong = 0;
    foreach (touched[line]) begin
      line_data_t seen = mem.peek(line);
      line_data_t expect_line = golden_of(line);
      if (uncertain.exists(line)) continue;
      if (seen != expect_line) begin
        if (wrong < 8)
          home_report::error($sformatf("memory of line %h is %h, expected %h", line, seen,
                                       expect_line));
        wrong++;
      end
    end
    return wrong;
  endfunction
endclass
