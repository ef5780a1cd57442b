class home_tests;
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_STATUS = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_COUNT_CLEAR = 12'h00c;
  localparam bit [11:0] REG_IRQ_EN = 12'h010;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h014;
  localparam bit [11:0] REG_LOG_COUNT = 12'h018;
  localparam bit [11:0] REG_LOG_POP = 12'h01c;
  localparam bit [11:0] REG_LOG_INFO = 12'h020;
  localparam bit [11:0] REG_LOG_LINE_LO = 12'h024;
  localparam bit [11:0] REG_LOG_LINE_HI = 12'h028;
  localparam bit [11:0] REG_AGENT_READY_LO = 12'h030;
  localparam bit [11:0] REG_AGENT_READY_HI = 12'h034;
  localparam bit [11:0] REG_SWEEP_PEND_LO = 12'h038;
  localparam bit [11:0] REG_SWEEP_PEND_HI = 12'h03c;
  localparam bit [11:0] REG_REQ_COUNT = 12'h040;
  localparam bit [11:0] REG_SNOOP_COUNT = 12'h044;
  localparam bit [11:0] REG_EVICT_COUNT = 12'h048;
  localparam bit [11:0] REG_MEM_READ_COUNT = 12'h04c;
  localparam bit [11:0] REG_MEM_WRITE_COUNT = 12'h050;

  localparam line_t BASE = 42'h2_0000;
  localparam int SETS = HOME_SF_SETS;
  localparam int INVALIDATE = 0;
  localparam int SHARE = 1;
  // requests the home holds ahead of its request buffer
  localparam int REQ_AHEAD = 2;
  // The specification gives no latency for a snoop, so a generous bound is used instead. A snoop
  // must be taken within this many cycles of its request's acceptance while its agent's ready
  // is high often enough, and the fill must follow within as many cycles of the snoop.
  localparam int SNOOP_BOUND = 200;
  // cycles that a snoop not taken is shown before it gives way to the one behind it
  localparam int SNOOP_HOLD = 4;

  home_env    env;
  home_config cfg;

  function new(home_env env);
    this.env = env;
    this.cfg = env.cfg;
  endfunction

  task run(string name);
    env.reset_home();
    case (name)
      "grant_not_held_shared":        grant_not_held(HOME_OP_READ_SHARED);
      "grant_not_held_own":           grant_not_held(HOME_OP_READ_OWN);
      "grant_shared_shared":          grant_shared_shared();
      "grant_shared_own":             grant_shared_own(1);
      "grant_shared_own_outsider":    grant_shared_own(0);
      "grant_owned_own_hit":          grant_owned_own_hit();
      "grant_owned_own_miss":         grant_owned_own_miss();
      "grant_owned_shared_hit_keep":  grant_owned_shared_hit(1);
      "grant_owned_shared_hit_drop":  grant_owned_shared_hit(0);
      "grant_owned_shared_miss":      grant_owned_shared_miss();
      "grant_owned_requester_own":    grant_owned_requester(HOME_OP_READ_OWN);
      "grant_owned_requester_shared": grant_owned_requester(HOME_OP_READ_SHARED);
      "evict_owned":                  evict_owned();
      "evict_shared":                 evict_shared();
      "sf_evict_owned":               sf_evict(1, 0);
      "sf_evict_shared":              sf_evict(0, 0);
      "evict_owned_crossing_wb":      sf_evict(1, 1);
      "wb_overtakes_compack":         wb_overtakes_compack();
      "owner_rerequest_before_wb":    owner_rerequest_before_wb();
      "owner_rerequest_behind":       owner_rerequest_behind();
      "clean_wb_after_forward":       clean_wb_after_forward();
      "readown_many_sharers":         readown_many_sharers();
      "sf_same_set_consecutive":      sf_same_set(HOME_SF_WAYS - 1);
      "sf_same_set_full":             sf_same_set(HOME_SF_WAYS);
      "sf_set_all_busy":              sf_set_all_busy();
      "general_pool_full_wb":         general_pool_full_wb();
      "evict_pool_empty":             evict_pool_empty();
      "write_buffer_full":            write_buffer_full();
      "wb_then_reread":               wb_then_reread();
      "reread_behind_write":          reread_behind_write();
      "fill_pair_one_agent":          fill_pair_one_agent();
      "one_line_64_agents":           one_line_64_agents();
      "perf_random_grants":           perf_random_grants();
      "perf_first_fill":              perf_first_fill();
      "rand_few_lines":               rand_few_lines();
      "rand_4_agents":                rand_4_agents();
      "rand_many_lines":              rand_many_lines();
      "rand_64_agents":               rand_64_agents();
      "rand_one_set":                 rand_one_set();
      "rand_mem_backpressure":        rand_mem_backpressure();
      "reset_agent_mid_traffic":      reset_agent_mid_traffic();
      "reset_requester_owner_wb":     reset_requester_owner_wb();
      "reset_home_mid_traffic":       reset_home_mid_traffic();
      "reset_home_async":             reset_home_mid_traffic(1);
      "reset_queued_request":         reset_queued_request();
      "reset_after_wb":               reset_after_wb();
      "reset_owner_snoop_pending":    reset_owner_snoop_pending();
      "reset_wb_before_compack":      reset_wb_before_compack();
      "reset_requester_fill_pending": reset_requester_fill_pending();
      "reset_first_cycle":            reset_first_cycle();
      "regs_reset_values":            regs_reset_values();
      "regs_access":                  regs_access();
      "regs_counters":                regs_counters();
      "err_opcode":                   err_opcode();
      "err_not_ready":                err_not_ready();
      "err_ack":                      err_ack();
      "err_wb_owner":                 err_wb_owner();
      "err_wb_beat":                  err_wb_beat();
      "err_snp_id":                   err_snp_id();
      "err_snp_agent":                err_snp_agent();
      "err_snp_beat":                 err_snp_beat();
      "err_log_overflow":             err_log_overflow();
      "err_log_same_cycle":           err_log_same_cycle();
      "snoop_full_queues":            snoop_full_queues();
      "reset_queued_rerequest":       reset_queued_rerequest();
      "sf_waiters_other_sets":        sf_waiters_other_sets();
      "line_zero_after_reset":        line_zero_after_reset();
      "set_zero_after_reset":         set_zero_after_reset();
      "reset_queued_victim":          reset_queued_victim();
      "request_buffer_full":          request_buffer_full();
      "wb_pool_full":                 wb_pool_full();
      "reset_half_wb":                reset_half_wb();
      "reset_owner_wb_pending":       reset_owner_wb_pending();
      "reset_owner_at_lookup":        reset_owner_at_lookup();
      "err_lost_saturates":           err_lost_saturates();
      "reset_overlap_other_wb":       reset_wb_after_ack(1);
      "reset_wb_after_ack":           reset_wb_after_ack(0);
      "reset_ack_queued":             reset_ack_queued();
      "reset_request_in_skid":        reset_request_in_skid();
      "reset_requester_at_accept":    reset_requester_at_accept();
      "reset_ack_at_accept":          reset_ack_at_accept();
      "reset_ack_leaving_queue":      reset_ack_leaving_queue();
      "reset_wb_queued":              reset_wb_queued();
      "reset_owner_before_snoop":     reset_owner_before_snoop();
      "snoop_ready_toggling":         snoop_ready_toggling();
      "snoop_ready_random":           snoop_ready_random();
      "reset_holder_during_txn":      reset_holder_during_txn();
      "err_snp_swept_beat_gap":       err_snp_swept_beat_gap();
      "snoop_entry_fairness":         snoop_entry_fairness();
      default: home_report::error($sformatf("unknown test %s", name));
    endcase
  endtask

  // helpers
  function line_t set_line(int set, int tag);
    return line_t'(BASE) + line_t'(tag) * line_t'(SETS) + line_t'(set);
  endfunction

  task settle(int quiet = 30);
    env.wait_settled(0, quiet, "directed step");
  endtask

  task fetch(int a, line_t line, home_op_e op, bit modify = 0);
    home_request r = env.agents[a].request(line, op);
    env.wait_filled(r);
    if (modify) env.agents[a].write(line);
    settle();
  endtask

  task own(int a, line_t line, bit modify = 1);
    fetch(a, line, HOME_OP_READ_OWN, modify);
  endtask

  task share(int a, line_t line);
    fetch(a, line, HOME_OP_READ_SHARED);
  endtask

  function void expect_snoops(int a, line_t line, int count, int kind = -1, string what = "");
    int seen = env.snoops_seen(a, line, kind);
    if (seen != count)
      home_report::error($sformatf("%sagent %0d got %0d snoops%s of line %h, expected %0d",
                                   what == "" ? "" : {what, ": "}, a, seen,
                                   kind == INVALIDATE ? " (INVALIDATE)" :
                                   kind == SHARE ? " (SHARE)" : "", line, count));
  endfunction

  function void expect_state(int a, line_t line, agent_state_e state);
    if (env.agents[a].state_of(line) != state)
      home_report::error($sformatf("agent %0d holds line %h %s, expected %s", a, line,
                                   env.agents[a].state_of(line).name(), state.name()));
  endfunction

  function void expect_memory(line_t line, string what = "");
    if (env.mem.peek(line) != env.reference.golden_of(line))
      home_report::error($sformatf("memory of line %h not up to date%s", line,
                                   what == "" ? "" : {" ", what}));
  endfunction

  function void expect_delta(string what, longint start, longint later, longint delta);
    if (later - start != delta)
      home_report::error($sformatf("%s changed by %0d, expected %0d", what, later - start, delta));
  endfunction

  function void expect_waiting(home_request r, string why);
    if (r.filled) home_report::error($sformatf("%s filled while %s", r.describe(), why));
  endfunction

  // grant table
  task grant_not_held(home_op_e op);
    line_t line = BASE + 42'h55;
    longint reads = env.mem.reads();
    longint snoops = env.snoops;
    fetch(3, line, op, op == HOME_OP_READ_OWN);
    expect_delta("memory reads", reads, env.mem.reads(), 1);
    expect_delta("snoops", snoops, env.snoops, 0);
    expect_state(3, line, op == HOME_OP_READ_OWN ? AGENT_OWNED : AGENT_SHARED);
    env.drain();
  endtask

  task grant_shared_shared();
    line_t line = BASE + 42'h9;
    longint reads;
    longint snoops;
    share(1, line);
    share(2, line);
    reads = env.mem.reads();
    snoops = env.snoops;
    share(3, line);
    expect_delta("memory reads", reads, env.mem.reads(), 1);
    expect_delta("snoops", snoops, env.snoops, 0);

    // every sharer must be on record
    own(4, line);
    for (int a = 1; a <= 3; a++) expect_snoops(a, line, 1, INVALIDATE);
    expect_snoops(4, line, 0);
    env.drain();
  endtask

  task grant_shared_own(bit requester_shares);
    line_t line = BASE + 42'h21;
    int requester = requester_shares ? 2 : 5;
    longint reads;
    share(1, line);
    share(2, line);
    share(3, line);
    reads = env.mem.reads();
    own(requester, line);
    expect_delta("memory reads", reads, env.mem.reads(), 1);
    for (int a = 1; a <= 3; a++) expect_snoops(a, line, a == requester ? 0 : 1, INVALIDATE);
    expect_snoops(requester, line, 0);
    env.drain();
  endtask

  task grant_owned_own_hit();
    line_t line = BASE + 42'h33;
    longint reads;
    longint writes;
    own(1, line);
    reads = env.mem.reads();
    writes = env.mem.writes();
    own(2, line);
    expect_snoops(1, line, 1, INVALIDATE);
    expect_delta("memory reads", reads, env.mem.reads(), 0);
    // the owner's data is written to memory as it passes on, because a snoop hit counts as dirty
    expect_delta("memory writes", writes, env.mem.writes(), 1);
    expect_state(1, line, AGENT_INVALID);
    env.drain();
  endtask

  // the owner decides to write the line back, then answers the snoop with a miss
  task grant_owned_own_miss();
    line_t line = BASE + 42'h34;
    home_request r;
    own(1, line);
    env.agents[1].evict_on_snoop[line] = 1;
    env.agents[1].hold_wbs = 1;
    r = env.agents[2].request(line, HOME_OP_READ_OWN);
    env.wait_cycles_until_snooped(1, line, 1);
    env.cycles(60);
    expect_snoops(1, line, 1, INVALIDATE);
    expect_waiting(r, "the owner's write-back is held");
    env.agents[1].release_all();
    env.wait_filled(r);
    env.agents[2].write(line);
    settle();
    expect_state(2, line, AGENT_OWNED);
    env.drain();
  endtask

  task grant_owned_shared_hit(bit keep);
    line_t line = BASE + 42'h35;
    longint writes;
    own(1, line);
    env.agents[1].keep_choice = keep;
    writes = env.mem.writes();
    share(2, line);
    expect_snoops(1, line, 1, SHARE);
    expect_delta("memory writes", writes, env.mem.writes(), 1);
    expect_memory(line, "after a SHARE hit");
    expect_state(1, line, keep ? AGENT_SHARED : AGENT_INVALID);

    // the holders recorded afterwards are the requester and a keeping owner
    own(3, line);
    expect_snoops(1, line, keep ? 2 : 1);
    expect_snoops(2, line, 1, INVALIDATE);
    env.drain();
  endtask

  task grant_owned_shared_miss();
    line_t line = BASE + 42'h36;
    home_request r;
    own(1, line);
    env.agents[1].evict_on_snoop[line] = 1;
    env.agents[1].hold_wbs = 1;
    r = env.agents[2].request(line, HOME_OP_READ_SHARED);
    env.wait_cycles_until_snooped(1, line, 1);
    env.cycles(60);
    expect_snoops(1, line, 1, SHARE);
    expect_waiting(r, "the owner's write-back is held");
    env.agents[1].release_all();
    env.wait_filled(r);
    settle();
    expect_memory(line, "after a dirty write-back met a SHARE miss");
    own(3, line);
    expect_snoops(1, line, 1);
    expect_snoops(2, line, 1, INVALIDATE);
    env.drain();
  endtask

  task grant_owned_requester(home_op_e op);
    line_t line = BASE + 42'h37;
    home_request r;
    own(1, line);
    void'(env.agents[1].evict(line, 1));
    r = env.agents[1].request(line, op);
    env.cycles(80);
    expect_waiting(r, "its own write-back is held");
    expect_snoops(1, line, 0);
    env.agents[1].release_all();
    env.wait_filled(r);
    settle();
    expect_memory(line, "after the requester's dirty write-back");
    expect_snoops(1, line, 0);
    env.drain();
  endtask

  // agent evictions
  task evict_owned();
    line_t line = BASE + 42'h41;
    own(1, line);
    void'(env.agents[1].evict(line));
    settle();
    expect_memory(line, "after the write-back");
    share(2, line);
    expect_snoops(1, line, 0);
    env.drain();
  endtask

  task evict_shared();
    line_t line = BASE + 42'h42;
    share(1, line);
    void'(env.agents[1].evict(line));
    own(2, line);
    expect_snoops(1, line, 1, INVALIDATE);
    env.drain();
  endtask

  // the ninth line of a set forces a snoop filter eviction
  task sf_evict(bit owned, bit crossing);
    int set = 77 % SETS;
    int victims = 0;
    line_t victim;
    home_request r;
    longint writes;
    bit [31:0] evicts_before;
    bit [31:0] evicts_after;

    for (int t = 0; t < HOME_SF_WAYS; t++) fetch(1, set_line(set, t), owned ? HOME_OP_READ_OWN : HOME_OP_READ_SHARED, owned);
    if (crossing) begin
      for (int t = 0; t < HOME_SF_WAYS; t++) env.agents[1].evict_on_snoop[set_line(set, t)] = 1;
      env.agents[1].hold_wbs = 1;
    end
    env.read_reg(REG_EVICT_COUNT, evicts_before);
    writes = env.mem.writes();
    r = env.agents[2].request(set_line(set, HOME_SF_WAYS), HOME_OP_READ_OWN);
    if (crossing) begin
      for (int n = 0; n < 400 && env.agents[1].seen_snoops.size() == 0; n++) env.cycles(1);
      env.cycles(60);
      if (env.mem.writes() != writes) home_report::error("eviction wrote memory before the write-back came");
      env.agents[1].release_all();
    end
    env.wait_filled(r);
    settle();

    for (int t = 0; t < HOME_SF_WAYS; t++) begin
      if (env.snoops_seen(1, set_line(set, t)) > 0) begin
        victims++;
        victim = set_line(set, t);
        expect_snoops(1, victim, 1, INVALIDATE, "victim");
        if (owned) expect_state(1, victim, AGENT_INVALID);
      end
    end
    if (victims != 1)
      home_report::error($sformatf("%0d lines of the set were snooped, expected one victim", victims));
    else if (owned) begin
      expect_memory(victim, "after its eviction");
      expect_delta("memory writes", writes, env.mem.writes(), 1);
    end
    env.read_reg(REG_EVICT_COUNT, evicts_after);
    expect_delta("EVICT_COUNT", evicts_before, evicts_after, 1);
    env.drain();
  endtask

  // the write-back reaches the home before the CompAck of the same grant
  task wb_overtakes_compack();
    line_t line = BASE + 42'h61;
    home_request r;
    longint wbs;
    env.agents[1].hold_acks = 1;
    r = env.agents[1].request(line, HOME_OP_READ_OWN);
    env.wait_filled(r);
    env.agents[1].write(line);
    wbs = env.wbs;
    void'(env.agents[1].evict(line));
    for (int n = 0; n < 400 && env.wbs == wbs; n++) env.cycles(1);
    if (env.wbs == wbs) home_report::error("the write-back was not taken while the CompAck waited");
    env.cycles(30);
    env.agents[1].release_all();
    settle();
    expect_memory(line, "after a write-back that overtook its CompAck");
    own(2, line);
    expect_snoops(1, line, 0);
    env.drain();
  endtask

  task owner_rerequest_before_wb();
    line_t line = BASE + 42'h62;
    home_request mine;
    home_request other;
    own(1, line);
    void'(env.agents[1].evict(line, 1));
    mine = env.agents[1].request(line, HOME_OP_READ_OWN);
    env.cycles(10);
    other = env.agents[2].request(line, HOME_OP_READ_OWN);
    env.cycles(60);
    expect_waiting(mine, "its own write-back is held");
    expect_waiting(other, "an earlier request of the line waits");
    env.agents[1].release_all();
    env.wait_filled(mine);
    env.agents[1].write(line);
    env.wait_filled(other);
    env.agents[2].write(line);
    if (mine.fill_cycle > other.fill_cycle) home_report::error("the later request was filled first");
    expect_snoops(1, line, 1, INVALIDATE);
    env.drain();
  endtask

  // the owner's write-back crosses the snoop of another agent's request, and the owner asks
  // again before its write-back is sent
  task owner_rerequest_behind();
    line_t line = BASE + 42'h63;
    home_request first;
    home_request again;
    own(1, line);
    env.agents[1].evict_on_snoop[line] = 1;
    env.agents[1].hold_wbs = 1;
    first = env.agents[2].request(line, HOME_OP_READ_OWN);
    env.wait_cycles_until_snooped(1, line, 1);
    env.cycles(20);
    again = env.agents[1].request(line, HOME_OP_READ_OWN);
    env.cycles(40);
    expect_waiting(first, "the owner's write-back is held");
    expect_waiting(again, "an earlier request of the line waits");
    env.agents[1].release_all();
    env.wait_filled(first);
    env.agents[2].write(line);
    env.wait_filled(again);
    env.agents[1].write(line);
    expect_snoops(2, line, 1, INVALIDATE);
    env.drain();
  endtask

  // ownership passes without a memory write, and the new owner returns the line unchanged
  task clean_wb_after_forward();
    line_t line = BASE + 42'h64;
    own(1, line);
    own(2, line, 0);
    void'(env.agents[2].evict(line));
    settle();
    share(3, line);
    env.drain();
  endtask

  task readown_many_sharers();
    line_t line = BASE + 42'h65;
    int sharers = 48;
    bit [31:0] start;
    bit [31:0] later;
    for (int a = 0; a < sharers; a++) void'(env.agents[a].request(line, HOME_OP_READ_SHARED));
    settle();
    for (int a = 0; a < sharers; a++) expect_state(a, line, AGENT_SHARED);
    env.read_reg(REG_SNOOP_COUNT, start);
    own(60, line);
    env.read_reg(REG_SNOOP_COUNT, later);
    for (int a = 0; a < sharers; a++) expect_snoops(a, line, 1, INVALIDATE);
    expect_delta("SNOOP_COUNT", start, later, sharers);
    env.drain();
  endtask

  // two new lines of one set look the set up in consecutive cycles
  task sf_same_set(int held_ways);
    int set = 200 % SETS;
    line_t a_line = set_line(set, 20);
    line_t b_line = set_line(set, 21);
    home_request a_req;
    home_request b_req;
    for (int t = 0; t < held_ways; t++) own(10 + t, set_line(set, t));
    a_req = env.agents[1].request(a_line, HOME_OP_READ_OWN);
    b_req = env.agents[2].request(b_line, HOME_OP_READ_OWN);
    env.wait_filled(a_req);
    env.wait_filled(b_req);
    home_report::info($sformatf("the two requests were accepted %0d cycles apart",
                                b_req.accept_cycle - a_req.accept_cycle));
    settle();
    env.agents[1].write(a_line);
    env.agents[2].write(b_line);

    // each line must still name its own owner
    own(3, a_line);
    own(4, b_line);
    expect_snoops(1, a_line, 1, INVALIDATE);
    expect_snoops(2, b_line, 1, INVALIDATE);
    env.drain();
  endtask

  // every way of the set belongs to a transaction that waits for its CompAck
  task sf_set_all_busy();
    int set = 300 % SETS;
    home_request held[HOME_SF_WAYS];
    home_request waiting[3];
    home_request by_age[$];
    for (int t = 0; t < HOME_SF_WAYS; t++) begin
      env.agents[t].hold_acks = 1;
      held[t] = env.agents[t].request(set_line(set, t), HOME_OP_READ_OWN);
    end
    foreach (held[t]) env.wait_filled(held[t]);
    for (int i = 0; i < 3; i++) begin
      env.agents[20+i].hold_acks = 1;
      waiting[i] = env.agents[20+i].request(set_line(set, 10 + i), HOME_OP_READ_OWN);
      for (int n = 0; n < 200 && !waiting[i].accepted; n++) env.cycles(1);
      env.cycles(5);
    end
    env.cycles(150);
    foreach (waiting[i]) expect_waiting(waiting[i], "every way of the set is busy");

    // ways free one at a time and go to the oldest waiter, whose CompAck is held too
    foreach (waiting[i]) by_age.push_back(waiting[i]);
    by_age.sort() with (item.order);
    for (int i = 0; i < 3; i++) begin
      env.agents[i].release_all();
      env.wait_filled(by_age[i]);
      env.cycles(60);
      for (int j = i + 1; j < 3; j++) expect_waiting(by_age[j], "every way is busy again");
    end
    foreach (env.agents[a]) env.agents[a].release_all();
    env.drain();
  endtask

  // every general line table entry is busy while write-backs arrive
  task general_pool_full_wb();
    int writers = 10;
    home_request held[$];
    home_request extra;
    for (int i = 0; i < writers; i++) own(50 + i, BASE + 42'h1000 + line_t'(i));
    for (int a = 0; a < int'(HOME_LTE_GEN); a++) begin
      env.agents[a].hold_acks = 1;
      held.push_back(env.agents[a].request(BASE + 42'h2000 + line_t'(a), HOME_OP_READ_OWN));
    end
    foreach (held[i]) env.wait_filled(held[i]);
    extra = env.agents[HOME_LTE_GEN].request(BASE + 42'h3000, HOME_OP_READ_OWN);
    env.cycles(20);
    for (int i = 0; i < writers; i++) void'(env.agents[50+i].evict(BASE + 42'h1000 + line_t'(i)));
    env.cycles(400);
    for (int i = 0; i < writers; i++)
      expect_memory(BASE + 42'h1000 + line_t'(i), "while the general entries are busy");
    foreach (env.agents[a]) env.agents[a].release_all();
    env.wait_filled(extra);
    env.drain();
  endtask

  // more snoop filter evictions than eviction entries, all waiting for held snoop answers
  task evict_pool_empty();
    int sets = HOME_LTE_EVICT + 1;
    home_request r[$];
    for (int s = 0; s < sets; s++)
      for (int t = 0; t < HOME_SF_WAYS; t++) own(1, set_line(s, t));
    env.agents[1].hold_snoops = 1;
    for (int s = 0; s < sets; s++) r.push_back(env.agents[2+s].request(set_line(s, 30), HOME_OP_READ_OWN));
    env.cycles(300);
    home_report::info($sformatf("%0d eviction snoops outstanding with %0d evictions needed",
                                env.agents[1].snoops.size(), sets));
    env.agents[1].release_all();
    foreach (r[i]) env.wait_filled(r[i]);
    settle();
    for (int s = 0; s < sets; s++)
      for (int t = 0; t < HOME_SF_WAYS; t++)
        if (env.agents[1].state_of(set_line(s, t)) == AGENT_INVALID) expect_memory(set_line(s, t), "after its eviction");
    env.drain();
  endtask

  task write_buffer_full();
    int writers = HOME_WBUF_LINES + 4;
    longint wbs;
    for (int i = 0; i < writers; i++) own(i, BASE + 42'h4000 + line_t'(i));
    env.mem.set_ready(100, 0);
    wbs = env.wbs;
    for (int i = 0; i < writers; i++) void'(env.agents[i].evict(BASE + 42'h4000 + line_t'(i)));
    env.cycles(300);
    expect_delta("write-backs taken while memory takes no write", wbs, env.wbs, HOME_WBUF_LINES);
    env.mem.set_ready(100, 100);
    settle();
    for (int i = 0; i < writers; i++) expect_memory(BASE + 42'h4000 + line_t'(i));
    env.drain();
  endtask

  // lines are asked for again while their write is still on its way to memory
  // two fills for one agent in flight together, then nothing else to send
  task fill_pair_one_agent();
    line_t first = BASE + 42'h90;
    line_t second = BASE + 42'h91;
    home_request a;
    home_request b;
    a = env.agents[1].request(first, HOME_OP_READ_SHARED);
    b = env.agents[1].request(second, HOME_OP_READ_SHARED);
    env.wait_filled(a);
    env.wait_filled(b);
    env.drain();
  endtask

  task wb_then_reread();
    int count = HOME_WRITES + 8;
    home_request r[$];
    for (int i = 0; i < count; i++) own(i % 32, BASE + 42'h5000 + line_t'(i));
    env.mem.set_latency(env.mem.read_latency(), 300);
    for (int i = 0; i < count; i++) void'(env.agents[i % 32].evict(BASE + 42'h5000 + line_t'(i)));
    env.cycles(20);
    for (int i = 0; i < count; i++) r.push_back(env.agents[32 + i % 32].request(BASE + 42'h5000 + line_t'(i), HOME_OP_READ_SHARED));
    foreach (r[i]) env.wait_filled(r[i], 5000);
    env.mem.set_latency(env.mem.read_latency(), 40);
    env.drain();
  endtask

  // a read of a line waits for the write of that line, first while the memory refuses the
  // write, then while the memory holds it without a response, then with the request sent in
  // the write-back's cycle
  task reread_behind_write();
    line_t held_back = BASE + 42'h5100;
    line_t in_flight = BASE + 42'h5101;
    line_t same_cycle = BASE + 42'h5102;
    home_request r;
    longint wbs;
    longint writes;
    int write_cycles = 400;

    own(1, held_back);
    env.mem.set_latency(env.mem.read_latency(), write_cycles);
    env.mem.set_ready(100, 0);
    wbs = env.wbs;
    void'(env.agents[1].evict(held_back));
    for (int n = 0; n < 200 && env.wbs == wbs; n++) env.cycles(1);
    if (env.wbs == wbs) home_report::error("the write-back was not taken");
    env.cycles(40);
    r = env.agents[2].request(held_back, HOME_OP_READ_SHARED);
    env.cycles(200);
    expect_waiting(r, "the write of its line has not reached memory");
    env.mem.set_ready(100, 100);
    env.wait_filled(r, 2 * write_cycles);
    settle();
    expect_memory(held_back, "after a read that waited for its write");

    own(1, in_flight);
    writes = env.mem.writes();
    void'(env.agents[1].evict(in_flight));
    for (int n = 0; n < 400 && env.mem.writes() == writes; n++) env.cycles(1);
    if (env.mem.writes() == writes) home_report::error("the write of the write-back was not sent");
    r = env.agents[3].request(in_flight, HOME_OP_READ_OWN);
    env.cycles(write_cycles / 2);
    expect_waiting(r, "the write of its line has no response");
    env.wait_filled(r, 2 * write_cycles);
    env.agents[3].write(in_flight);
    settle();

    own(1, same_cycle);
    void'(env.agents[1].evict(same_cycle));
    r = env.agents[2].request(same_cycle, HOME_OP_READ_OWN);
    env.wait_filled(r, 2 * write_cycles);
    settle();

    env.mem.set_latency(env.mem.read_latency(), 40);
    env.drain();
  endtask

  // order and pace of 64 agents asking for one line
  task one_line_64_agents();
    line_t line = BASE + 42'h77;
    home_request r[HOME_AGENTS];
    home_request by_order[$];
    longint first;
    longint last;
    longint worst = 0;
    bit written[HOME_AGENTS];
    cfg.snoop_delay_max = 0;
    cfg.ack_delay_max = 0;
    cfg.deliver_delay_max = 0;
    for (int a = 0; a < HOME_AGENTS; a++) r[a] = env.agents[a].request(line, HOME_OP_READ_OWN);

    // each agent changes the line once it has it
    for (int n = 0; n < 40000; n++) begin
      int done = 0;
      env.cycles(1);
      for (int a = 0; a < HOME_AGENTS; a++) begin
        if (r[a].filled && !written[a] && env.agents[a].state_of(line) == AGENT_OWNED) begin
          env.agents[a].write(line);
          written[a] = 1;
        end
        done += int'(r[a].filled);
      end
      if (done == HOME_AGENTS) break;
    end
    foreach (r[a]) if (!r[a].filled) home_report::error($sformatf("%s never filled", r[a].describe()));

    foreach (r[a]) by_order.push_back(r[a]);
    by_order.sort() with (item.order);
    for (int i = 1; i < by_order.size(); i++)
      if (by_order[i].fill_cycle < by_order[i-1].fill_cycle)
        home_report::error($sformatf("%s accepted after %s but filled before it",
                                     by_order[i].describe(), by_order[i-1].describe()));
    first = by_order[0].fill_cycle;
    last = by_order[$].fill_cycle;
    foreach (r[a]) if (r[a].fill_cycle - r[a].accept_cycle > worst) worst = r[a].fill_cycle - r[a].accept_cycle;
    home_report::perf("one_line_cycles_per_grant", real'(last - first) / real'(HOME_AGENTS - 1));
    home_report::perf("one_line_worst_latency", real'(worst));
    env.drain();
  endtask

  // throughput over a window that leaves out the start and the tail
  task perf_random_grants();
    longint start_cycle;
    longint start_grants;
    longint stop_cycle;
    longint stop_grants;
    real rate;
    cfg.agents = HOME_AGENTS;
    cfg.lines = 8192;
    cfg.cache_lines = 16;
    cfg.max_outstanding = 4;
    cfg.req_pct = 100;
    cfg.read_own_pct = 50;
    cfg.write_pct = 30;
    cfg.evict_pct = 0;
    cfg.crossing_pct = 0;
    cfg.snoop_delay_max = 2;
    cfg.ack_delay_max = 2;
    cfg.wb_delay_max = 2;
    cfg.deliver_delay_max = 1;
    cfg.requests = 20000;
    cfg.read_plusargs();
    env.start_random();
    while (env.grants < 2000 && !env.hung) env.cycles(1);
    start_cycle = home_report::cycle;
    start_grants = env.grants;
    while (env.grants < longint'(cfg.requests) - 2000 && !env.hung) env.cycles(1);
    stop_cycle = home_report::cycle;
    stop_grants = env.grants;
    rate = real'(stop_grants - start_grants) / real'(stop_cycle - start_cycle);
    home_report::perf("grants_per_cycle", rate);
    if (rate < 0.45) home_report::error($sformatf("%0.3f grants per cycle, the target is 0.45", rate));
    env.wait_random_done();
    env.drain();
  endtask

  task perf_first_fill();
    longint worst = 0;
    int limit = int'(env.mem.read_latency()) + 12;
    for (int i = 0; i < 4; i++) begin
      home_request r = env.agents[i].request(BASE + 42'h6000 + line_t'(97 * i), i % 2 ? HOME_OP_READ_OWN : HOME_OP_READ_SHARED);
      env.wait_filled(r);
      home_report::info($sformatf("%s: memory read %0d cycles after acceptance, first fill beat %0d cycles after the read data",
                                  r.describe(), env.read_issued[r.line] - r.accept_cycle,
                                  r.first_beat_cycle - env.read_returned[r.line]));
      if (r.first_beat_cycle - r.accept_cycle > worst) worst = r.first_beat_cycle - r.accept_cycle;
      settle(100);
    end
    home_report::perf("first_fill_cycles", real'(worst));
    if (worst > longint'(limit))
      home_report::error($sformatf("first fill beat %0d cycles after acceptance, the target is %0d",
                                   worst, limit));
    env.drain();
  endtask

  // random traffic
  task random_run();
    env.start_random();
    env.wait_random_done();
    env.drain();
  endtask

  task rand_few_lines();
    cfg.agents = 8;
    cfg.lines = 8;
    cfg.requests = 3000;
    cfg.backpressure();
    cfg.read_plusargs();
    random_run();
  endtask

  task rand_4_agents();
    cfg.agents = 4;
    cfg.lines = 16;
    cfg.cache_lines = 8;
    cfg.requests = 2000;
    cfg.backpressure();
    cfg.read_plusargs();
    random_run();
  endtask

  task rand_many_lines();
    cfg.agents = 32;
    cfg.lines = 4096;
    cfg.requests = 4000;
    cfg.req_pct = 40;
    cfg.backpressure();
    cfg.read_plusargs();
    random_run();
  endtask

  task rand_64_agents();
    cfg.agents = HOME_AGENTS;
    cfg.lines = 128;
    cfg.requests = 4000;
    cfg.backpressure();
    cfg.read_plusargs();
    random_run();
  endtask

  task rand_one_set();
    cfg.agents = 8;
    cfg.lines = 3 * HOME_SF_WAYS;
    cfg.line_stride = SETS;
    cfg.requests = 2000;
    cfg.backpressure();
    cfg.read_plusargs();
    random_run();
  endtask

  task rand_mem_backpressure();
    cfg.agents = 16;
    cfg.lines = 64;
    cfg.requests = 3000;
    cfg.backpressure();
    cfg.read_plusargs();
    cfg.mem_ready_pct = 50;
    env.mem.set_latency(80, 60);
    random_run();
  endtask

  // resets
  task reset_agent_mid_traffic();
    cfg.agents = 16;
    cfg.lines = 32;
    cfg.requests = 4000;
    cfg.backpressure();
    cfg.read_plusargs();
    env.start_random();
    while (env.random_left() > 0 && !env.hung) begin
      int victim = $urandom_range(cfg.agents - 1);
      env.cycles(400 + $urandom_range(800));
      env.reset_agent(victim, 5 + $urandom_range(30));
      env.agents[victim].active = 1;
    end
    env.drain();
  endtask

  // the requester is reset while the transaction still waits for the old owner's data
  task reset_requester_owner_wb();
    line_t line = BASE + 42'h81;
    home_request r;
    own(1, line);
    env.agents[1].evict_on_snoop[line] = 1;
    env.agents[1].hold_wbs = 1;
    r = env.agents[2].request(line, HOME_OP_READ_OWN);
    env.wait_cycles_until_snooped(1, line, 1);
    env.cycles(20);
    env.reset_agent(2, 20);
    env.agents[1].release_all();
    settle(100);
    expect_memory(line, "after the reset requester's transaction");
    share(3, line);
    env.drain();
  endtask

  // a request accepted before its agent's reset starts only after the agent is back
  task reset_queued_request();
    line_t line = BASE + 42'h82;
    home_request first;
    home_request middle;
    home_request stale;
    home_request fresh;
    own(1, line);
    env.agents[1].hold_snoops = 1;
    first = env.agents[2].request(line, HOME_OP_READ_OWN);
    env.wait_cycles_until_snooped(1, line, 1);
    middle = env.agents[4].request(line, HOME_OP_READ_OWN);
    for (int n = 0; n < 200 && !middle.accepted; n++) env.cycles(1);
    stale = env.agents[3].request(line, HOME_OP_READ_SHARED);
    for (int n = 0; n < 200 && !stale.accepted; n++) env.cycles(1);
    env.reset_agent(3, 20);
    env.cycles(200);
    env.agents[1].release_all();
    env.wait_filled(first);
    env.agents[2].write(line);
    env.wait_filled(middle);
    env.agents[4].write(line);
    settle(100);
    if (stale.filled) home_report::error("the request of a reset agent was filled");
    if (env.snoops_seen(2, line) != 0)
      home_report::info($sformatf("the reset agent's request snooped the owner %0d times",
                                  env.snoops_seen(2, line)));
    fresh = env.agents[3].request(BASE + 42'h83, HOME_OP_READ_OWN);
    env.wait_filled(fresh);
    env.drain();
  endtask

  // a write-back taken whole just before its agent's reset still reaches memory
  task reset_after_wb();
    line_t line = BASE + 42'h84;
    longint wbs;
    own(1, line);
    wbs = env.wbs;
    void'(env.agents[1].evict(line));
    for (int n = 0; n < 200 && env.wbs == wbs; n++) env.cycles(1);
    env.reset_agent(1, 20);
    settle(100);
    expect_memory(line, "after a write-back taken before its agent's reset");
    share(2, line);
    env.drain();
  endtask

  // the owner is reset while a snoop for it waits in front of its full fabric queue, which
  // frees in the first cycle of the reset
  task reset_owner_snoop_pending();
    line_t line = BASE + 42'h85;
    home_request r;
    own(1, line);
    env.fabric_hold[1] = 1;
    r = env.agents[2].request(line, HOME_OP_READ_OWN);
    for (int n = 0; n < 200 && !r.accepted; n++) env.cycles(1);
    env.cycles(40);
    fork
      env.reset_agent(1, 20);
      begin
        env.cycles(1);
        env.fabric_hold[1] = 0;
      end
    join
    env.wait_filled(r);
    env.agents[2].write(line);
    env.drain();
  endtask

  // the requester is reset while its fill waits in front of its full fabric queue, which
  // frees in the first cycle of the reset
  task reset_requester_fill_pending();
    line_t line = BASE + 42'h87;
    home_request r;
    own(1, line);
    env.fabric_hold[2] = 1;
    r = env.agents[2].request(line, HOME_OP_READ_OWN);
    for (int n = 0; n < 200 && !r.accepted; n++) env.cycles(1);
    env.cycles(60);
    fork
      env.reset_agent(2, 20);
      begin
        env.cycles(1);
        env.fabric_hold[2] = 0;
      end
    join
    settle(100);
    share(3, line);
    env.drain();
  endtask

  // the requester is reset after its write-back overtook the CompAck it never sends
  task reset_wb_before_compack();
    line_t line = BASE + 42'h86;
    home_request r;
    longint wbs;
    env.agents[1].hold_acks = 1;
    r = env.agents[1].request(line, HOME_OP_READ_OWN);
    env.wait_filled(r);
    env.agents[1].write(line);
    wbs = env.wbs;
    void'(env.agents[1].evict(line));
    for (int n = 0; n < 200 && env.wbs == wbs; n++) env.cycles(1);
    env.cycles(10);
    env.reset_agent(1, 20);
    settle(100);
    // the write-back waited for the CompAck of the reset requester's grant and goes with it, so
    // memory keeps what the requester was filled with
    if (env.mem.peek(line) != env.reference.golden_prior[line])
      home_report::error($sformatf("memory of line %h is not the value the reset requester was filled with",
                                   line));
    share(2, line);
    env.drain();
  endtask

  // with early set rst_n falls a few picoseconds before a rising edge of clk
  task reset_home_mid_traffic(bit early = 0);
    cfg.agents = 8;
    cfg.lines = 32;
    cfg.requests = 1500;
    cfg.backpressure();
    cfg.read_plusargs();
    env.start_random();
    env.cycles(3000);
    env.stop_random();
    env.reset_home(15, early);
    env.start_random();
    env.wait_random_done();
    env.drain();
  endtask

  // accesses in the first cycle that each reset allows
  task reset_first_cycle();
    home_request r;
    bit [31:0] data;
    bit [31:0] pending;
    bit slverr;

    // home reset: a request waits on the channel and must be taken as home_ready rises
    fork
      env.reset_home(10);
      begin
        env.cycles(3);
        r = env.agents[1].request(BASE + 42'h91, HOME_OP_READ_SHARED);
      end
    join
    env.wait_filled(r);
    if (r.accept_cycle != env.home_ready_rise)
      home_report::error($sformatf("request taken at %0d, home_ready rose at %0d", r.accept_cycle,
                                   env.home_ready_rise));
    settle();

    // APB started while home_ready is low completes once it rises
    fork
      env.reset_home(10);
      begin
        env.cycles(3);
        env.apb(0, REG_ID, 0, data, slverr, 4'h0, 1);
        if (slverr || data != 32'h484e_0100)
          home_report::error($sformatf("ID read across the reset gave %h, PSLVERR %0d", data, slverr));
      end
    join

    // agent reset: a request in the first cycle after the agent's ready rises
    share(4, BASE + 42'h92);
    env.reset_agent(4, 10);
    env.cycles(1);
    r = env.agents[4].request(BASE + 42'h93, HOME_OP_READ_OWN);
    env.read_reg(REG_SWEEP_PEND_LO, pending);
    home_report::info($sformatf("SWEEP_PEND_LO %h just after the agent's ready rose", pending));
    env.wait_filled(r, 1000);
    env.read_reg(REG_SWEEP_PEND_LO, pending);
    if (pending[4]) home_report::error("agent 4 still pending a sweep after its request was served");
    env.drain();
  endtask

  // registers
  task regs_reset_values();
    env.expect_reg(REG_ID, 32'h484e_0100);
    env.expect_reg(REG_STATUS, 32'h8, 32'hf, "STATUS");
    env.expect_reg(REG_CTRL, 32'h1);
    env.expect_reg(REG_IRQ_EN, 32'h0);
    env.expect_reg(REG_IRQ_STATUS, 32'h0);
    env.expect_reg(REG_LOG_COUNT, 32'h0);
    env.expect_reg(REG_LOG_INFO, 32'h0);
    env.expect_reg(REG_LOG_LINE_LO, 32'h0);
    env.expect_reg(REG_LOG_LINE_HI, 32'h0);
    env.expect_reg(REG_AGENT_READY_LO, 32'hffff_ffff);
    env.expect_reg(REG_AGENT_READY_HI, 32'hffff_ffff);
    env.expect_reg(REG_SWEEP_PEND_LO, 32'h0);
    env.expect_reg(REG_SWEEP_PEND_HI, 32'h0);
    env.expect_reg(REG_REQ_COUNT, 32'h0);
    env.expect_reg(REG_SNOOP_COUNT, 32'h0);
    env.expect_reg(REG_EVICT_COUNT, 32'h0);
    env.expect_reg(REG_MEM_READ_COUNT, 32'h0);
    env.expect_reg(REG_MEM_WRITE_COUNT, 32'h0);
    if (env.vif.home_soc_irq) home_report::error("interrupt raised after reset");
    share(1, BASE + 42'h1);
    env.drain();
  endtask

  task expect_slverr(bit write, bit [11:0] addr, bit [31:0] wdata = 32'h0, bit [3:0] strb = 4'hf);
    bit [31:0] data;
    bit slverr;
    env.apb(write, addr, wdata, data, slverr, strb);
    if (!slverr)
      home_report::error($sformatf("%s of %h with strobes %h completed without PSLVERR",
                                   write ? "write" : "read", addr, strb));
    if (!write && data != 0)
      home_report::error($sformatf("failed read of %h returned %h instead of zero", addr, data));
  endtask

  task regs_access();
    bit [31:0] data;
    bit slverr;
    env.write_reg(REG_CTRL, 32'h0);
    env.expect_reg(REG_CTRL, 32'h0);
    env.write_reg(REG_CTRL, 32'h1);
    env.expect_reg(REG_CTRL, 32'h1);
    env.write_reg(REG_IRQ_EN, 32'h1);
    env.expect_reg(REG_IRQ_EN, 32'h1);
    env.write_reg(REG_IRQ_EN, 32'h0);
    env.expect_reg(REG_IRQ_EN, 32'h0);

    // refused accesses leave no trace
    expect_slverr(1, REG_ID, 32'h1234_5678);
    env.expect_reg(REG_ID, 32'h484e_0100);
    expect_slverr(1, REG_STATUS, 32'hffff_ffff);
    expect_slverr(1, REG_LOG_COUNT, 32'hffff_ffff);
    expect_slverr(1, REG_REQ_COUNT, 32'hffff_ffff);
    expect_slverr(1, REG_CTRL, 32'h0, 4'h1);
    expect_slverr(1, REG_CTRL, 32'h0, 4'he);
    env.expect_reg(REG_CTRL, 32'h1);
    expect_slverr(1, REG_IRQ_EN, 32'h1, 4'h3);
    env.expect_reg(REG_IRQ_EN, 32'h0);
    expect_slverr(0, 12'h02c);
    expect_slverr(0, 12'h054);
    expect_slverr(0, 12'hffc);
    expect_slverr(1, 12'h02c, 32'h1);

    // write-only registers read back as the specification leaves open
    env.apb(0, REG_COUNT_CLEAR, 0, data, slverr);
    home_report::info($sformatf("COUNT_CLEAR reads %h with PSLVERR %0d", data, slverr));
    env.apb(0, REG_LOG_POP, 0, data, slverr);
    home_report::info($sformatf("LOG_POP reads %h with PSLVERR %0d", data, slverr));

    // agent ready and sweep status
    env.agent_ready[33] = 0;
    env.agents[33].in_reset = 1;
    env.reference.agent_reset(33);
    env.agents[33].reset();
    env.cycles(4);
    env.expect_reg(REG_AGENT_READY_HI, 32'hffff_fffd);
    env.expect_reg(REG_AGENT_READY_LO, 32'hffff_ffff);
    env.expect_reg(REG_SWEEP_PEND_HI, 32'h2, 32'h2, "SWEEP_PEND_HI while agent 33 is in reset");
    env.agent_ready[33] = 1;
    env.agents[33].in_reset = 0;
    env.cycles(400);
    env.expect_reg(REG_AGENT_READY_HI, 32'hffff_ffff);
    env.expect_reg(REG_SWEEP_PEND_HI, 32'h0);
    env.expect_reg(REG_STATUS, 32'h8, 32'hf, "STATUS after the sweep");
    share(33, BASE + 42'h3);
    env.drain();
  endtask

  task check_counters(string when);
    env.expect_reg(REG_REQ_COUNT, 32'(env.reference.accepted), '1, {"REQ_COUNT ", when});
    env.expect_reg(REG_SNOOP_COUNT, 32'(env.snoops), '1, {"SNOOP_COUNT ", when});
    env.expect_reg(REG_MEM_READ_COUNT, 32'(env.mem.reads()), '1, {"MEM_READ_COUNT ", when});
    env.expect_reg(REG_MEM_WRITE_COUNT, 32'(env.mem.writes()), '1, {"MEM_WRITE_COUNT ", when});
  endtask

  task regs_counters();
    bit [31:0] count;
    longint accepted;
    cfg.agents = 8;
    cfg.lines = 16;
    cfg.requests = 300;
    cfg.read_own_pct = 100;
    cfg.read_plusargs();
    env.start_random();
    env.wait_random_done();
    env.stop_random();
    env.wait_settled(0, 100);
    check_counters("after traffic");

    // owned lines leave by write-back, so no stale entry is left in the snoop filter
    foreach (env.agents[a]) env.agents[a].give_up_all();
    env.wait_settled(0, 100);
    env.read_reg(REG_EVICT_COUNT, count);
    home_report::info($sformatf("EVICT_COUNT %0d after random traffic", count));

    // counting stops while disabled
    env.write_reg(REG_CTRL, 32'h0);
    accepted = env.reference.accepted;
    for (int a = 0; a < 4; a++) own(a, BASE + 42'h7000 + line_t'(a));
    env.expect_reg(REG_REQ_COUNT, 32'(accepted), '1, "REQ_COUNT while disabled");
    env.write_reg(REG_CTRL, 32'h1);

    env.write_reg(REG_COUNT_CLEAR, 32'h1);
    env.expect_reg(REG_REQ_COUNT, 32'h0, '1, "REQ_COUNT after the clear");
    env.expect_reg(REG_SNOOP_COUNT, 32'h0, '1, "SNOOP_COUNT after the clear");
    env.expect_reg(REG_EVICT_COUNT, 32'h0, '1, "EVICT_COUNT after the clear");
    env.expect_reg(REG_MEM_READ_COUNT, 32'h0, '1, "MEM_READ_COUNT after the clear");
    env.expect_reg(REG_MEM_WRITE_COUNT, 32'h0, '1, "MEM_WRITE_COUNT after the clear");

    // one known eviction
    for (int t = 0; t <= HOME_SF_WAYS; t++) own(8, set_line(5, t));
    env.expect_reg(REG_EVICT_COUNT, 32'h1, '1, "EVICT_COUNT after one eviction");
    env.drain();
  endtask

  // error log
  task expect_log(int code, int agent, int aux, line_t line, string what);
    bit [31:0] count;
    bit [31:0] info;
    bit [31:0] line_lo;
    bit [31:0] line_hi;
    env.read_reg(REG_LOG_COUNT, count);
    if (count[3:0] == 0) begin
      home_report::error($sformatf("%s: error log empty, expected code %0d", what, code));
      return;
    end
    env.read_reg(REG_LOG_INFO, info);
    env.read_reg(REG_LOG_LINE_LO, line_lo);
    env.read_reg(REG_LOG_LINE_HI, line_hi);
    if (info[3:0] != 4'(code) || info[9:4] != 6'(agent) || info[23:16] != 8'(aux)
        || {line_hi[9:0], line_lo} != line)
      home_report::error($sformatf("%s: log entry code %0d agent %0d aux %0d line %h, expected code %0d agent %0d aux %0d line %h",
                                   what, info[3:0], info[9:4], info[23:16], {line_hi[9:0], line_lo},
                                   code, agent, aux, line));
    env.write_reg(REG_LOG_POP, 32'h1);
  endtask

  task expect_log_empty(string what);
    env.expect_reg(REG_LOG_COUNT, 32'h0, 32'hff0f, what);
  endtask

  task err_opcode();
    env.raw_request(7, 9, 2, BASE + 42'h101);
    env.raw_request(8, 10, 3, BASE + 42'h102);
    env.cycles(40);
    env.expect_reg(REG_LOG_COUNT, 32'h2, 32'hff0f, "LOG_COUNT after two reserved opcodes");
    expect_log(HOME_ERR_OPCODE, 7, 9, BASE + 42'h101, "opcode 2");
    expect_log(HOME_ERR_OPCODE, 8, 10, BASE + 42'h102, "opcode 3");
    expect_log_empty("after popping both");
    share(7, BASE + 42'h101);
    env.drain();
  endtask

  task err_not_ready();
    bit [31:0] data;
    env.agent_ready[9] = 0;
    env.agents[9].in_reset = 1;
    env.reference.agent_reset(9);
    env.agents[9].reset();
    env.cycles(3);
    env.raw_request(9, 3, HOME_OP_READ_OWN, BASE + 42'h111);
    env.cycles(10);
    env.raw_ack(9, BASE + 42'h112);
    env.cycles(20);
    env.expect_reg(REG_LOG_COUNT, 32'h2, 32'hff0f, "LOG_COUNT after a request and a CompAck");
    expect_log(HOME_ERR_NOT_READY, 9, 3, BASE + 42'h111, "request");
    expect_log(HOME_ERR_NOT_READY, 9, 0, BASE + 42'h112, "CompAck");

    // whether each beat of the write-back is logged is left open, so only the first is checked
    env.raw_wb(9, BASE + 42'h113, 0, 1, '1);
    env.raw_wb(9, BASE + 42'h113, 1, 1, '1);
    env.cycles(20);
    env.read_reg(REG_LOG_COUNT, data);
    home_report::info($sformatf("%0d log entries for one write-back from a not-ready agent", data[3:0]));
    expect_log(HOME_ERR_NOT_READY, 9, 0, BASE + 42'h113, "write-back");
    if (data[3:0] > 1) env.write_reg(REG_LOG_POP, 32'h1);
    env.agent_ready[9] = 1;
    env.agents[9].in_reset = 0;
    env.cycles(300);
    expect_log_empty("after the not-ready errors");
    share(9, BASE + 42'h111);
    env.drain();
  endtask

  task err_ack();
    own(5, BASE + 42'h121);
    env.raw_ack(5, BASE + 42'h121);
    env.raw_ack(6, BASE + 42'h122);
    env.cycles(20);
    expect_log(HOME_ERR_ACK, 5, 0, BASE + 42'h121, "CompAck of a completed grant");
    expect_log(HOME_ERR_ACK, 6, 0, BASE + 42'h122, "CompAck of an unknown line");
    expect_log_empty("after the CompAck errors");
    env.drain();
  endtask

  task err_wb_owner();
    line_t line = BASE + 42'h131;
    home_request r;

    // no transaction on the line
    own(1, line);
    env.raw_wb(6, line, 0, 1, '0);
    env.raw_wb(6, line, 1, 1, '0);
    env.cycles(40);
    env.expect_reg(REG_LOG_COUNT, 32'h1, 32'hff0f, "LOG_COUNT after one write-back from a non-owner");
    expect_log(HOME_ERR_WB_OWNER, 6, 0, line, "write-back from a non-owner");

    // judged against the entry the active transaction recorded
    env.agents[1].hold_snoops = 1;
    r = env.agents[2].request(line, HOME_OP_READ_OWN);
    env.wait_cycles_until_snooped(1, line, 1);
    env.raw_wb(3, line, 0, 1, '0);
    env.raw_wb(3, line, 1, 1, '0);
    env.cycles(40);
    expect_log(HOME_ERR_WB_OWNER, 3, 0, line, "write-back from a non-owner during a transaction");
    env.agents[1].release_all();
    env.wait_filled(r);
    expect_log_empty("after the write-back errors");
    env.drain();
  endtask

  task err_wb_beat();
    line_t line = BASE + 42'h141;
    own(6, line);
    env.raw_wb(6, line, 1, 1, '0);
    env.cycles(40);
    expect_log(HOME_ERR_WB_BEAT, 6, 0, line, "write-back beat 1 without beat 0");
    expect_log_empty("after the beat error");
    env.agents[6].write(line);
    env.drain();
  endtask

  task err_snp_id();
    env.raw_snprsp(4, 200, 0, 0);
    env.cycles(30);
    expect_log(HOME_ERR_SNP_ID, 4, 200, '0, "snoop response with an unused id");
    expect_log_empty("after the snoop id error");
    share(4, BASE + 42'h151);
    env.drain();
  endtask

  // a snoop is held at its agent while wrong answers arrive for its id
  task snoop_held(line_t line, output home_request r, output int id);
    own(1, line);
    env.agents[1].hold_snoops = 1;
    r = env.agents[2].request(line, HOME_OP_READ_OWN);
    env.wait_cycles_until_snooped(1, line, 1);
    id = env.agents[1].snoops.size() > 0 ? env.agents[1].snoops[0].id : -1;
  endtask

  task err_snp_agent();
    line_t line = BASE + 42'h161;
    home_request r;
    int id;
    snoop_held(line, r, id);
    env.raw_snprsp(3, id, 0, 0);
    env.cycles(30);
    expect_log(HOME_ERR_SNP_AGENT, 3, id, '0, "snoop response from an agent not snooped");
    env.agents[1].release_all();
    env.wait_filled(r);
    expect_log_empty("after the snoop agent error");
    env.drain();
  endtask

  task err_snp_beat();
    line_t line = BASE + 42'h171;
    home_request r;
    int id;
    snoop_held(line, r, id);
    env.raw_snprsp(1, id, 1, 1, '1);
    env.cycles(30);
    expect_log(HOME_ERR_SNP_BEAT, 1, id, '0, "snoop response beat 1 without beat 0");
    env.agents[1].release_all();
    env.wait_filled(r);
    expect_log_empty("after the snoop beat error");
    env.drain();
  endtask

  task err_log_overflow();
    bit [31:0] data;
    for (int i = 0; i < 10; i++) env.raw_ack(i, BASE + 42'h200 + line_t'(i));
    env.cycles(60);
    env.expect_reg(REG_LOG_COUNT, 32'h0208, 32'hff0f, "LOG_COUNT after ten errors");
    env.expect_reg(REG_STATUS, 32'h3, 32'h3, "STATUS after ten errors");
    env.expect_reg(REG_IRQ_STATUS, 32'h1);
    if (env.vif.home_soc_irq) home_report::error("interrupt raised while IRQ_EN is clear");
    env.write_reg(REG_IRQ_EN, 32'h1);
    env.cycles(2);
    if (!env.vif.home_soc_irq) home_report::error("no interrupt with IRQ_EN set and the log not empty");

    // the eight oldest are kept, in order
    for (int i = 0; i < 8; i++) expect_log(HOME_ERR_ACK, i, 0, BASE + 42'h200 + line_t'(i), "overflowed log");
    env.expect_reg(REG_LOG_COUNT, 32'h0200, 32'hff0f, "LOG_COUNT after popping every entry");
    env.expect_reg(REG_IRQ_STATUS, 32'h0);
    env.cycles(2);
    if (env.vif.home_soc_irq) home_report::error("interrupt still raised with the log empty");
    env.write_reg(REG_LOG_POP, 32'h2);
    env.expect_reg(REG_LOG_COUNT, 32'h0, 32'hff0f, "LOG_COUNT after clearing the lost count");
    env.read_reg(REG_STATUS, data);
    home_report::info($sformatf("STATUS %h after the lost count was cleared", data));
    env.write_reg(REG_IRQ_EN, 32'h0);
    share(1, BASE + 42'h1);
    env.drain();
  endtask

  // a line table error and a snoop engine error close together, at every offset up to eight
  // cycles either way, each into an empty log
  task err_log_same_cycle();
    bit [31:0] count;
    bit [31:0] info;
    for (int offset = -8; offset <= 8; offset++) begin
      line_t line = BASE + 42'h400 + line_t'(offset + 8);
      int codes = 0;
      if (offset < 0) begin
        env.raw_snprsp(4, 201, 0, 0);
        env.cycles(-offset);
        env.raw_ack(6, line);
      end else begin
        env.raw_ack(6, line);
        env.cycles(offset);
        env.raw_snprsp(4, 201, 0, 0);
      end
      env.cycles(40);

      env.read_reg(REG_LOG_COUNT, count);
      if ((count & 32'hff0f) != 32'h2)
        home_report::error($sformatf("offset %0d: LOG_COUNT %h after two errors into an empty log, expected 2 held and none lost",
                                     offset, count));
      for (int i = 0; i < int'(count[3:0]); i++) begin
        env.read_reg(REG_LOG_INFO, info);
        codes |= 1 << info[3:0];
        env.write_reg(REG_LOG_POP, 32'h1);
      end
      if (codes != ((1 << HOME_ERR_ACK) | (1 << HOME_ERR_SNP_ID)))
        home_report::error($sformatf("offset %0d: logged codes %b, expected ACK and SNP_ID", offset,
                                     codes));
      env.write_reg(REG_LOG_POP, 32'h2);
    end
    expect_log_empty("after the paired errors");
    env.drain();
  endtask

  // two sharers' snoop queues stay full, and the third sharer must still be snooped
  task snoop_full_queues();
    line_t line = BASE + 42'h181;
    home_request r;
    for (int a = 1; a <= 3; a++) share(a, line);
    env.fabric_hold[1] = 1;
    env.fabric_hold[2] = 1;
    r = env.agents[5].request(line, HOME_OP_READ_OWN);
    for (int n = 0; n < 200 && !r.accepted; n++) env.cycles(1);
    env.cycles(300);
    expect_snoops(3, line, 1, INVALIDATE, "while the queues of agents 1 and 2 are full");
    expect_snoops(1, line, 0, -1, "queue full");
    expect_snoops(2, line, 0, -1, "queue full");
    expect_waiting(r, "two sharers have not been snooped");

    env.fabric_hold[1] = 0;
    env.fabric_hold[2] = 0;
    env.wait_filled(r);
    for (int a = 1; a <= 3; a++) expect_snoops(a, line, 1, INVALIDATE);
    expect_state(5, line, AGENT_OWNED);
    env.drain();
  endtask

  // the request behind a grant is skipped by its agent's reset, and the line is then asked for
  // through another line table entry while the lowest entries hold lines of the other banks
  task reset_queued_rerequest();
    line_t line = BASE + 42'h88;
    home_request first;
    home_request stale;
    home_request later;
    home_request held[$];
    own(1, line);
    env.agents[1].hold_snoops = 1;
    first = env.agents[2].request(line, HOME_OP_READ_OWN);
    env.wait_cycles_until_snooped(1, line, 1);
    stale = env.agents[3].request(line, HOME_OP_READ_SHARED);
    for (int n = 0; n < 200 && !stale.accepted; n++) env.cycles(1);
    env.reset_agent(3, 20);
    env.agents[1].release_all();
    env.wait_filled(first);
    env.agents[2].write(line);
    settle(100);
    if (stale.filled) home_report::error("the request of a reset agent was filled");

    for (int i = 0; i < 6; i++) begin
      env.agents[10+i].hold_acks = 1;
      held.push_back(env.agents[10+i].request(BASE + 42'h101 + line_t'(i % 3) + line_t'(i / 3) * 42'h4,
                                              HOME_OP_READ_OWN));
    end
    foreach (held[i]) env.wait_filled(held[i]);
    later = env.agents[5].request(line, HOME_OP_READ_SHARED);
    env.wait_filled(later, 1000);
    expect_snoops(2, line, 1, SHARE, "by the request after the skipped one");
    foreach (env.agents[a]) env.agents[a].release_all();
    env.drain();
  endtask

  // while transactions wait for a way of a full set, lookups of other sets in every bank
  // go ahead
  task sf_waiters_other_sets();
    int set = 304 % SETS;
    home_request held[HOME_SF_WAYS];
    home_request waiting[3];
    for (int t = 0; t < HOME_SF_WAYS; t++) begin
      env.agents[t].hold_acks = 1;
      held[t] = env.agents[t].request(set_line(set, t), HOME_OP_READ_OWN);
    end
    foreach (held[t]) env.wait_filled(held[t]);
    for (int i = 0; i < 3; i++)
      waiting[i] = env.agents[20+i].request(set_line(set, 10 + i), HOME_OP_READ_OWN);
    env.cycles(50);

    for (int b = 0; b < 2 * int'(HOME_SF_BANKS); b++) begin
      home_request r = env.agents[30+b].request(set_line((set + 4 + b) % SETS, 1), HOME_OP_READ_OWN);
      env.wait_filled(r, 300);
    end
    foreach (waiting[i]) expect_waiting(waiting[i], "every way of the set is busy");

    foreach (env.agents[a]) env.agents[a].release_all();
    foreach (waiting[i]) env.wait_filled(waiting[i]);
    env.drain();
  endtask

  // line address 0 from the first cycle after a home reset, through snoops and a write-back
  task line_zero_after_reset();
    home_request r;
    fork
      env.reset_home(10);
      begin
        env.cycles(3);
        r = env.agents[1].request('0, HOME_OP_READ_OWN);
      end
    join
    env.wait_filled(r);
    env.agents[1].write('0);
    settle();
    share(2, '0);
    own(3, '0);
    expect_snoops(1, '0, 1, SHARE);
    expect_snoops(2, '0, 1, INVALIDATE);
    void'(env.agents[3].evict('0));
    settle(100);
    expect_memory('0, "after the write-back of line 0");
    share(4, '0);
    env.drain();
  endtask

  // the request behind a grant is skipped by its agent's reset, and later the grant's line is
  // the only way of its set without an active transaction, so it must become the victim
  task reset_queued_victim();
    line_t line = BASE + 42'h88;
    int set = int'(line % SETS);
    home_request low[$];
    home_request first;
    home_request stale;
    home_request busy[$];
    home_request last;
    int low_count = (HOME_LTE_GEN > 10) ? 10 : int'(HOME_LTE_GEN) - 1;

    // the grant runs in a high line table entry, which later requests do not reach; the reduced
    // pool leaves room for seven low requests only, so there the last request reuses that entry
    for (int i = 0; i < low_count; i++) begin
      env.agents[40+i].hold_acks = 1;
      low.push_back(env.agents[40+i].request(BASE + 42'h101 + line_t'(i % 3) + line_t'(i / 3) * 42'h4,
                                             HOME_OP_READ_OWN));
    end
    foreach (low[i]) env.wait_filled(low[i]);
    first = env.agents[1].request(line, HOME_OP_READ_OWN);
    env.wait_filled(first);
    env.agents[1].write(line);
    env.cycles(100);
    env.agents[1].hold_snoops = 1;
    first = env.agents[2].request(line, HOME_OP_READ_OWN);
    env.wait_cycles_until_snooped(1, line, 1);
    stale = env.agents[3].request(line, HOME_OP_READ_SHARED);
    for (int n = 0; n < 200 && !stale.accepted; n++) env.cycles(1);
    env.reset_agent(3, 20);
    env.agents[1].release_all();
    env.wait_filled(first);
    env.agents[2].write(line);
    env.cycles(300);
    if (stale.filled) home_report::error("the request of a reset agent was filled");
    for (int i = 0; i < low_count; i++) env.agents[40+i].release_all();
    settle(100);

    // every other way of the set is held by a transaction waiting for its CompAck
    for (int t = 1; t < HOME_SF_WAYS; t++) begin
      env.agents[20+t].hold_acks = 1;
      busy.push_back(env.agents[20+t].request(set_line(set, t), HOME_OP_READ_OWN));
    end
    foreach (busy[i]) env.wait_filled(busy[i]);
    last = env.agents[30].request(set_line(set, HOME_SF_WAYS), HOME_OP_READ_OWN);
    env.wait_filled(last, 1500);
    expect_snoops(2, line, 1, INVALIDATE, "as the victim of its set");
    foreach (env.agents[a]) env.agents[a].release_all();
    env.drain();
  endtask

  // the first line table entry holds a line of another bank while set 0 fills up after a home
  // reset, and every way of set 0 must be free for its own lines
  task set_zero_after_reset();
    home_request first;
    home_request r[HOME_SF_WAYS];
    bit [31:0] start;
    bit [31:0] later;
    int held = int'(HOME_SF_WAYS);
    env.agents[1].hold_acks = 1;
    first = env.agents[1].request(BASE + 42'h101, HOME_OP_READ_OWN);
    env.wait_filled(first);
    env.read_reg(REG_EVICT_COUNT, start);

    // a general pool without room for the first line and every way of set 0 (8 entries at
    // reduced size) keeps one entry spare, and the lines past the held ones end in it in turn
    if (HOME_LTE_GEN < HOME_SF_WAYS + 1) held = int'(HOME_LTE_GEN) - 2;
    for (int t = 0; t < HOME_SF_WAYS; t++) begin
      env.agents[2+t].hold_acks = t < held;
      r[t] = env.agents[2+t].request(set_line(0, t), HOME_OP_READ_OWN);
    end
    foreach (r[t]) env.wait_filled(r[t], 1000);
    env.read_reg(REG_EVICT_COUNT, later);
    expect_delta("EVICT_COUNT while set 0 fills", start, later, 0);
    for (int t = 0; t < HOME_SF_WAYS; t++) expect_snoops(2 + t, set_line(0, t), 0);
    foreach (env.agents[a]) env.agents[a].release_all();
    env.drain();
  endtask

  // three lines whose owner holds its snoops collect more requests than the request buffer has
  // entries, and no transaction ends until the snoops are answered
  task request_buffer_full();
    line_t lines[3];
    home_request r[$];
    int accepted = 0;
    foreach (lines[i]) begin
      lines[i] = BASE + 42'h7000 + line_t'(i);
      own(0, lines[i]);
    end
    env.agents[0].hold_snoops = 1;
    for (int a = 1; a < HOME_AGENTS; a++)
      foreach (lines[i]) r.push_back(env.agents[a].request(lines[i], HOME_OP_READ_OWN));
    env.cycles(400);
    foreach (r[i]) accepted += int'(r[i].accepted);
    if (accepted != int'(HOME_REQS) + REQ_AHEAD)
      home_report::error($sformatf("%0d of %0d requests accepted while no transaction can end, expected %0d",
                                   accepted, r.size(), int'(HOME_REQS) + REQ_AHEAD));
    env.agents[0].release_all();
    foreach (r[i]) env.wait_filled(r[i], 15000);
    env.drain();
  endtask

  // write responses come late, so every tracked memory write stays open and the write-backs
  // behind them wait in the write-back pool
  task wb_pool_full();
    int count = HOME_WRITES + HOME_LTE_WB + 4;
    for (int i = 0; i < count; i++) own(i, BASE + 42'h8000 + line_t'(i));
    env.mem.set_latency(env.mem.read_latency(), 400);
    for (int i = 0; i < count; i++) void'(env.agents[i].evict(BASE + 42'h8000 + line_t'(i)));
    env.cycles(300);
    env.mem.set_latency(env.mem.read_latency(), 40);
    settle(200);
    for (int i = 0; i < count; i++) expect_memory(BASE + 42'h8000 + line_t'(i), "after the write-back");
    env.drain();
  endtask

  // with the write buffer full, beat 0 of one more write-back is taken and its agent resets
  // before beat 1 can follow
  task reset_half_wb();
    int writers = HOME_WBUF_LINES + 1;
    int last = writers - 1;
    for (int i = 0; i < writers; i++) own(i, BASE + 42'h4100 + line_t'(i));
    env.mem.set_ready(100, 0);
    for (int i = 0; i < last; i++) void'(env.agents[i].evict(BASE + 42'h4100 + line_t'(i)));
    env.cycles(100);
    void'(env.agents[last].evict(BASE + 42'h4100 + line_t'(last)));
    env.cycles(50);
    env.reset_agent(last, 20);
    env.mem.set_ready(100, 100);
    settle(100);
    for (int i = 0; i < last; i++) expect_memory(BASE + 42'h4100 + line_t'(i), "after the write-back");
    share(40, BASE + 42'h4100 + line_t'(last));
    env.drain();
  endtask

  // the owner answers the snoop with a miss and is reset before its write-back is sent
  task reset_owner_wb_pending();
    line_t line = BASE + 42'h88;
    home_request r;
    own(1, line);
    env.agents[1].evict_on_snoop[line] = 1;
    env.agents[1].hold_wbs = 1;
    r = env.agents[2].request(line, HOME_OP_READ_OWN);
    env.wait_cycles_until_snooped(1, line, 1);
    env.cycles(20);
    env.reset_agent(1, 20);
    env.wait_filled(r);
    env.agents[2].write(line);
    settle(100);
    share(3, line);
    env.drain();
  endtask

  // the owner is reset at each delay after another agent's request is accepted, so that some
  // resets meet the transaction before its snoop is sent
  task reset_owner_at_lookup();
    for (int delay = 0; delay < 12; delay++) begin
      line_t line = BASE + 42'h8100 + line_t'(delay);
      home_request r;
      own(1, line);
      r = env.agents[2].request(line, HOME_OP_READ_OWN);
      for (int n = 0; n < 200 && !r.accepted; n++) env.cycles(1);
      env.cycles(delay);
      env.reset_agent(1, 10);
      env.wait_filled(r);
      settle();
    end
    share(3, BASE + 42'h8100);
    env.drain();
  endtask

  // more errors than the log and its lost count can hold
  task err_lost_saturates();
    int errors = HOME_ERRLOG_DEPTH + 300;
    for (int i = 0; i < errors; i++) env.raw_ack(i % HOME_AGENTS, BASE + 42'h300 + line_t'(i));
    env.cycles(2 * errors);
    env.expect_reg(REG_LOG_COUNT, 32'hff08, 32'hff0f, "LOG_COUNT after 308 errors");
    for (int i = 0; i < HOME_ERRLOG_DEPTH; i++) env.write_reg(REG_LOG_POP, 32'h1);
    env.write_reg(REG_LOG_POP, 32'h2);
    env.expect_reg(REG_LOG_COUNT, 32'h0, 32'hff0f, "LOG_COUNT after popping and clearing");
    share(1, BASE + 42'h1);
    env.drain();
  endtask

  // the CompAck and the write-back of a requester go in the same cycle, with stray set after a
  // write-back of the line from an agent that never held it, and both agents are reset just
  // after; the requester's write-back was taken whole and must reach memory
  task reset_wb_after_ack(bit stray);
    line_t first = BASE + (stray ? 42'h8200 : 42'h8280);
    for (int delay = 0; delay < 8; delay++) begin
      line_t line = first + line_t'(delay);
      home_request r;
      longint wbs;
      line_data_t junk;
      for (int w = 0; w < 16; w++) junk[32*w+:32] = $urandom();
      env.agents[1].hold_acks = 1;
      r = env.agents[1].request(line, HOME_OP_READ_OWN);
      env.wait_filled(r);
      env.agents[1].write(line);
      void'(env.agents[1].evict(line, 1));
      env.cycles(10);
      if (stray) begin
        env.raw_wb(2, line, 0, 1, junk[255:0]);
        env.raw_wb(2, line, 1, 1, junk[511:256]);
        while (env.raw_q[2].size() > 0 || env.raw_cur[2] != null) env.cycles(1);
        fork
          env.reset_agent(2, 30);
        join_none
      end
      wbs = env.wbs;
      env.agents[1].release_all();
      for (int n = 0; n < 200 && env.wbs == wbs; n++) env.cycles(1);
      env.cycles(delay);
      env.reset_agent(1, 30);
      settle(100);
      expect_memory(line, $sformatf("after the reset requester's write-back, delay %0d", delay));
    end
    share(3, first);
    env.drain(0);
  endtask

  // a CompAck is taken behind one that waits for its error report, and its agent is reset
  // before it reaches the line table; the write-back that overtook it must still be applied
  task reset_ack_queued();
    line_t line = BASE + 42'h8300;
    int blocker = 50;
    home_request r;
    longint wbs;
    longint acks;
    env.agents[1].hold_acks = 1;
    r = env.agents[1].request(line, HOME_OP_READ_OWN);
    env.wait_filled(r);
    env.agents[1].write(line);
    wbs = env.wbs;
    void'(env.agents[1].evict(line));
    for (int n = 0; n < 200 && env.wbs == wbs; n++) env.cycles(1);
    env.cycles(20);

    // reserved opcodes keep the error report busy, so a CompAck of an agent whose ready is low
    // waits in the CompAck queue
    fork
      env.reset_agent(blocker, 300);
    join_none
    env.cycles(2);
    for (int i = 0; i < 60; i++) env.raw_request(2, i % 64, 2, BASE + 42'h8400 + line_t'(i));
    env.cycles(3);
    env.raw_ack(blocker, line);
    while (env.raw_q[1].size() > 0 || env.raw_cur[1] != null) env.cycles(1);
    acks = env.acks;
    env.agents[1].release_all();
    for (int n = 0; n < 200 && env.acks == acks; n++) env.cycles(1);
    if (env.acks == acks) home_report::error("the CompAck was not taken");
    env.reset_agent(1, 20);
    settle(100);
    expect_memory(line, "after a CompAck taken before its agent's reset");
    share(3, line);
    env.drain(0);
  endtask

  // a request taken while its agent's sweep runs waits ahead of the request buffer, with a
  // request of a live agent behind it, and its agent is reset again
  task reset_request_in_skid();
    line_t line = BASE + 42'h8500;
    home_request stale;
    home_request live;
    home_request fresh;
    own(1, line);
    env.reset_agent(5, 20);
    stale = env.agents[5].request(line, HOME_OP_READ_OWN);
    for (int n = 0; n < 100 && !stale.accepted; n++) env.cycles(1);
    live = env.agents[6].request(BASE + 42'h8501, HOME_OP_READ_OWN);
    for (int n = 0; n < 100 && !live.accepted; n++) env.cycles(1);
    if (!stale.accepted || !live.accepted)
      home_report::error("the requests were not taken while the sweep ran");
    env.cycles(10);
    if (live.filled) home_report::info("the live agent's request did not wait for the sweep");
    env.reset_agent(5, 20);
    env.wait_filled(live, 1000);
    env.agents[6].write(BASE + 42'h8501);
    settle(100);
    if (stale.filled) home_report::error("the request of a reset agent was filled");
    fresh = env.agents[5].request(line, HOME_OP_READ_OWN);
    env.wait_filled(fresh, 1000);
    env.agents[5].write(line);
    expect_state(1, line, AGENT_INVALID);
    env.drain();
  endtask

  // a request taken as its agent's ready rises waits for the sweep and then goes to the line
  // table. A first run measures when it leaves for the table, from its memory read, and the
  // agent is then reset at each offset around that cycle, so that its ready falls while the
  // request is in the line table's request stage
  task reset_requester_at_accept();
    line_t probe = BASE + 42'h8600;
    longint rise;
    longint leave;
    home_request r;
    env.reset_agent(2, 20);
    rise = home_report::cycle;
    r = env.agents[2].request(probe, HOME_OP_READ_OWN);
    env.wait_filled(r);
    // the memory read goes out seven cycles after the request reaches the table
    leave = env.read_issued[probe] - 7 - rise;
    home_report::info($sformatf("the request left for the line table %0d cycles after the ready rose",
                                leave));
    settle(200);
    for (int offset = -3; offset <= 3; offset++) begin
      line_t line = probe + line_t'(offset + 4);
      home_request next;
      env.reset_agent(2, 20);
      rise = home_report::cycle;
      r = env.agents[2].request(line, HOME_OP_READ_OWN);
      while (home_report::cycle < rise + leave + longint'(offset) - 1) env.cycles(1);
      env.reset_agent(2, 10, 1);
      settle(200);
      if (r.filled) home_report::error($sformatf("%s filled after its agent's reset", r.describe()));
      next = env.agents[3].request(line, HOME_OP_READ_SHARED);
      env.wait_filled(next);
      settle(200);
    end
    env.drain();
  endtask

  // the requester's write-back overtakes its CompAck, and the requester is reset at each delay
  // after the CompAck is taken, from the cycle after; the CompAck was taken, so the write-back
  // is applied
  task reset_ack_at_accept();
    for (int delay = 0; delay < 6; delay++) begin
      line_t line = BASE + 42'h8700 + line_t'(delay);
      home_request r;
      longint wbs;
      longint acks;
      env.agents[1].hold_acks = 1;
      r = env.agents[1].request(line, HOME_OP_READ_OWN);
      env.wait_filled(r);
      env.agents[1].write(line);
      wbs = env.wbs;
      void'(env.agents[1].evict(line));
      for (int n = 0; n < 200 && env.wbs == wbs; n++) env.cycles(1);
      env.cycles(20);
      acks = env.acks;
      env.agents[1].release_all();
      env.agents[1].hold_acks = 0;
      for (int n = 0; n < 200 && env.acks == acks; n++) env.cycles(1);
      env.cycles(delay);
      env.reset_agent(1, 10, 1);
      settle(100);
      expect_memory(line, $sformatf("after a CompAck taken %0d cycles before its agent's reset",
                                    delay));
      share(3, line);
    end
    env.drain();
  endtask

  // as reset_ack_queued, with the requester reset at each offset after the last reserved
  // opcode is taken, so that its ready falls while the CompAck waits in the CompAck queue,
  // leaves it or is in the line table's CompAck stage
  task reset_ack_leaving_queue();
    int blocker = 50;
    for (int offset = 0; offset < 8; offset++) begin
      line_t line = BASE + 42'h8380 + line_t'(offset);
      home_request r;
      longint wbs;
      longint acks;
      env.agents[1].hold_acks = 1;
      r = env.agents[1].request(line, HOME_OP_READ_OWN);
      env.wait_filled(r);
      env.agents[1].write(line);
      wbs = env.wbs;
      void'(env.agents[1].evict(line));
      for (int n = 0; n < 200 && env.wbs == wbs; n++) env.cycles(1);
      env.cycles(20);
      fork
        env.reset_agent(blocker, 100);
      join_none
      env.cycles(2);
      for (int i = 0; i < 30; i++) env.raw_request(2, i % 64, 2, BASE + 42'h8400 + line_t'(i));
      env.cycles(3);
      env.raw_ack(blocker, line);
      while (env.raw_q[1].size() > 0 || env.raw_cur[1] != null) env.cycles(1);
      acks = env.acks;
      env.agents[1].release_all();
      env.agents[1].hold_acks = 0;
      for (int n = 0; n < 200 && env.acks == acks; n++) env.cycles(1);
      if (env.acks == acks) home_report::error("the CompAck was not taken");
      while (env.raw_q[0].size() > 0 || env.raw_cur[0] != null) env.cycles(1);
      env.cycles(offset);
      env.reset_agent(1, 20, 1);
      settle(200);
      expect_memory(line, $sformatf("after a CompAck taken before its agent's reset, offset %0d",
                                    offset));
      share(3, line);
    end
    env.drain(0);
  endtask

  // whole write-backs of owners wait behind a full write-back pool, in the line table's header
  // stage, the data path's header queue and ingress, when their agents are reset
  task reset_wb_queued();
    int count = HOME_WRITES + HOME_LTE_WB + 4;
    longint wbs;
    for (int i = 0; i < count; i++) own(i, BASE + 42'h8800 + line_t'(i));
    env.mem.set_latency(env.mem.read_latency(), 400);
    wbs = env.wbs;
    for (int i = 0; i < count; i++) void'(env.agents[i].evict(BASE + 42'h8800 + line_t'(i)));
    for (int n = 0; n < 300 && env.wbs - wbs < longint'(HOME_WRITES + HOME_LTE_WB + 2); n++)
      env.cycles(1);
    env.cycles(20);
    home_report::info($sformatf("%0d of %0d write-backs taken when their agents are reset",
                                env.wbs - wbs, count));
    for (int i = 0; i < count; i++) begin
      automatic int a = i;
      fork
        env.reset_agent(a, 30, 1);
      join_none
    end
    env.cycles(40);
    env.mem.set_latency(env.mem.read_latency(), 40);
    settle(200);
    for (int i = 0; i < count; i++) share(48 + i % 8, BASE + 42'h8800 + line_t'(i));
    env.drain();
  endtask

  // two requests that each need a snoop of one owner, one for a line it owns and one that
  // evicts its line from a full set, and the owner is reset at each delay after the first is
  // taken, so that the reset can land between a decision and the grant of its snoop job
  task reset_owner_before_snoop();
    int owner = 1;
    int requester = 2;
    for (int gap = 0; gap < 5; gap++) begin
      for (int delay = 2; delay < 14; delay++) begin
        int k = gap * 12 + delay - 2;
        int set = 1 + k;
        line_t other = set_line(300 + k, 0);
        home_request evicting;
        home_request owned;
        for (int t = 0; t < HOME_SF_WAYS; t++) own(owner, set_line(set, t));
        own(owner, other);
        evicting = env.agents[requester].request(set_line(set, HOME_SF_WAYS), HOME_OP_READ_OWN);
        env.cycles(gap);
        owned = env.agents[requester].request(other, HOME_OP_READ_OWN);
        for (int n = 0; n < 200 && !evicting.accepted; n++) env.cycles(1);
        env.cycles(delay);
        env.reset_agent(owner, 20, 1);
        env.wait_filled(evicting);
        env.wait_filled(owned);
        settle();
      end
    end
    env.drain();
  endtask

  function void ready_pattern(int index, output bit pattern[$]);
    case (index)
      0: pattern = '{1'b1, 1'b0};
      1: pattern = '{1'b0, 1'b1};
      2: pattern = '{1'b1, 1'b1, 1'b0, 1'b0};
      default: pattern = '{1'b1, 1'b0, 1'b0};
    endcase
  endfunction

  function string pattern_name(bit pattern[$]);
    string name = "";
    foreach (pattern[i]) name = {name, i == 0 ? "" : ",", pattern[i] ? "1" : "0"};
    return name;
  endfunction

  // The owner's snoop ready, set by the caller, holds while another agent's ReadOwn snoops it.
  // If the snoop misses its bound the owner's ready is held high, so that the test goes on
  // and reports the fill as well.
  task snoop_owner_under_ready(int owner, int requester, line_t line, string what,
                               int snoop_limit);
    home_request r;
    int earlier;
    longint taken = -1;
    earlier = env.snoops_taken(owner, line);
    env.cycles($urandom_range(7));
    r = env.agents[requester].request(line, HOME_OP_READ_OWN);
    for (int n = 0; n < 200 && !r.accepted; n++) env.cycles(1);
    if (!r.accepted) home_report::error($sformatf("%s: %s not accepted", what, r.describe()));
    while (taken < 0 && home_report::cycle - r.accept_cycle <= longint'(snoop_limit)) begin
      env.cycles(1);
      if (env.snoops_taken(owner, line) > earlier) taken = home_report::cycle;
    end
    if (taken < 0) begin
      home_report::error($sformatf("%s: INVALIDATE of line %h to agent %0d not taken within %0d cycles of the request's acceptance",
                                   what, line, owner, snoop_limit));
      env.set_snoop_ready(owner, 100);
      taken = home_report::cycle;
    end
    while (!r.installed && home_report::cycle - taken <= longint'(SNOOP_BOUND)) env.cycles(1);
    if (!r.installed)
      home_report::error($sformatf("%s: %s not filled within %0d cycles of the snoop", what,
                                   r.describe(), SNOOP_BOUND));
    env.set_snoop_ready(owner, -1);
    env.wait_filled(r);
    env.agents[requester].write(line);
    settle();
    expect_snoops(owner, line, 1, INVALIDATE, what);
    expect_state(requester, line, AGENT_OWNED);
  endtask

  // the owner's snoop ready repeats 1,0 / 0,1 / 1,1,0,0 / 1,0,0
  task snoop_ready_toggling();
    for (int p = 0; p < 4; p++) begin
      line_t line = BASE + 42'h9000 + line_t'(p);
      bit pattern[$];
      ready_pattern(p, pattern);
      own(20, line);
      env.set_snoop_pattern(20, pattern);
      snoop_owner_under_ready(20, 3, line, {"snoop ready ", pattern_name(pattern)}, SNOOP_BOUND);
    end
    env.drain();
  endtask

  // The owner's snoop ready is high one cycle in ten. A wait of 100 cycles with ready low
  // throughout has odds of 0.9^100, about 3e-5, so the snoop bound is raised by 100 cycles.
  task snoop_ready_random();
    for (int i = 0; i < 6; i++) begin
      line_t line = BASE + 42'h9010 + line_t'(i);
      own(20, line);
      env.set_snoop_ready(20, 10);
      snoop_owner_under_ready(20, 3, line, $sformatf("random snoop ready, line %0d", i),
                              SNOOP_BOUND + 100);
    end
    env.drain();
  endtask

  // A holder is reset while a transaction of its line runs, and must not be snooped for the
  // line again. In input A a sharer's ready falls two or three cycles after another agent's
  // ReadOwn is accepted. In input B an owner keeps a copy at a SHARE and is reset for longer
  // than its sweep before the transaction records its holders.
  task reset_holder_during_txn();
    line_t a_line = line_t'(42'h1302);
    line_t b_line = BASE + 42'h9100;
    home_request r;
    home_request reader;
    longint fall;

    // input A
    for (int delay = 2; delay <= 3; delay++) begin
      share(22, a_line);
      r = env.agents[30].request(a_line, HOME_OP_READ_OWN);
      for (int n = 0; n < 200 && !r.accepted; n++) env.cycles(1);
      env.cycles(delay - 1);
      fall = home_report::cycle + 1;
      env.reset_agent(22, 2, 1);
      env.wait_filled(r);
      env.agents[30].write(a_line);
      settle(100);
      if (env.snoops_taken(22, a_line, fall) != 0)
        home_report::error($sformatf("input A, delay %0d: agent 22 snooped %0d times for line %h after its ready fell",
                                     delay, env.snoops_taken(22, a_line, fall), a_line));
      void'(env.agents[30].evict(a_line));
      settle();
    end

    // input B
    own(17, b_line);
    env.agents[17].keep_choice = 1;
    env.agents[38].hold_acks = 1;
    reader = env.agents[38].request(b_line, HOME_OP_READ_SHARED);
    env.wait_filled(reader);
    expect_snoops(17, b_line, 1, SHARE, "input B");
    expect_state(17, b_line, AGENT_SHARED);
    fall = home_report::cycle + 1;
    env.reset_agent(17, 238, 1);
    env.cycles(10);
    env.agents[38].release_all();
    settle(100);
    r = env.agents[18].request(b_line, HOME_OP_READ_OWN);
    env.wait_filled(r);
    env.agents[18].write(b_line);
    settle();
    if (env.snoops_taken(17, b_line, fall, INVALIDATE) != 0)
      home_report::error($sformatf("input B: agent 17 got an INVALIDATE of line %h after its reset",
                                   b_line));
    expect_snoops(38, b_line, 1, INVALIDATE, "input B");
    env.drain();
  endtask

  task wait_raw_taken(int channel);
    while (env.raw_q[channel].size() > 0 || env.raw_cur[channel] != null) env.cycles(1);
  endtask

  // A hit with a bad id or agent comes from an agent that is still being swept after its reset,
  // and its beat 1 follows at least gap cycles after beat 0. The hit is dropped whole and only
  // beat 0 is logged. Case 3 uses the id of a snoop outstanding to another agent.
  task err_snp_swept_beat_gap();
    int agent = 12;
    int gaps[4] = '{2, 3, 8, 2};
    line_t line = BASE + 42'h9200;
    home_request r;
    int held_id = -1;
    foreach (gaps[c]) begin
      int id = 200;
      int code = int'(HOME_ERR_SNP_ID);
      longint beat0;
      longint beat1;
      bit [31:0] pending;
      bit [31:0] logged;
      if (c == 3) begin
        snoop_held(line, r, held_id);
        id = held_id;
        code = int'(HOME_ERR_SNP_AGENT);
      end
      env.reset_agent(agent, 4);
      env.cycles(2);
      env.raw_snprsp(agent, id, 1, 0, '1);
      wait_raw_taken(3);
      beat0 = home_report::cycle;
      env.cycles(gaps[c] - 1);
      env.raw_snprsp(agent, id, 1, 1, '1);
      wait_raw_taken(3);
      beat1 = home_report::cycle;
      env.read_reg(REG_SWEEP_PEND_LO, pending);
      if (!pending[agent])
        home_report::error($sformatf("case %0d: sweep of agent %0d ended before beat 1 was taken",
                                     c, agent));
      if (beat1 - beat0 < longint'(gaps[c]))
        home_report::error($sformatf("case %0d: beat 1 taken %0d cycles after beat 0, expected at least %0d",
                                     c, beat1 - beat0, gaps[c]));
      env.cycles(20);
      env.read_reg(REG_LOG_COUNT, logged);
      if ((logged & 32'hff0f) != 32'h1)
        home_report::error($sformatf("case %0d: LOG_COUNT %h after a bad hit with a gap of %0d, expected one entry",
                                     c, logged, beat1 - beat0));
      expect_log(code, agent, id, '0, $sformatf("case %0d, bad hit beat 0", c));

      // entries past the first are reported and dropped, so that the next case starts empty
      for (int e = 1; e < int'(logged[3:0]); e++) begin
        bit [31:0] info;
        env.read_reg(REG_LOG_INFO, info);
        home_report::error($sformatf("case %0d: extra log entry code %0d agent %0d aux %0d", c,
                                     info[3:0], info[9:4], info[23:16]));
        env.write_reg(REG_LOG_POP, 32'h1);
      end
      env.write_reg(REG_LOG_POP, 32'h2);
      for (int n = 0; n < 400 && pending[agent]; n += 10) begin
        env.cycles(10);
        env.read_reg(REG_SWEEP_PEND_LO, pending);
      end
      if (pending[agent]) home_report::error($sformatf("case %0d: sweep of agent %0d never ended", c, agent));
    end
    env.agents[1].release_all();
    env.wait_filled(r);
    expect_log_empty("after the bad hits");
    share(agent, line + 1);
    env.drain();
  endtask

  function bit job_seen(line_t line);
    foreach (env.job_log[j]) if (env.job_log[j].line == line) return 1;
    return 0;
  endfunction

  // The snoop queues of two sharers stay full while one requester asks for their lines, which
  // take the line table entries from 1 in turn, the first sharer's the even ones and the second
  // sharer's the odd ones. The first sharer is then also snooped through entry 0, whose job comes
  // last. Every snoop of the first sharer must be shown within the bound below of its job. The
  // specification gives no snoop latency, so the bound allows every waiting agent a turn for
  // each line table entry, each of SNOOP_HOLD cycles.
  task snoop_entry_fairness();
    int first = 10;
    int second = 11;
    int reader = 2;
    int writer = 3;
    int requester = 1;
    int waiting_agents = 3;
    int count = HOME_LTE_GEN - 2 < 20 ? HOME_LTE_GEN - 2 : 20;
    int bound = waiting_agents * HOME_LTE * SNOOP_HOLD + 8;
    line_t entry_line = BASE + 42'ha100;
    home_request others[$];
    home_request reading;
    home_request owning;
    longint worst = 0;
    int targets = 0;
    for (int i = 1; i <= count; i++) share(i % 2 == 0 ? first : second, BASE + 42'ha000 + line_t'(i));
    share(first, entry_line);
    env.fabric_hold[first] = 1;
    env.fabric_hold[second] = 1;

    // entry 0 waits for the reader's CompAck, with the ReadOwn queued behind
    env.agents[reader].hold_acks = 1;
    reading = env.agents[reader].request(entry_line, HOME_OP_READ_SHARED);
    env.wait_filled(reading);
    owning = env.agents[writer].request(entry_line, HOME_OP_READ_OWN);
    for (int n = 0; n < 200 && !owning.accepted; n++) env.cycles(1);

    env.watch_snoops = 1;
    for (int i = 1; i <= count; i++)
      others.push_back(env.agents[requester].request(BASE + 42'ha000 + line_t'(i), HOME_OP_READ_OWN));
    for (int n = 0; n < 1000 && !others[$].accepted; n++) env.cycles(1);
    env.cycles(100);
    env.agents[reader].release_all();
    for (int n = 0; n < 200 && !job_seen(entry_line); n++) env.cycles(1);
    if (!job_seen(entry_line))
      home_report::error($sformatf("no snoop job for line %h after the CompAck", entry_line));
    env.cycles(bound + 1);

    foreach (env.job_log[j]) begin
      longint shown;
      longint wait_cycles;
      if (!env.job_log[j].targets[first]) continue;
      targets++;
      shown = env.first_shown(first, env.job_log[j].lte, env.job_log[j].cycle);
      wait_cycles = shown < 0 ? home_report::cycle - env.job_log[j].cycle : shown - env.job_log[j].cycle;
      if (wait_cycles > worst) worst = wait_cycles;
      if (shown < 0)
        home_report::error($sformatf("snoop of line %h to agent %0d through entry %0d not shown within %0d cycles of its job",
                                     env.job_log[j].line, first, env.job_log[j].lte, wait_cycles));
      else if (wait_cycles > longint'(bound))
        home_report::error($sformatf("snoop of line %h to agent %0d through entry %0d shown %0d cycles after its job, bound %0d",
                                     env.job_log[j].line, first, env.job_log[j].lte, wait_cycles,
                                     bound));
      if (env.job_log[j].line == entry_line && shown >= 0)
        home_report::info($sformatf("snoop of line %h through entry %0d shown %0d cycles after its job",
                                    entry_line, env.job_log[j].lte, wait_cycles));
    end
    if (targets != count / 2 + 1)
      home_report::error($sformatf("%0d snoop jobs for agent %0d, expected %0d", targets, first,
                                   count / 2 + 1));
    home_report::info($sformatf("longest wait of agent %0d's snoops for their first showing %0d cycles",
                                first, worst));
    env.watch_snoops = 0;

    env.fabric_hold[first] = 0;
    env.fabric_hold[second] = 0;
    foreach (others[i]) env.wait_filled(others[i]);
    env.wait_filled(owning);
    env.drain();
  endtask
endclass
