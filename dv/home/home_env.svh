class home_env;
  localparam realtime QUARTER = 625ps;
  // lead of an early reset assertion ahead of a rising edge of clk
  localparam realtime EARLY = 4ps;
  // rising edges of clk from the fall of rst_n to the home's reset, and home_ready with it
  localparam int ENTRY_EDGES = 2;

  virtual fau_home_tb_if vif;
  home_config            cfg;
  home_mem_access        mem;
  home_reference         reference;
  home_agent             agents[HOME_AGENTS];

  // fabric queues in front of each agent
  home_fill_t            fill_q[HOME_AGENTS][$];
  longint                fill_due[HOME_AGENTS][$];
  home_snp_t             snp_q[HOME_AGENTS][$];
  longint                snp_due[HOME_AGENTS][$];
  bit                    fabric_hold[HOME_AGENTS];

  // snoop readies that a test sets for one agent, a repeating pattern or a percentage
  bit                    snp_ready_pattern[HOME_AGENTS][$];
  longint                snp_pattern_start[HOME_AGENTS];
  int                    snp_ready_pct_of[HOME_AGENTS];

  // every snoop taken, and the ready-high cycles of an agent since the home showed it a snoop
  // that it has not taken
  home_snoop_take_t      snoop_log[$];
  int                    snoop_waiting[HOME_AGENTS][line_t];

  // snoops shown in every cycle and the snoop jobs, kept while a test sets watch_snoops
  bit                    watch_snoops;
  home_snoop_show_t      shown_log[$];
  home_snoop_job_seen_t  job_log[$];

  // what each channel into the home presents, held until taken
  home_request           req_cur;
  home_ack_msg           ack_cur;
  home_wb_msg            wb_cur;
  bit                    wb_beat;
  home_snp_answer        rsp_cur;
  bit                    rsp_beat;
  home_raw_beat          raw_q[4][$];
  home_raw_beat          raw_cur[4];
  longint                present_cycle[4];

  bit                    agent_ready[HOME_AGENTS];
  // the home sees an agent's ready one cycle late
  bit                    ready_seen[HOME_AGENTS];
  bit                    home_was_ready;
  bit                    released;
  bit                    powered;
  longint                home_ready_rise = -1;
  bit                    hung;
  event                  sampled;

  // statistics
  longint                grants;
  longint                snoops;
  longint                wbs;
  longint                snoop_answers;
  longint                acks;
  longint                read_issued[line_t];
  longint                read_returned[line_t];
  line_t                 read_line[int];

  function new(virtual fau_home_tb_if vif, home_config cfg, home_mem_access mem);
    this.vif = vif;
    this.cfg = cfg;
    this.mem = mem;
    reference = new(cfg, mem);
    for (int a = 0; a < HOME_AGENTS; a++) begin
      agents[a] = new(a, cfg);
      reference.agents[a] = agents[a];
      agent_ready[a] = 1;
      snp_ready_pct_of[a] = -1;
    end
  endfunction

  function line_t pool_line(int i);
    return line_t'(cfg.line_base + longint'(i) * longint'(cfg.line_stride));
  endfunction

  // random traffic over the configured lines, split evenly between the first agents
  function void start_random(int agent_count = -1);
    int count = agent_count < 0 ? int'(cfg.agents) : agent_count;
    int each = (int'(cfg.requests) + count - 1) / count;
    mem.set_ready(cfg.mem_ready_pct, cfg.mem_ready_pct);
    for (int a = 0; a < count; a++) begin
      agents[a].pool.delete();
      for (int i = 0; i < int'(cfg.lines); i++) agents[a].pool.push_back(pool_line(i));
      agents[a].remaining = each;
      agents[a].active = 1;
    end
  endfunction

  function void stop_random();
    foreach (agents[a]) agents[a].active = 0;
  endfunction

  function int random_left();
    int n = 0;
    foreach (agents[a]) if (agents[a].active) n += agents[a].remaining;
    return n;
  endfunction

  // raw beats for the error cases, one channel each: 0 request, 1 CompAck, 2 write-back,
  // 3 snoop response
  function void raw_request(int agent, int trk, int op, line_t line);
    home_raw_beat b = new();
    b.channel = 0;
    b.req.agent = HOME_AGENT_W'(agent);
    b.req.trk = HOME_TRK_W'(trk);
    b.req.op = home_op_e'(op[1:0]);
    b.req.line = line;
    raw_q[0].push_back(b);
  endfunction

  function void raw_ack(int agent, line_t line);
    home_raw_beat b = new();
    b.channel = 1;
    b.ack.agent = HOME_AGENT_W'(agent);
    b.ack.line = line;
    raw_q[1].push_back(b);
  endfunction

  function void raw_wb(int agent, line_t line, bit beat, bit dirty, bit [255:0] data);
    home_raw_beat b = new();
    b.channel = 2;
    b.wb.agent = HOME_AGENT_W'(agent);
    b.wb.line = line;
    b.wb.beat = beat;
    b.wb.dirty = dirty;
    b.wb.data = data;
    raw_q[2].push_back(b);
  endfunction

  function void raw_snprsp(int agent, int id, bit hit, bit beat, bit [255:0] data = '0);
    home_raw_beat b = new();
    b.channel = 3;
    b.snprsp.agent = HOME_AGENT_W'(agent);
    b.snprsp.id = HOME_SNP_ID_W'(id);
    b.snprsp.hit = hit;
    b.snprsp.kept = 1'b0;
    b.snprsp.beat = beat;
    b.snprsp.data = data;
    raw_q[3].push_back(b);
  endfunction

  function void set_snoop_pattern(int a, bit pattern[$]);
    snp_ready_pattern[a] = pattern;
    snp_pattern_start[a] = home_report::cycle + 1;
  endfunction

  // a negative percentage gives the agent the configured readiness again
  function void set_snoop_ready(int a, int pct);
    snp_ready_pattern[a].delete();
    snp_ready_pct_of[a] = pct;
  endfunction

  function bit snoop_ready_draw(int a);
    int size = snp_ready_pattern[a].size();
    int phase;
    if (size > 0) begin
      phase = int'((home_report::cycle - snp_pattern_start[a]) % longint'(size));
      return snp_ready_pattern[a][phase];
    end
    if (snp_ready_pct_of[a] >= 0) return $urandom_range(99) < snp_ready_pct_of[a];
    return $urandom_range(99) < cfg.snp_ready_pct;
  endfunction

  function bit gap();
    return $urandom_range(99) < cfg.gap_pct;
  endfunction

  function int pick_agent(int channel);
    int choices[$];
    for (int a = 0; a < HOME_AGENTS; a++) begin
      home_agent g = agents[a];
      if (!agent_ready[a] || g.in_reset) continue;
      case (channel)
        0: if (g.req_q.size() > 0) choices.push_back(a);
        1:
        if (g.ack_q.size() > 0 && !g.ack_q[0].held && g.ack_q[0].due <= home_report::cycle)
          choices.push_back(a);
        2:
        if (g.wb_q.size() > 0 && !g.wb_q[0].held && g.wb_q[0].due <= home_report::cycle)
          choices.push_back(a);
        default: if (g.rsp_q.size() > 0) choices.push_back(a);
      endcase
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function void choose_messages();
    int a;
    if (req_cur == null && raw_cur[0] == null) begin
      a = gap() ? -1 : pick_agent(0);
      if (raw_q[0].size() > 0) raw_cur[0] = raw_q[0].pop_front();
      else if (a >= 0) req_cur = agents[a].req_q[0];
      if (req_cur != null || raw_cur[0] != null) present_cycle[0] = home_report::cycle;
    end
    if (ack_cur == null && raw_cur[1] == null) begin
      a = gap() ? -1 : pick_agent(1);
      if (raw_q[1].size() > 0) raw_cur[1] = raw_q[1].pop_front();
      else if (a >= 0) ack_cur = agents[a].ack_q[0];
      if (ack_cur != null || raw_cur[1] != null) present_cycle[1] = home_report::cycle;
    end
    if (wb_cur == null && raw_cur[2] == null) begin
      a = gap() ? -1 : pick_agent(2);
      if (raw_q[2].size() > 0) raw_cur[2] = raw_q[2].pop_front();
      else if (a >= 0) begin
        wb_cur  = agents[a].wb_q[0];
        wb_beat = 0;
      end
      if (wb_cur != null || raw_cur[2] != null) present_cycle[2] = home_report::cycle;
    end
    if (rsp_cur == null && raw_cur[3] == null) begin
      a = gap() ? -1 : pick_agent(3);
      if (raw_q[3].size() > 0) raw_cur[3] = raw_q[3].pop_front();
      else if (a >= 0) begin
        rsp_cur  = agents[a].rsp_q[0];
        rsp_beat = 0;
      end
      if (rsp_cur != null || raw_cur[3] != null) present_cycle[3] = home_report::cycle;
    end
  endfunction

  function void drive();
    home_req_t    req;
    home_ack_t    ack;
    home_wb_t     wb;
    home_snprsp_t rsp;

    choose_messages();

    req = '0;
    if (raw_cur[0] != null) req = raw_cur[0].req;
    else if (req_cur != null) begin
      req.agent = HOME_AGENT_W'(req_cur.agent);
      req.trk = HOME_TRK_W'(req_cur.trk);
      req.op = req_cur.op;
      req.line = req_cur.line;
    end
    vif.agent_home_req_valid = raw_cur[0] != null || req_cur != null;
    vif.agent_home_req = req;

    ack = '0;
    if (raw_cur[1] != null) ack = raw_cur[1].ack;
    else if (ack_cur != null) begin
      ack.agent = HOME_AGENT_W'(ack_cur.agent);
      ack.line = ack_cur.line;
    end
    vif.agent_home_ack_valid = raw_cur[1] != null || ack_cur != null;
    vif.agent_home_ack = ack;

    // the second beat may wait, but no other beat goes between
    wb = '0;
    if (raw_cur[2] != null) wb = raw_cur[2].wb;
    else if (wb_cur != null) begin
      wb.agent = HOME_AGENT_W'(wb_cur.agent);
      wb.line = wb_cur.line;
      wb.beat = wb_beat;
      wb.dirty = wb_cur.dirty;
      wb.data = wb_beat ? wb_cur.data[511:256] : wb_cur.data[255:0];
    end
    vif.agent_home_wb_valid = raw_cur[2] != null || wb_cur != null;
    vif.agent_home_wb = wb;

    rsp = '0;
    if (raw_cur[3] != null) rsp = raw_cur[3].snprsp;
    else if (rsp_cur != null) begin
      rsp.agent = HOME_AGENT_W'(rsp_cur.agent);
      rsp.id = HOME_SNP_ID_W'(rsp_cur.id);
      rsp.hit = rsp_cur.hit;
      rsp.kept = rsp_cur.kept;
      rsp.beat = rsp_beat;
      rsp.data = rsp_cur.hit ? (rsp_beat ? rsp_cur.data[511:256] : rsp_cur.data[255:0]) : '0;
    end
    vif.agent_home_snprsp_valid = raw_cur[3] != null || rsp_cur != null;
    vif.agent_home_snprsp = rsp;

    for (int a = 0; a < HOME_AGENTS; a++) begin
      vif.agent_home_fill_ready[a] = !fabric_hold[a] && fill_q[a].size() < int'(cfg.queue_depth)
          && $urandom_range(99) < cfg.fill_ready_pct;
      vif.agent_home_snp_ready[a] = !fabric_hold[a] && snp_q[a].size() < int'(cfg.queue_depth)
          && snoop_ready_draw(a);
    end
  endfunction

  function void check_quiet_in_reset();
    if (vif.home_agent_req_ready || vif.home_agent_ack_ready || vif.home_agent_wb_ready
        || vif.home_agent_snprsp_ready || vif.home_agent_fill_valid || vif.home_agent_snp_valid
        || vif.home_mem_rd_valid || vif.home_mem_wr_valid || vif.home_mem_rdata_ready
        || vif.home_mem_wrsp_ready || vif.home_apb_pready)
      home_report::error("home takes or sends a transfer while home_ready is low");
  endfunction

  function void sample_inputs();
    // request
    if (vif.agent_home_req_valid && vif.home_agent_req_ready) begin
      if (raw_cur[0] != null) raw_cur[0] = null;
      else begin
        home_agent g = agents[req_cur.agent];
        reference.on_request(req_cur);
        void'(g.req_q.pop_front());
        req_cur = null;
      end
    end

    // CompAck
    if (vif.agent_home_ack_valid && vif.home_agent_ack_ready) begin
      acks++;
      if (cfg.trace)
        home_report::info($sformatf("CompAck line %h from agent %0d", vif.agent_home_ack.line,
                                    vif.agent_home_ack.agent));
      if (raw_cur[1] != null) raw_cur[1] = null;
      else begin
        home_agent g = agents[ack_cur.agent];
        reference.on_ack(ack_cur.agent, ack_cur.line);
        g.ack_taken(ack_cur.line);
        void'(g.ack_q.pop_front());
        ack_cur = null;
      end
    end

    // write-back beats
    if (vif.agent_home_wb_valid && vif.home_agent_wb_ready) begin
      if (cfg.trace)
        home_report::info($sformatf("write-back beat %0d line %h from agent %0d dirty %0d",
                                    vif.agent_home_wb.beat, vif.agent_home_wb.line,
                                    vif.agent_home_wb.agent, vif.agent_home_wb.dirty));
      if (raw_cur[2] != null) raw_cur[2] = null;
      else if (!wb_beat) wb_beat = 1;
      else begin
        wbs++;
        reference.on_wb(wb_cur);
        void'(agents[wb_cur.agent].wb_q.pop_front());
        wb_cur = null;
      end
    end

    // snoop response beats
    if (vif.agent_home_snprsp_valid && vif.home_agent_snprsp_ready) begin
      if (cfg.trace)
        home_report::info($sformatf("snoop response beat %0d id %0d from agent %0d hit %0d kept %0d",
                                    vif.agent_home_snprsp.beat, vif.agent_home_snprsp.id,
                                    vif.agent_home_snprsp.agent, vif.agent_home_snprsp.hit,
                                    vif.agent_home_snprsp.kept));
      if (raw_cur[3] != null) raw_cur[3] = null;
      else if (rsp_cur.hit && !rsp_beat) rsp_beat = 1;
      else begin
        snoop_answers++;
        reference.on_snoop_answer(rsp_cur);
        void'(agents[rsp_cur.agent].rsp_q.pop_front());
        rsp_cur = null;
      end
    end
  endfunction

  function void sample_memory();
    if (cfg.trace && vif.home_mem_wr_valid && vif.mem_home_wr_ready)
      home_report::info($sformatf("memory write beat %0d line %h id %0d", vif.home_mem_wr.beat,
                                  vif.home_mem_wr.line, vif.home_mem_wr.id));
    if (vif.home_mem_rd_valid && vif.mem_home_rd_ready) begin
      if (cfg.trace)
        home_report::info($sformatf("memory read line %h id %0d", vif.home_mem_rd.line,
                                    vif.home_mem_rd.id));
      read_issued[vif.home_mem_rd.line] = home_report::cycle;
      read_line[int'(vif.home_mem_rd.id)] = vif.home_mem_rd.line;
    end
    if (vif.mem_home_rdata_valid && vif.home_mem_rdata_ready && !vif.mem_home_rdata.beat
        && read_line.exists(int'(vif.mem_home_rdata.id)))
      read_returned[read_line[int'(vif.mem_home_rdata.id)]] = home_report::cycle;
  endfunction

  function void sample_outputs();
    if (vif.home_agent_fill_valid && vif.agent_home_fill_ready[vif.home_agent_fill.agent]) begin
      home_fill_t fill = vif.home_agent_fill;
      int a = int'(fill.agent);
      if (cfg.trace)
        home_report::info($sformatf("fill beat %0d to agent %0d trk %0d grant %s", fill.beat, a,
                                    fill.trk, fill.grant.name()));
      // a beat taken in the cycle the agent's ready falls is discarded with the agent's queue
      if (agent_ready[a] || !ready_seen[a]) reference.on_fill(fill, agent_ready[a]);
      if (fill.beat && agent_ready[a]) grants++;
      if (agent_ready[a]) begin
        fill_q[a].push_back(fill);
        fill_due[a].push_back(home_report::cycle + longint'($urandom_range(cfg.deliver_delay_max)));
      end
    end
    if (vif.home_agent_snp_valid && vif.agent_home_snp_ready[vif.home_agent_snp.agent]) begin
      home_snp_t snp = vif.home_agent_snp;
      int a = int'(snp.agent);
      snoops++;
      if (agent_ready[a] || !ready_seen[a]) reference.on_snoop(snp, agent_ready[a]);
      if (cfg.trace)
        home_report::info($sformatf("snoop %s line %h to agent %0d id %0d", snp.kind.name(),
                                    snp.line, a, snp.id));
      if (agent_ready[a]) begin
        snp_q[a].push_back(snp);
        snp_due[a].push_back(home_report::cycle + longint'($urandom_range(cfg.deliver_delay_max)));
      end
      snoop_log.push_back('{agent: a, line: snp.line, kind: snp.kind, cycle: home_report::cycle});
    end
    if (watch_snoops) watch_snoop_channel();
    check_snoop_wait();
    ready_seen = agent_ready;
  endfunction

  function void watch_snoop_channel();
    if (vif.home_agent_snp_valid)
      shown_log.push_back('{agent: int'(vif.home_agent_snp.agent), id: int'(vif.home_agent_snp.id),
                            cycle: home_report::cycle});
    if (vif.table_snoop_job_take)
      job_log.push_back('{lte: int'(vif.table_snoop_job.lte), line: vif.table_snoop_job.line,
                          targets: vif.table_snoop_job.targets, cycle: home_report::cycle});
  endfunction

  // the first cycle after a job in which its snoop to the agent is shown, or -1
  function longint first_shown(int a, int id, longint after);
    foreach (shown_log[i])
      if (shown_log[i].agent == a && shown_log[i].id == id && shown_log[i].cycle > after)
        return shown_log[i].cycle;
    return -1;
  endfunction

  // A snoop that the home has shown and withdrawn must be taken before its agent's ready has
  // been high for snoop_ready_limit cycles. Cycles in which the channel carries another snoop
  // are not counted, because the home sends one snoop per cycle.
  function void check_snoop_wait();
    bit taken = vif.home_agent_snp_valid && vif.agent_home_snp_ready[vif.home_agent_snp.agent];
    if (vif.home_agent_snp_valid) begin
      int a = int'(vif.home_agent_snp.agent);
      line_t line = vif.home_agent_snp.line;
      if (taken) snoop_waiting[a].delete(line);
      else if (agent_ready[a] && !snoop_waiting[a].exists(line)) snoop_waiting[a][line] = 0;
    end
    if (taken) return;
    for (int a = 0; a < HOME_AGENTS; a++) begin
      line_t line;
      line_t late[$];
      if (!vif.agent_home_snp_ready[a] || !agent_ready[a] || snoop_waiting[a].first(line) == 0) continue;
      do begin
        if (++snoop_waiting[a][line] > int'(cfg.snoop_ready_limit)) late.push_back(line);
      end while (snoop_waiting[a].next(line) != 0);
      foreach (late[i]) begin
        home_report::error($sformatf("snoop of line %h shown to agent %0d not taken in %0d cycles of its ready with the channel free",
                                     late[i], a, cfg.snoop_ready_limit));
        snoop_waiting[a].delete(late[i]);
      end
    end
  endfunction

  function int snoops_taken(int a, line_t line, longint after = -1, int kind = -1);
    int n = 0;
    foreach (snoop_log[i])
      if (snoop_log[i].agent == a && snoop_log[i].line == line && snoop_log[i].cycle > after
          && (kind < 0 || int'(snoop_log[i].kind) == kind))
        n++;
    return n;
  endfunction

  // the fabric keeps each agent's order, and the agent takes what reaches it
  function void deliver();
    for (int a = 0; a < HOME_AGENTS; a++) begin
      if (fill_q[a].size() > 0 && fill_due[a][0] <= home_report::cycle) begin
        agents[a].take_fill(fill_q[a].pop_front());
        void'(fill_due[a].pop_front());
      end
      if (snp_q[a].size() > 0 && snp_due[a][0] <= home_report::cycle) begin
        agents[a].take_snoop(snp_q[a].pop_front());
        void'(snp_due[a].pop_front());
      end
    end
  endfunction

  function void watchdog();
    longint limit = longint'(cfg.watchdog);
    foreach (reference.open[k]) begin
      home_request r = reference.open[k];
      if (home_report::cycle - r.accept_cycle > limit) begin
        home_report::error($sformatf("%s accepted at %0d, no fill after %0d cycles",
                                     r.describe(), r.accept_cycle, limit));
        hung = 1;
        return;
      end
    end
    for (int c = 0; c < 4; c++) begin
      bit presented = raw_cur[c] != null || (c == 0 && req_cur != null)
          || (c == 1 && ack_cur != null) || (c == 2 && wb_cur != null) || (c == 3 && rsp_cur != null);
      if (presented && home_report::cycle - present_cycle[c] > limit) begin
        home_report::error($sformatf("channel %0d (request, CompAck, write-back, snoop response) not taken for %0d cycles",
                                     c, limit));
        hung = 1;
        return;
      end
    end
  endfunction

  function void sample();
    bit ready = vif.home_ready;
    if (!ready) begin
      if (home_report::cycle > 2) check_quiet_in_reset();
      home_was_ready = 0;
      return;
    end
    if (!home_was_ready) home_ready_rise = home_report::cycle;
    home_was_ready = 1;

    sample_inputs();
    sample_outputs();
    sample_memory();
    deliver();
    for (int a = 0; a < HOME_AGENTS; a++) begin
      agents[a].step();
      foreach (agents[a].changed[i]) reference.touch(agents[a].changed[i]);
      agents[a].changed.delete();
    end
    reference.check_changed();
    if (home_report::cycle % 64 == 0) watchdog();
  endfunction

  // an agent's ready bit is a flop of the agent, so it changes just after a rising edge of clk
  task drive_ready();
    forever begin
      logic [HOME_AGENTS-1:0] ready;
      @(posedge vif.clk);
      foreach (agent_ready[a]) ready[a] = agent_ready[a];
      vif.agent_home_ready <= ready;
    end
  endtask

  // the home's outputs are unknown until it enters its first reset
  task power_up();
    wait (vif.rst_n === 1'b0);
    repeat (ENTRY_EDGES) @(posedge vif.clk);
    powered = 1;
  endtask

  task run();
    fork
      drive_ready();
      power_up();
    join_none
    forever begin
      @(negedge vif.clk);
      home_report::cycle++;
      drive();
      #QUARTER;
      if (powered) sample();
      ->sampled;
      if (hung) finish();
      if (home_report::cycle >= longint'(cfg.test_cycles)) begin
        home_report::error($sformatf("test did not finish within %0d cycles", cfg.test_cycles));
        finish();
      end
    end
  endtask

  // tests change the models between the sampling of one cycle and the driving of the next
  task cycles(int n);
    repeat (n) @(sampled);
  endtask

  // Home reset: agents and memory go with it. The home works on until home_ready falls, so the
  // agents are reset with it then, save on the first reset, which starts from an unknown state.
  // With early set rst_n falls just ahead of a rising edge.
  task reset_home(int length = 20, bit early = 0);
    @(sampled);
    if (early) #(QUARTER - EARLY);
    vif.rst_n = 0;
    if (released) entry_delay();
    for (int a = 0; a < HOME_AGENTS; a++) begin
      agents[a].reset();
      fill_q[a].delete();
      fill_due[a].delete();
      snp_q[a].delete();
      snp_due[a].delete();
      snoop_waiting[a].delete();
    end
    req_cur = null;
    ack_cur = null;
    wb_cur = null;
    rsp_cur = null;
    foreach (raw_cur[c]) raw_cur[c] = null;
    cycles(length);
    reference.home_reset();
    vif.rst_n = 1;
    released = 1;
    ready_delay();
  endtask

  task entry_delay();
    int n = 0;
    while (vif.home_ready && n <= 2 * ENTRY_EDGES) begin
      @(sampled);
      n++;
    end
    if (n != ENTRY_EDGES)
      home_report::error($sformatf("home_ready fell %0d rising edges after rst_n, expected %0d", n,
                                   ENTRY_EDGES));
  endtask

  // the home keeps home_ready low for its clearing after the synchronizer
  task ready_delay();
    int n = 0;
    while (!vif.home_ready && n <= 400) begin
      @(sampled);
      n++;
    end
    home_report::info($sformatf("home_ready rose %0d cycles after the reset release", n));
    if (n != int'(HOME_READY_DELAY))
      home_report::error($sformatf("home_ready rose %0d cycles after the reset release, expected %0d",
                                   n, HOME_READY_DELAY));
  endtask

  // an agent's ready falls, it forgets everything, and rises again. With now set the ready
  // falls in the next cycle rather than the one after
  task reset_agent(int a, int length = 20, bit now = 0);
    if (!now) @(sampled);
    home_report::info($sformatf("agent %0d reset for %0d cycles", a, length));
    agent_ready[a] = 0;
    agents[a].in_reset = 1;
    reference.agent_reset(a);
    agents[a].reset();
    fill_q[a].delete();
    fill_due[a].delete();
    snp_q[a].delete();
    snp_due[a].delete();
    snoop_waiting[a].delete();
    if (req_cur != null && req_cur.agent == a) req_cur = null;
    if (ack_cur != null && ack_cur.agent == a) ack_cur = null;
    if (wb_cur != null && wb_cur.agent == a) wb_cur = null;
    if (rsp_cur != null && rsp_cur.agent == a) rsp_cur = null;
    cycles(length);
    agent_ready[a] = 1;
    agents[a].in_reset = 0;
  endtask

  // APB, two cycles per access
  task apb(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
           output bit slverr, input bit [3:0] strb = 4'hf, input bit expect_waits = 0);
    int waits = 0;
    @(negedge vif.clk);
    vif.apb_home_psel = 1;
    vif.apb_home_penable = 0;
    vif.apb_home_pwrite = write;
    vif.apb_home_paddr = addr;
    vif.apb_home_pwdata = wdata;
    vif.apb_home_pstrb = write ? strb : 4'h0;
    vif.apb_home_pprot = 3'($urandom());
    @(negedge vif.clk);
    vif.apb_home_penable = 1;
    forever begin
      #QUARTER;
      if (vif.home_apb_pready) break;
      waits++;
      if (waits > 1000) begin
        home_report::error($sformatf("APB access to %h never completed", addr));
        break;
      end
      @(negedge vif.clk);
    end
    if (waits > 0 && !expect_waits)
      home_report::error($sformatf("APB access to %h took %0d wait states", addr, waits));
    rdata  = vif.home_apb_prdata;
    slverr = vif.home_apb_pslverr;
    @(negedge vif.clk);
    vif.apb_home_psel = 0;
    vif.apb_home_penable = 0;
  endtask

  task write_reg(bit [11:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit slverr;
    apb(1, addr, data, rdata, slverr);
    if (slverr) home_report::error($sformatf("APB write %h flagged PSLVERR", addr));
  endtask

  task read_reg(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    apb(0, addr, 0, data, slverr);
    if (slverr) home_report::error($sformatf("APB read %h flagged PSLVERR", addr));
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] expect_value, bit [31:0] mask = '1, string what = "");
    bit [31:0] data;
    read_reg(addr, data);
    if ((data & mask) != (expect_value & mask))
      home_report::error($sformatf("register %h%s reads %h, expected %h (mask %h)", addr,
                                   what == "" ? "" : {" ", what}, data, expect_value, mask));
  endtask

  function bit agents_busy();
    foreach (agents[a]) if (agents[a].busy()) return 1;
    return 0;
  endfunction

  function bit fabric_busy();
    for (int a = 0; a < HOME_AGENTS; a++) if (fill_q[a].size() > 0 || snp_q[a].size() > 0) return 1;
    return 0;
  endfunction

  function bit channels_busy();
    foreach (raw_cur[c]) if (raw_cur[c] != null || raw_q[c].size() > 0) return 1;
    return req_cur != null || ack_cur != null || wb_cur != null || rsp_cur != null;
  endfunction

  function bit settled();
    return reference.open_count() == 0 && !agents_busy() && !fabric_busy() && !channels_busy()
        && mem.outstanding() == 0;
  endfunction

  // wait until nothing moves for quiet cycles, within limit cycles
  task wait_settled(int limit = 0, int quiet = 200, string what = "traffic");
    longint deadline = home_report::cycle + (limit > 0 ? longint'(limit) : longint'(cfg.watchdog));
    longint last_write = mem.writes();
    int calm = 0;
    while (calm < quiet) begin
      @(sampled);
      if (settled() && mem.writes() == last_write) calm++;
      else calm = 0;
      last_write = mem.writes();
      if (home_report::cycle > deadline || hung) begin
        home_report::error($sformatf("%s did not settle: %0d requests open, agents busy %0d, fabric busy %0d, channels busy %0d, memory outstanding %0d",
                                     what, reference.open_count(), agents_busy(), fabric_busy(),
                                     channels_busy(), mem.outstanding()));
        hung = 1;
        break;
      end
    end
  endtask

  task wait_random_done(int limit = 0);
    longint deadline = home_report::cycle + (limit > 0 ? longint'(limit) : longint'(cfg.test_cycles));
    while (random_left() > 0 && home_report::cycle < deadline && !hung) @(sampled);
    if (random_left() > 0) home_report::error($sformatf("%0d random requests never issued", random_left()));
  endtask

  // traffic stops, every agent gives up what it holds, and memory must then hold every line
  task drain(bit expect_clean_log = 1);
    bit [31:0] count;
    stop_random();
    wait_settled(0, 50, "traffic before the drain");
    foreach (agents[a]) agents[a].give_up_all();
    wait_settled(200000, 200, "drain");
    reference.check_all_answered();
    void'(reference.check_memory());
    if (expect_clean_log) begin
      read_reg(12'h018, count);
      if (count[3:0] != 0 || count[15:8] != 0) begin
        bit [31:0] info;
        read_reg(12'h020, info);
        home_report::error($sformatf("error log holds %0d entries (%0d lost), oldest code %0d agent %0d",
                                     count[3:0], count[15:8], info[3:0], info[9:4]));
      end
    end
  endtask

  task wait_filled(home_request r, int limit = 2000);
    int n = 0;
    while (r != null && !r.installed && !r.dropped && n < limit) begin
      @(sampled);
      n++;
    end
    if (r != null && !r.installed && !r.dropped)
      home_report::error($sformatf("%s not filled within %0d cycles", r.describe(), limit));
  endtask

  task wait_cycles_until_snooped(int a, line_t line, int count, int limit = 2000);
    int n = 0;
    while (snoops_seen(a, line) < count && n < limit) begin
      @(sampled);
      n++;
    end
  endtask

  function int snoops_seen(int a, line_t line, int kind = -1);
    int n = 0;
    foreach (agents[a].seen_snoops[i])
      if (agents[a].seen_snoops[i].line == line && (kind < 0 || int'(agents[a].seen_snoops[i].kind) == kind))
        n++;
    return n;
  endfunction

  function void finish();
    $display("INFO  %0d requests accepted, %0d grants, %0d CompAcks, %0d snoops, %0d snoop answers, %0d write-backs, %0d memory reads, %0d memory writes",
             reference.accepted, grants, acks, snoops, snoop_answers, wbs, mem.reads(), mem.writes());
    if (reference.fill_interleaves > 0)
      $display("INFO  %0d fills of different agents interleaved on the fill channel",
               reference.fill_interleaves);
    home_report::errors += mem.errors();
    if (home_report::errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", home_report::errors);
    $finish;
  endfunction
endclass
