// takes the place of the FAU's home model, watching the real home instead of playing it
class plug_home;
  localparam int FAU = 0;

  virtual fau_tb_if        vif;
  virtual fau_home_plug_if port;
  tb_config                cfg;
  fau_scoreboard           scoreboard;
  plug_backdoor            backdoor;

  // what the FAU's environment reads
  bit                      held_set      [line_t];
  line_t                   force_queue   [$];
  bit                      snp_pending;
  bit                      snp_out;
  bit                      agent_on = 1;
  longint                  snoops_done;
  longint                  line_outs;
  longint                  readowns;
  longint                  tracker_cycles;
  longint                  busy_cycles;
  bit                      hung;

  // last value of each line that reached the home, or its initial value
  line_data_t              golden        [line_t];

  // home port bookkeeping, keyed by agent and tracker or agent and snoop id
  line_t                   req_line      [int];
  bit                      req_open      [int];
  bit              [255:0] fill_beat0    [int];
  line_t                   snp_line      [int];
  bit                      snp_open      [int];
  bit                      snp_held      [int];
  bit              [255:0] snprsp_beat0  [int];
  longint                  return_first  [int];
  bit                      wb_open       [int];
  line_t                   wb_line       [int];
  bit              [255:0] wb_beat0      [int];
  bit                      fau_ready_seen;
  bit                      fau_falling;

  // OWNED grants whose CompAck is not in, and write-backs that overtook it
  bit                      ack_due       [bit [47:0]];
  line_data_t              wb_kept       [bit [47:0]];

  // model agents and their shared channels into the fabric
  plug_agent               agents        [int];
  plug_agent               drain_agent;
  home_req_t               req_queue     [$];
  home_ack_t               ack_queue     [$];
  longint                  ack_release   [$];
  home_wb_t                wb_queue      [$];
  home_snprsp_t            snprsp_queue  [$];
  int unsigned             fill_ready_pct = 80;
  int unsigned             snp_ready_pct  = 70;
  bit                      flushing;

  longint                  fills_checked;
  longint                  model_fills;
  longint                  fau_snoops;
  longint                  fau_snoop_misses;
  longint                  overtakes;
  longint                  overtakes_dropped;

  // where the FAU waits on the home
  longint                  req_since     [int];
  longint                  fill_wait_sum;
  longint                  fill_waits;
  longint                  fill_wait_max;
  longint                  fau_req_stalls;
  longint                  fau_wb_stalls;

  function new(virtual fau_tb_if vif, tb_config cfg, fau_scoreboard scoreboard);
    this.vif = vif;
    this.cfg = cfg;
    this.scoreboard = scoreboard;
  endfunction

  function void error(string msg);
    tb_report::error({"home: ", msg});
  endfunction

  function int key(int agent, int index);
    return agent * 256 + index;
  endfunction

  function bit [47:0] line_key(int agent, line_t line);
    return {6'(agent), line};
  endfunction

  function line_data_t memory(line_t line);
    if (!golden.exists(line)) golden[line] = backdoor.initial_line(line);
    return golden[line];
  endfunction

  function plug_agent add_agent(int id, plug_role_e role, int unsigned request_pct);
    plug_agent a = new(id, role, request_pct);
    agents[id] = a;
    if (role == ROLE_DRAIN) drain_agent = a;
    return a;
  endfunction

  function void start_agents(bit on);
    foreach (agents[i]) agents[i].enabled = on;
  endfunction

  function int held_count();
    return held_set.num();
  endfunction

  function bit agents_busy();
    if (req_queue.size() > 0 || ack_queue.size() > 0 || wb_queue.size() > 0
        || snprsp_queue.size() > 0)
      return 1;
    foreach (agents[i]) if (agents[i].busy()) return 1;
    return 0;
  endfunction

  function bit fau_busy();
    foreach (req_open[k]) if (k / 256 == FAU) return 1;
    if (wb_open.exists(key(FAU, 0)) || snprsp_beat0.exists(key(FAU, 0))) return 1;
    foreach (snp_open[k]) if (k / 256 == FAU) return 1;
    return 0;
  endfunction

  function bit busy();
    return fau_busy() || (drain_agent != null && drain_agent.busy());
  endfunction

  function string waits();
    return $sformatf("ReadOwn to fill %0.1f cycles on average, ReadOwn waiting %0d cycles, write-back waiting %0d cycles",
                     fill_waits > 0 ? real'(fill_wait_sum) / real'(fill_waits) : 0.0, fau_req_stalls,
                     fau_wb_stalls);
  endfunction

  function string describe(line_t line);
    int requests = 0;
    foreach (req_open[k]) if (k / 256 == FAU && req_line[k] == line) requests++;
    return $sformatf("FAU holds %0d, ReadOwns open %0d, home_ready %0d", held_set.exists(line),
                     requests, port.home_ready);
  endfunction

  // single writer or several readers once a grant is complete
  function void check_grant(int agent, line_t line, home_grant_e grant);
    if (agent != FAU && held_set.exists(line))
      error($sformatf("line %h granted to agent %0d while the FAU holds it", line, agent));
    foreach (agents[i]) begin
      plug_hold_e other = agents[i].state(line);
      if (i == agent) continue;
      if (other == HOLD_OWNED || (grant == HOME_GRANT_OWNED && other == HOLD_SHARED))
        error($sformatf("line %h granted %0d to agent %0d while agent %0d holds it in state %0d",
                        line, grant, agent, i, other));
    end
  endfunction

  // the FAU gives a line back, by write-back or snoop hit
  function void fau_returned(line_t line, line_data_t data, longint first);
    if (!held_set.exists(line)) error($sformatf("line %h returned by the FAU, which does not hold it", line));
    held_set.delete(line);
    line_outs++;
    scoreboard.line_out(line, data, first, tb_report::cycle);
  endfunction

  // everything the FAU held is taken back when its ready falls
  function void fau_reset();
    int gone[$];
    held_set.delete();
    foreach (req_open[k]) if (k / 256 == FAU) gone.push_back(k);
    foreach (gone[i]) begin
      req_open.delete(gone[i]);
      fill_beat0.delete(gone[i]);
    end
    gone.delete();
    foreach (snp_open[k]) if (k / 256 == FAU) gone.push_back(k);
    foreach (gone[i]) snp_open.delete(gone[i]);
    wb_open.delete(key(FAU, 0));
    snprsp_beat0.delete(key(FAU, 0));
    begin
      bit [47:0] due[$];
      foreach (ack_due[k]) if (k[47:42] == 6'(FAU)) due.push_back(k);
      foreach (due[i]) begin
        if (wb_kept.exists(due[i])) overtakes_dropped++;
        ack_due.delete(due[i]);
        wb_kept.delete(due[i]);
      end
    end
  endfunction

  // home port: requests and fills
  function void sample_request();
    home_req_t r = port.agent_home_req;
    int k = key(int'(r.agent), int'(r.trk));
    if (!(port.agent_home_req_valid && port.home_agent_req_ready)) return;
    if (req_open.exists(k))
      error($sformatf("agent %0d reused tracker %0d while its request is open", r.agent, r.trk));
    req_open[k] = 1;
    req_line[k] = r.line;
    req_since[k] = tb_report::cycle;
    void'(memory(r.line));
    if (int'(r.agent) == FAU) readowns++;
  endfunction

  function void sample_fill();
    home_fill_t f = port.home_agent_fill;
    int agent = int'(f.agent);
    int k = key(agent, int'(f.trk));
    line_t line;
    line_data_t expected;
    if (!(port.home_agent_fill_valid && port.agent_home_fill_ready[f.agent])) return;
    if (agent == FAU && !vif.fau_ready) begin
      if (!fau_falling) error($sformatf("fill beat %0d for the FAU while it is in reset", f.beat));
      return;
    end
    if (!req_open.exists(k)) begin
      error($sformatf("fill beat %0d for agent %0d tracker %0d without a request", f.beat, agent,
                      f.trk));
      return;
    end
    line = req_line[k];
    expected = memory(line);
    fills_checked++;
    if (f.data != (f.beat ? expected[511:256] : expected[255:0]))
      error($sformatf("fill beat %0d of line %h to agent %0d: %h, last value %h", f.beat, line,
                      agent, f.data, f.beat ? expected[511:256] : expected[255:0]));
    if (!f.beat) begin
      if (fill_beat0.exists(k)) error($sformatf("second beat 0 for agent %0d tracker %0d", agent, f.trk));
      fill_beat0[k] = f.data;
      if (agent == FAU) begin
        fill_wait_sum += tb_report::cycle - req_since[k];
        fill_waits++;
        if (tb_report::cycle - req_since[k] > fill_wait_max) fill_wait_max = tb_report::cycle - req_since[k];
      end
      return;
    end
    if (!fill_beat0.exists(k)) begin
      error($sformatf("fill beat 1 for agent %0d tracker %0d without beat 0", agent, f.trk));
      return;
    end
    check_grant(agent, line, f.grant);
    if (f.grant == HOME_GRANT_OWNED) ack_due[line_key(agent, line)] = 1;
    if (agent == FAU) begin
      if (f.grant != HOME_GRANT_OWNED) error($sformatf("line %h granted SHARED to the FAU", line));
      held_set[line] = 1;
      scoreboard.line_in(line, {f.data, fill_beat0[k]});
    end else begin
      model_fills++;
    end
    fill_beat0.delete(k);
    req_open.delete(k);
  endfunction

  // home port: write-backs and snoop responses bring data home
  function void sample_writeback();
    home_wb_t w = port.agent_home_wb;
    int agent = int'(w.agent);
    int k = key(agent, 0);
    line_data_t data;
    if (!(port.agent_home_wb_valid && port.home_agent_wb_ready)) return;
    if (!w.beat) begin
      if (wb_open.exists(k)) error($sformatf("agent %0d started a write-back inside another", agent));
      wb_open[k] = 1;
      wb_line[k] = w.line;
      wb_beat0[k] = w.data;
      return_first[k] = tb_report::cycle;
      return;
    end
    if (!wb_open.exists(k) || wb_line[k] != w.line) begin
      error($sformatf("write-back beat 1 of line %h from agent %0d without its beat 0", w.line, agent));
      return;
    end
    wb_open.delete(k);
    data = {w.data, wb_beat0[k]};
    if (!w.dirty && data != memory(w.line))
      error($sformatf("clean write-back of line %h from agent %0d changed the data", w.line, agent));
    if (ack_due.exists(line_key(agent, w.line))) begin
      wb_kept[line_key(agent, w.line)] = data;
      overtakes++;
    end else begin
      golden[w.line] = data;
    end
    if (agent == FAU) fau_returned(w.line, data, return_first[k]);
  endfunction

  // a write-back that overtook its CompAck counts from the CompAck on
  function void sample_ack();
    home_ack_t a = port.agent_home_ack;
    bit [47:0] k = line_key(int'(a.agent), a.line);
    if (!(port.agent_home_ack_valid && port.home_agent_ack_ready)) return;
    ack_due.delete(k);
    if (wb_kept.exists(k)) begin
      golden[a.line] = wb_kept[k];
      wb_kept.delete(k);
    end
  endfunction

  function void sample_snoop();
    home_snp_t s = port.home_agent_snp;
    int k = key(int'(s.agent), int'(s.id));
    if (!(port.home_agent_snp_valid && port.agent_home_snp_ready[s.agent])) return;
    if (int'(s.agent) == FAU && !vif.fau_ready) begin
      if (!fau_falling) error($sformatf("snoop of line %h for the FAU while it is in reset", s.line));
      return;
    end
    if (snp_open.exists(k))
      error($sformatf("snoop id %0d sent to agent %0d again before its answer", s.id, s.agent));
    snp_open[k] = 1;
    snp_line[k] = s.line;
    snp_held[k] = int'(s.agent) == FAU && held_set.exists(s.line);
    if (int'(s.agent) == FAU) fau_snoops++;
  endfunction

  function void sample_snoop_response();
    home_snprsp_t r = port.agent_home_snprsp;
    int agent = int'(r.agent);
    int k = key(agent, int'(r.id));
    line_t line;
    if (!(port.agent_home_snprsp_valid && port.home_agent_snprsp_ready)) return;
    if (!snp_open.exists(k)) begin
      error($sformatf("snoop response id %0d from agent %0d without a snoop", r.id, agent));
      return;
    end
    line = snp_line[k];
    if (r.hit && !r.beat) begin
      snprsp_beat0[key(agent, 0)] = r.data;
      return_first[key(agent, 1)] = tb_report::cycle;
      return;
    end
    snp_open.delete(k);
    if (agent == FAU) snoops_done++;
    if (!r.hit && snp_held[k]) fau_snoop_misses++;
    if (!r.hit) return;
    if (!snprsp_beat0.exists(key(agent, 0))) begin
      error($sformatf("snoop hit beat 1 from agent %0d without beat 0", agent));
      return;
    end
    golden[line] = {r.data, snprsp_beat0[key(agent, 0)]};
    snprsp_beat0.delete(key(agent, 0));
    if (agent == FAU) fau_returned(line, golden[line], return_first[key(agent, 1)]);
  endfunction

  // model agents: channel heads and readies before the edge
  function void drive();
    port.model_fabric_req_valid = req_queue.size() > 0;
    if (req_queue.size() > 0) port.model_fabric_req = req_queue[0];
    port.model_fabric_ack_valid = ack_queue.size() > 0 && ack_release[0] <= tb_report::cycle;
    if (ack_queue.size() > 0) port.model_fabric_ack = ack_queue[0];
    port.model_fabric_wb_valid = wb_queue.size() > 0;
    if (wb_queue.size() > 0) port.model_fabric_wb = wb_queue[0];
    port.model_fabric_snprsp_valid = snprsp_queue.size() > 0;
    if (snprsp_queue.size() > 0) port.model_fabric_snprsp = snprsp_queue[0];

    // unused agents take anything, so that a stray fill or snoop is seen and reported
    port.model_fabric_agent_ready = '1;
    port.model_fabric_fill_ready = '1;
    port.model_fabric_snp_ready = '1;
    foreach (agents[i]) begin
      port.model_fabric_fill_ready[i] = $urandom_range(99) < fill_ready_pct;
      port.model_fabric_snp_ready[i] = $urandom_range(99) < snp_ready_pct;
    end

    // the environment's drain stops the other agents too
    if (!agent_on) start_agents(0);

    // lines the environment wants back from the FAU are read by the drain agent
    while (force_queue.size() > 0) begin
      line_t line = force_queue.pop_front();
      if (drain_agent == null) error("no drain agent to take lines back from the FAU");
      else if (held_set.exists(line)) drain_agent.force_lines.push_back(line);
    end
    snp_out = drain_agent != null && drain_agent.busy();
  endfunction

  function void sample_models();
    home_fill_t f = port.home_agent_fill;
    home_snp_t s = port.home_agent_snp;

    if (port.model_fabric_req_valid && port.fabric_model_req_ready) void'(req_queue.pop_front());
    if (port.model_fabric_ack_valid && port.fabric_model_ack_ready) begin
      home_ack_t a = ack_queue.pop_front();
      void'(ack_release.pop_front());
      if (agents.exists(int'(a.agent))) agents[int'(a.agent)].ack_taken(a.line);
    end
    if (port.model_fabric_wb_valid && port.fabric_model_wb_ready) begin
      home_wb_t w = wb_queue.pop_front();
      if (w.beat && agents.exists(int'(w.agent))) agents[int'(w.agent)].wb_taken(w.line);
    end
    if (port.model_fabric_snprsp_valid && port.fabric_model_snprsp_ready)
      void'(snprsp_queue.pop_front());

    if (port.home_agent_fill_valid && int'(f.agent) != FAU && port.agent_home_fill_ready[f.agent]) begin
      home_ack_t ack;
      if (!agents.exists(int'(f.agent))) begin
        error($sformatf("fill for agent %0d, which is not in use", f.agent));
      end else if (agents[int'(f.agent)].fill_beat(f, ack)) begin
        plug_agent a = agents[int'(f.agent)];

        // some writers hold the CompAck back and write the line back at once, so that the
        // write-back overtakes it
        if (f.grant == HOME_GRANT_OWNED && $urandom_range(99) < a.early_wb_pct) begin
          ack_release.push_back(tb_report::cycle + 4 + $urandom_range(16));
          void'(a.next_writeback(0, wb_queue, 1, ack.line));
        end else begin
          ack_release.push_back(tb_report::cycle);
        end
        ack_queue.push_back(ack);
      end
    end
    if (port.home_agent_snp_valid && int'(s.agent) != FAU && port.agent_home_snp_ready[s.agent]) begin
      if (!agents.exists(int'(s.agent))) error($sformatf("snoop for agent %0d, which is not in use", s.agent));
      else agents[int'(s.agent)].snoop(s, snprsp_queue);
    end

    if (!port.home_ready) return;
    foreach (agents[i]) begin
      home_req_t r;
      if (agents[i].next_request(r)) req_queue.push_back(r);
      void'(agents[i].next_writeback(flushing, wb_queue));
      agents[i].drop_silently();
      if (tb_report::cycle % 64 == 0 && agents[i].watchdog(cfg.watchdog)) hung = 1;
    end
  endfunction

  function void sample ();
    fau_falling = fau_ready_seen && !vif.fau_ready;
    if (!vif.fau_ready) begin
      if (fau_ready_seen) fau_reset();
      fau_ready_seen = 0;
    end else begin
      fau_ready_seen = 1;
      busy_cycles++;
      foreach (req_open[k]) if (k / 256 == FAU) tracker_cycles++;
      if (vif.fau_home_req_valid && !vif.home_fau_req_ready) fau_req_stalls++;
      if (vif.fau_home_wb_valid && !vif.home_fau_wb_ready) fau_wb_stalls++;
    end
    if (!port.rst_n) return;

    // data reaches the home before any fill that carries it is checked
    sample_writeback();
    sample_snoop_response();
    sample_ack();
    sample_request();
    sample_fill();
    sample_snoop();
    sample_models();
  endfunction
endclass

typedef plug_home home_model;
