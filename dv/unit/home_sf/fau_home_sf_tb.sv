module fau_home_sf_tb;
  import fau_home_pkg::*;

  localparam int unsigned RUN_CYCLES = 15000;
  localparam int unsigned DRAIN_LIMIT = 4000;
  localparam int unsigned RANDOM_SETS = 3;
  localparam int unsigned LINES_PER_SET = 24;
  localparam int unsigned HOLD_MAX = 64;
  localparam int unsigned SETTLE_CYCLES = 12;

  typedef enum int {
    LT_IDLE,
    LT_QUEUED,
    LT_WAIT,
    LT_HOLD,
    LT_NEED_EVICT,
    LT_EVICTING,
    LT_CLOSING,
    LT_GIVING_BACK,
    LT_EVICT
  } lte_state_e;

  typedef enum int {
    ACT_NONE,
    ACT_FINISH,
    ACT_GIVE_BACK,
    ACT_EVICTED
  } action_e;

  typedef struct {
    lte_state_e             state;
    logic [HOME_LINE_W-1:0] line;
    bit                     alloc;
    int                     way;
    int                     timer;
    int                     partner;
    bit                     keep;
  } lte_t;

  typedef struct {
    home_sf_update_t update;
    action_e         action;
  } update_job_t;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;

  logic                              table_sf_lookup_valid;
  home_sf_lookup_t                   table_sf_lookup;
  logic                              sf_table_lookup_ready;
  logic                              sf_table_result_valid;
  home_sf_result_t                   sf_table_result;
  logic                              table_sf_update_valid;
  home_sf_update_t                   table_sf_update;
  logic                              sf_table_update_ready;
  logic            [HOME_AGENTS-1:0] ingress_sweep_mask;
  logic                              sf_ingress_sweep_done_valid;
  logic            [HOME_AGENTS-1:0] sf_ingress_sweep_done_mask;
  logic                              sf_regs_sweep_busy;
  logic                              sf_regs_init_done;

  always #1 clk = !clk;

  // cycle watchdog, far beyond the longest run of every test, so a hang fails
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  int unsigned watchdog_cycles = 0;
  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles == WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  fau_home_sf dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .table_sf_lookup_valid      (table_sf_lookup_valid),
      .table_sf_lookup            (table_sf_lookup),
      .sf_table_lookup_ready      (sf_table_lookup_ready),
      .sf_table_result_valid      (sf_table_result_valid),
      .sf_table_result            (sf_table_result),
      .table_sf_update_valid      (table_sf_update_valid),
      .table_sf_update            (table_sf_update),
      .sf_table_update_ready      (sf_table_update_ready),
      .ingress_sweep_mask         (ingress_sweep_mask),
      .sf_ingress_sweep_done_valid(sf_ingress_sweep_done_valid),
      .sf_ingress_sweep_done_mask (sf_ingress_sweep_done_mask),
      .sf_regs_sweep_busy         (sf_regs_sweep_busy),
      .sf_regs_init_done          (sf_regs_init_done)
  );

  logic  [HOME_AGENTS-1:0] mask_seen;
  string                   test_name;
  // reference of the arrays and claims, with a stand-in for the line table
  class sf_env;
    // reference arrays, claims and waiting lists
    home_sf_state_e                    m_state            [HOME_SF_SETS] [HOME_SF_WAYS];
    logic            [HOME_LINE_W-1:0] m_line             [HOME_SF_SETS] [HOME_SF_WAYS];
    logic            [HOME_AGENTS-1:0] m_holders          [HOME_SF_SETS] [HOME_SF_WAYS];
    bit                                m_claimed          [    HOME_LTE];
    int                                m_claim_set        [    HOME_LTE];
    int                                m_claim_way        [    HOME_LTE];
    bit                                m_pending          [    HOME_LTE];
    bit                                m_waiting          [    HOME_LTE];
    logic            [HOME_LINE_W-1:0] m_pending_line     [    HOME_LTE];
    bit                                m_pending_alloc    [    HOME_LTE];
    int                                m_wait_list        [HOME_SF_SETS] [           $];

    // line table stand-in
    lte_t                              entries            [    HOME_LTE];
    home_sf_lookup_t                   lookup_queue       [           $];
    update_job_t                       update_queue       [           $];
    bit                                traffic_on;
    bit                                alloc_free_traffic;
    int                                random_sets        [ RANDOM_SETS];
    int                                pair_set;

    // results seen, for the directed tests
    int                                result_count       [    HOME_LTE];
    home_sf_result_t                   last_result        [    HOME_LTE];
    int                                result_order       [           $];

    int unsigned                       cycle;
    int unsigned                       errors;
    int unsigned                       count_kind         [           4];
    int unsigned                       count_second;
    int unsigned                       count_evictions;
    int unsigned                       count_give_backs;
    int unsigned                       count_replays;
    int unsigned                       count_sweep_cycles;
    int unsigned                       count_refusals;
    int unsigned                       count_sweeps_done;
    logic            [HOME_AGENTS-1:0] last_done_mask;

    function void error(string text);
      if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
      errors++;
    endfunction

    function logic [HOME_LINE_W-1:0] make_line(int set, int tag);
      logic [HOME_LINE_W-1:0] line;
      line = '0;
      line[HOME_SET_W-1:0] = HOME_SET_W'(set);
      line[HOME_SET_W+:12] = 12'(tag + 1);
      return line;
    endfunction

    function home_sf_entry_t masked(home_sf_entry_t entry, logic [HOME_AGENTS-1:0] mask);
      home_sf_entry_t view;
      view.state   = entry.state;
      view.holders = entry.holders & ~mask;
      if (view.state == HOME_SF_INVALID || view.holders == '0) begin
        view.state   = HOME_SF_INVALID;
        view.holders = '0;
      end
      return view;
    endfunction

    function home_sf_entry_t random_entry();
      home_sf_entry_t entry;
      int pick;
      pick = $urandom_range(0, 3);
      entry.holders = '0;
      if (pick == 0) begin
        entry.state = HOME_SF_INVALID;
      end else if (pick == 1) begin
        entry.state = HOME_SF_OWNED;
        entry.holders[$urandom_range(0, HOME_AGENTS-1)] = 1'b1;
      end else begin
        entry.state = HOME_SF_SHARED;
        for (int k = 0; k < pick; k++) entry.holders[$urandom_range(0, HOME_AGENTS-1)] = 1'b1;
      end
      return entry;
    endfunction

    // reference model

    function void model_reset();
      for (int s = 0; s < HOME_SF_SETS; s++) begin
        for (int w = 0; w < HOME_SF_WAYS; w++) begin
          m_state[s][w]   = HOME_SF_INVALID;
          m_line[s][w]    = '0;
          m_holders[s][w] = '0;
        end
        m_wait_list[s].delete();
      end
      for (int e = 0; e < HOME_LTE; e++) begin
        m_claimed[e] = 1'b0;
        m_pending[e] = 1'b0;
        m_waiting[e] = 1'b0;
      end
    endfunction

    function bit claimed_by_other(int set, int way, int lte);
      for (int e = 0; e < HOME_LTE; e++) begin
        if (e != lte && m_claimed[e] && m_claim_set[e] == set && m_claim_way[e] == way) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void model_result(home_sf_result_t r, logic [HOME_AGENTS-1:0] mask);
      int lte;
      int set;
      int hit;
      int free;
      bit victim_ok;
      bit blocked;
      home_sf_entry_t stored;
      home_sf_entry_t expect_entry;
      home_way_e expect_kind;
      logic [HOME_LINE_W-1:0] line;

      lte = int'(r.lte);
      if (!m_pending[lte]) begin
        error($sformatf("result for entry %0d with no lookup outstanding", lte));
        return;
      end
      line = m_pending_line[lte];
      set = int'(home_set(line));
      hit = -1;
      free = -1;
      victim_ok = 1'b0;
      for (int w = 0; w < HOME_SF_WAYS; w++) begin
        if (m_state[set][w] != HOME_SF_INVALID && m_line[set][w] == line) begin
          if (hit >= 0) error($sformatf("line %h held in two ways of set %0d", line, set));
          hit = w;
        end
        if (!claimed_by_other(set, w, lte)) begin
          if (m_state[set][w] == HOME_SF_INVALID && free < 0) free = w;
          if (m_state[set][w] != HOME_SF_INVALID) victim_ok = 1'b1;
        end
      end
      blocked = (free < 0 && !victim_ok) || (!m_waiting[lte] && m_wait_list[set].size() != 0);

      expect_entry = '{state: HOME_SF_INVALID, holders: '0};
      if (hit >= 0) begin
        expect_kind = HOME_WAY_HIT;
        stored.state = m_state[set][hit];
        stored.holders = m_holders[set][hit];
        expect_entry = masked(stored, mask);
        if (claimed_by_other(set, hit, lte))
          error($sformatf("entry %0d hit a way claimed by another", lte));
      end else if (!m_pending_alloc[lte]) begin
        expect_kind = HOME_WAY_NONE;
      end else if (blocked) begin
        expect_kind = HOME_WAY_NONE;
      end else if (free >= 0) begin
        expect_kind = HOME_WAY_FREE;
      end else begin
        expect_kind = HOME_WAY_VICTIM;
      end

      if (r.kind != expect_kind) begin
        error($sformatf("entry %0d line %h: kind %0d, expected %0d", lte, line, r.kind, expect_kind
              ));
        return;
      end
      if (m_waiting[lte] && m_wait_list[set][0] != lte) begin
        error(
            $sformatf(
            "entry %0d served before the older waiter %0d of set %0d", lte, m_wait_list[set][0], set
            ));
      end
      if (m_waiting[lte] && expect_kind == HOME_WAY_NONE) begin
        error($sformatf("waiting entry %0d got a second result without a way", lte));
      end

      case (expect_kind)
        HOME_WAY_HIT: begin
          if (int'(r.way) != hit)
            error($sformatf("entry %0d hit way %0d, expected %0d", lte, r.way, hit));
        end
        HOME_WAY_FREE: begin
          if (int'(r.way) != free)
            error($sformatf("entry %0d free way %0d, expected %0d", lte, r.way, free));
        end
        HOME_WAY_VICTIM: begin
          if (m_state[set][r.way] == HOME_SF_INVALID || claimed_by_other(
                  set, int'(r.way), lte
              )) begin
            error($sformatf("entry %0d victim way %0d is invalid or claimed", lte, r.way));
          end
          if (r.victim_line != m_line[set][r.way]) begin
            error($sformatf(
                  "entry %0d victim line %h, expected %h", lte, r.victim_line, m_line[set][r.way]));
          end
          stored.state   = m_state[set][r.way];
          stored.holders = m_holders[set][r.way];
          expect_entry   = masked(stored, mask);
        end
        default: ;
      endcase
      if (r.entry != expect_entry) begin
        error($sformatf(
              "entry %0d line %h: entry %0d/%h, expected %0d/%h",
              lte,
              line,
              r.entry.state,
              r.entry.holders,
              expect_entry.state,
              expect_entry.holders
              ));
      end

      // bookkeeping
      if (expect_kind == HOME_WAY_NONE && m_pending_alloc[lte] && hit < 0) begin
        if (!m_waiting[lte]) begin
          m_wait_list[set].push_back(lte);
          m_waiting[lte] = 1'b1;
        end
        return;
      end
      if (m_waiting[lte]) begin
        void'(m_wait_list[set].pop_front());
        m_waiting[lte] = 1'b0;
        count_second++;
      end
      m_pending[lte] = 1'b0;
      if (expect_kind != HOME_WAY_NONE) begin
        m_claimed[lte]   = 1'b1;
        m_claim_set[lte] = set;
        m_claim_way[lte] = int'(r.way);
      end
    endfunction

    function void model_update(home_sf_update_t u);
      int set;
      set = int'(home_set(u.line));
      if (u.write) begin
        for (int w = 0; w < HOME_SF_WAYS; w++) begin
          if (w != int'(u.way) && u.entry.state != HOME_SF_INVALID && m_state[set][w] != HOME_SF_INVALID
              && m_line[set][w] == u.line) begin
            error($sformatf("update puts line %h in a second way", u.line));
          end
        end
        m_state[set][u.way]   = u.entry.state;
        m_line[set][u.way]    = u.line;
        m_holders[set][u.way] = u.entry.holders;
      end
      if (u.release_claim) m_claimed[int'(u.lte)] = 1'b0;
    endfunction

    function void model_sweep(logic [HOME_AGENTS-1:0] mask);
      home_sf_entry_t stored;
      for (int s = 0; s < HOME_SF_SETS; s++) begin
        for (int w = 0; w < HOME_SF_WAYS; w++) begin
          if (m_state[s][w] != HOME_SF_INVALID) begin
            stored.state = m_state[s][w];
            stored.holders = m_holders[s][w];
            stored = masked(stored, mask);
            m_state[s][w] = stored.state;
            m_holders[s][w] = stored.holders;
          end
        end
      end
    endfunction

    // line table stand-in

    function bit line_active(logic [HOME_LINE_W-1:0] line);
      for (int e = 0; e < HOME_LTE; e++) begin
        if (entries[e].state != LT_IDLE && entries[e].line == line) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void table_reset();
      for (int e = 0; e < HOME_LTE; e++) begin
        entries[e].state   = LT_IDLE;
        entries[e].line    = '0;
        entries[e].partner = -1;
        entries[e].keep    = 1'b0;
        result_count[e]    = 0;
      end
      lookup_queue.delete();
      update_queue.delete();
      result_order.delete();
    endfunction

    function void push_lookup(int lte, logic [HOME_LINE_W-1:0] line, bit alloc);
      home_sf_lookup_t lookup;
      lookup.lte = HOME_LTE_W'(lte);
      lookup.line = line;
      lookup.alloc = alloc;
      entries[lte].state = LT_QUEUED;
      entries[lte].line = line;
      entries[lte].alloc = alloc;
      lookup_queue.push_back(lookup);
    endfunction

    function void push_update(int lte, logic [HOME_LINE_W-1:0] line, int way, bit write,
                              bit release_claim, home_sf_entry_t entry, action_e action);
      update_job_t job;
      job.update.lte           = HOME_LTE_W'(lte);
      job.update.line          = line;
      job.update.way           = HOME_WAY_W'(way);
      job.update.write         = write;
      job.update.release_claim = release_claim;
      job.update.entry         = entry;
      job.action               = action;
      update_queue.push_back(job);
    endfunction

    function int free_entry(int first, int count);
      int picks[$];
      for (int e = first; e < first + count; e++) begin
        if (entries[e].state == LT_IDLE) picks.push_back(e);
      end
      if (picks.size() == 0) return -1;
      return picks[$urandom_range(0, picks.size()-1)];
    endfunction

    // what a transaction does with its result
    function void table_result(home_sf_result_t r);
      int lte;
      int evict;
      lte = int'(r.lte);
      result_count[lte]++;
      last_result[lte] = r;
      result_order.push_back(lte);
      count_kind[r.kind]++;
      if (entries[lte].state != LT_QUEUED && entries[lte].state != LT_WAIT) return;
      entries[lte].way   = int'(r.way);
      entries[lte].timer = $urandom_range(1, HOLD_MAX);
      case (r.kind)
        HOME_WAY_HIT, HOME_WAY_FREE: entries[lte].state = LT_HOLD;
        HOME_WAY_VICTIM: begin
          if (line_active(r.victim_line)) begin
            entries[lte].state = LT_GIVING_BACK;
            push_update(lte, entries[lte].line, int'(r.way), 1'b0, 1'b1, '0, ACT_GIVE_BACK);
          end else begin
            entries[lte].state = LT_NEED_EVICT;
            entries[lte].partner = -1;
            evict = free_entry(HOME_LTE_EVICT_FIRST, HOME_LTE_EVICT);
            if (evict >= 0) begin
              entries[evict].state   = LT_EVICT;
              entries[evict].line    = r.victim_line;
              entries[evict].way     = int'(r.way);
              entries[evict].timer   = $urandom_range(2, HOLD_MAX);
              entries[evict].partner = lte;
              entries[lte].state     = LT_EVICTING;
            end
          end
        end
        default: begin
          if (entries[lte].alloc) entries[lte].state = LT_WAIT;
          else entries[lte].state = LT_IDLE;
        end
      endcase
    endfunction

    function void table_update_taken(update_job_t job);
      int lte;
      lte = int'(job.update.lte);
      case (job.action)
        ACT_FINISH: begin
          entries[lte].state = LT_IDLE;
          entries[lte].keep  = 1'b0;
        end
        ACT_GIVE_BACK: begin
          count_give_backs++;
          push_lookup(lte, entries[lte].line, 1'b1);
        end
        ACT_EVICTED: begin
          count_evictions++;
          entries[entries[lte].partner].state = LT_HOLD;
          entries[lte].state = LT_IDLE;
        end
        default: ;
      endcase
    endfunction

    // per-cycle work of the stand-in
    function void table_cycle();
      home_sf_entry_t entry;
      int lte;
      int set;
      logic [HOME_LINE_W-1:0] line;

      for (int e = 0; e < HOME_LTE; e++) begin
        if (entries[e].timer > 0) entries[e].timer--;
        case (entries[e].state)
          LT_HOLD: begin
            if (entries[e].timer == 0 && !entries[e].keep) begin
              entries[e].state = LT_CLOSING;
              if (!entries[e].alloc) begin
                push_update(e, entries[e].line, entries[e].way, 1'b1, 1'b1,
                            '{state: HOME_SF_INVALID, holders: '0}, ACT_FINISH);
              end else if ($urandom_range(0, 7) == 0) begin
                push_update(e, entries[e].line, entries[e].way, 1'b0, 1'b1, '0, ACT_FINISH);
              end else begin
                entry = random_entry();
                push_update(e, entries[e].line, entries[e].way, 1'b1, 1'b1, entry, ACT_FINISH);
              end
            end
          end
          LT_EVICT: begin
            if (entries[e].timer == 0) begin
              entries[e].state = LT_CLOSING;
              push_update(e, entries[e].line, entries[e].way, 1'b1, 1'b0,
                          '{state: HOME_SF_INVALID, holders: '0}, ACT_EVICTED);
            end
          end
          LT_NEED_EVICT: begin
            lte = free_entry(HOME_LTE_EVICT_FIRST, HOME_LTE_EVICT);
            if (lte >= 0) begin
              entries[lte].state   = LT_EVICT;
              entries[lte].line    = last_result[e].victim_line;
              entries[lte].way     = entries[e].way;
              entries[lte].timer   = $urandom_range(2, HOLD_MAX);
              entries[lte].partner = e;
              entries[e].state     = LT_EVICTING;
            end
          end
          default: ;
        endcase
      end

      // new lookups on a few sets
      if (traffic_on && lookup_queue.size() < 2 && $urandom_range(0, 1) == 0) begin
        set  = random_sets[$urandom_range(0, RANDOM_SETS-1)];
        line = make_line(set, $urandom_range(0, LINES_PER_SET - 1));
        if (!line_active(line)) begin
          if (alloc_free_traffic && $urandom_range(0, 4) == 0) begin
            lte = free_entry(HOME_LTE_WB_FIRST, HOME_LTE_WB);
            if (lte >= 0) push_lookup(lte, line, 1'b0);
          end else begin
            lte = free_entry(0, HOME_LTE_GEN);
            if (lte >= 0) push_lookup(lte, line, 1'b1);
          end
        end
      end
    endfunction

    function bit evictions_idle();
      for (int e = HOME_LTE_EVICT_FIRST; e < HOME_LTE; e++) begin
        if (entries[e].state != LT_IDLE) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit table_idle();
      for (int e = 0; e < HOME_LTE; e++) begin
        if (entries[e].state != LT_IDLE) return 1'b0;
      end
      return lookup_queue.size() == 0 && update_queue.size() == 0;
    endfunction


    function void close(int lte, home_sf_entry_t entry);
      entries[lte].state = LT_CLOSING;
      push_update(lte, entries[lte].line, entries[lte].way, 1'b1, 1'b1, entry, ACT_FINISH);
    endfunction

    function void give_back(int lte);
      entries[lte].state = LT_CLOSING;
      push_update(lte, entries[lte].line, entries[lte].way, 1'b0, 1'b1, '0, ACT_FINISH);
    endfunction

    function home_sf_entry_t shared_by(int a, int b);
      home_sf_entry_t entry;
      entry.state = HOME_SF_SHARED;
      entry.holders = '0;
      entry.holders[a] = 1'b1;
      entry.holders[b] = 1'b1;
      return entry;
    endfunction

    function home_sf_entry_t owned_by(int a);
      home_sf_entry_t entry;
      entry.state = HOME_SF_OWNED;
      entry.holders = '0;
      entry.holders[a] = 1'b1;
      return entry;
    endfunction

  endclass

  sf_env env;

  // one clock: sample and check in the middle of the cycle, drive after the edge
  task automatic step();
    bit lookup_taken;
    bit update_taken;
    update_job_t job;
    @(negedge clk);
    lookup_taken = table_sf_lookup_valid && sf_table_lookup_ready;
    update_taken = table_sf_update_valid && sf_table_update_ready;
    if (sf_table_result_valid) begin
      env.model_result(sf_table_result, mask_seen);
      env.table_result(sf_table_result);
    end
    if (update_taken) begin
      job = env.update_queue.pop_front();
      env.model_update(job.update);
      env.table_update_taken(job);
    end
    if (lookup_taken) begin
      void'(env.lookup_queue.pop_front());
      env.m_pending[table_sf_lookup.lte]       = 1'b1;
      env.m_pending_line[table_sf_lookup.lte]  = table_sf_lookup.line;
      env.m_pending_alloc[table_sf_lookup.lte] = table_sf_lookup.alloc;
    end
    if (dut.l2_replay) env.count_replays++;
    if (sf_ingress_sweep_done_valid) begin
      env.count_sweeps_done++;
      env.last_done_mask = sf_ingress_sweep_done_mask;
    end
    if (sf_regs_init_done && table_sf_update_valid && !sf_table_update_ready) env.count_refusals++;
    mask_seen = ingress_sweep_mask;
    env.table_cycle();
    @(posedge clk);
    #0.1;
    env.cycle++;
    table_sf_lookup_valid = rst_n && (env.lookup_queue.size() != 0);
    table_sf_lookup       = (env.lookup_queue.size() != 0) ? env.lookup_queue[0] : '0;
    table_sf_update_valid = rst_n && (env.update_queue.size() != 0);
    table_sf_update       = (env.update_queue.size() != 0) ? env.update_queue[0].update : '0;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain(string what);
    int unsigned start;
    env.traffic_on = 1'b0;
    start = env.cycle;
    while (!env.table_idle() && env.cycle - start < DRAIN_LIMIT) step();
    if (!env.table_idle()) begin
      for (int e = 0; e < HOME_LTE; e++) begin
        if (env.entries[e].state != LT_IDLE) begin
          env.error($sformatf(
                    "%s: entry %0d stuck in state %0d, line %h",
                    what,
                    e,
                    env.entries[e].state,
                    env.entries[e].line
                    ));
        end
      end
    end
    run(SETTLE_CYCLES);
  endtask

  // reset and clearing, checked against the ready rise of the home node
  localparam string ALL_TESTS[14] = '{
      "random",
      "random_reset",
      "alloc_pair",
      "waiters",
      "waiters_other_sets",
      "waiter_join_stream",
      "waiter_again",
      "replay",
      "sweep",
      "sweep_race",
      "clear",
      "update_hold_one_set",
      "update_hold_two_sets",
      "sweep_direct_lookup"
  };

  task automatic run_test(string name);
    case (name)
      "random": test_random(1'b0);
      "random_reset": test_random(1'b1);
      "alloc_pair": test_alloc_pair();
      "waiters": test_waiters();
      "replay": test_replay();
      "sweep": test_sweep();
      "sweep_race": test_sweep_race();
      "waiters_other_sets": test_waiters_other_sets();
      "waiter_join_stream": test_waiter_join_stream();
      "waiter_again": test_waiter_again();
      "clear": test_clear();
      "update_hold_one_set": test_update_hold(1'b0);
      "update_hold_two_sets": test_update_hold(1'b1);
      "sweep_direct_lookup": test_sweep_direct_lookup();
      default: env.error($sformatf("unknown test %s", name));
    endcase
  endtask

  task automatic reset_and_clear();
    int unsigned start;
    rst_n = 1'b0;
    table_sf_lookup_valid = 1'b0;
    table_sf_update_valid = 1'b0;
    env.model_reset();
    env.table_reset();
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    start = env.cycle;
    while (!sf_regs_init_done && env.cycle - start < HOME_READY_DELAY) begin
      if (sf_table_lookup_ready || sf_table_update_ready) env.error("ready before clearing ended");
      step();
    end
    if (!sf_regs_init_done) env.error("clearing did not end before home_ready rises");
    $display("PERF clearing %0d cycles", env.cycle - start);
  endtask

  // install a line through an allocating lookup and a closing update
  task automatic install(int lte, logic [HOME_LINE_W-1:0] line, home_sf_entry_t entry);
    env.entries[lte].keep = 1'b1;
    env.push_lookup(lte, line, 1'b1);
    while (env.entries[lte].state == LT_QUEUED) step();
    if (env.entries[lte].state != LT_HOLD)
      env.error($sformatf("install of %h did not get a free way", line));
    env.close(lte, entry);
    while (env.entries[lte].state != LT_IDLE) step();
  endtask

  // look a line up and keep the claim
  task automatic claim(int lte, logic [HOME_LINE_W-1:0] line, bit alloc);
    env.entries[lte].keep = 1'b1;
    env.push_lookup(lte, line, alloc);
    while (env.entries[lte].state == LT_QUEUED) step();
  endtask



  // every way of the set valid and unclaimed
  task automatic fill_set(int set, int base);
    int tag;
    tag = base;
    for (int w = 0; w < HOME_SF_WAYS; w++) begin
      if (env.m_state[set][w] == HOME_SF_INVALID) begin
        install(0, env.make_line(set, tag), env.owned_by(w));
        tag++;
      end
    end
  endtask



  // tests

  task automatic test_random(bit with_reset);
    for (int k = 0; k < RANDOM_SETS; k++) begin
      env.random_sets[k] = $urandom_range(0, HOME_SF_SETS - 1);
    end
    // two sets of one bank, so that bank conflicts happen
    env.random_sets[1] = (env.random_sets[0] + HOME_SF_BANKS) % HOME_SF_SETS;
    env.traffic_on = 1'b1;
    env.alloc_free_traffic = 1'b1;
    run(with_reset ? RUN_CYCLES / 2 : RUN_CYCLES);
    if (with_reset) begin
      env.traffic_on = 1'b0;
      reset_and_clear();
      // every line installed before the reset must be gone
      for (int k = 0; k < RANDOM_SETS; k++) begin
        for (int t = 0; t < LINES_PER_SET; t++) begin
          claim(HOME_LTE_WB_FIRST, env.make_line(env.random_sets[k], t), 1'b0);
          if (env.last_result[HOME_LTE_WB_FIRST].kind != HOME_WAY_NONE)
            env.error("a line survived the reset");
          env.entries[HOME_LTE_WB_FIRST].keep = 1'b0;
        end
      end
      env.traffic_on = 1'b1;
      run(RUN_CYCLES / 2);
    end
    drain("random traffic");
    if (env.count_kind[HOME_WAY_VICTIM] < 20)
      env.error($sformatf("only %0d victims", env.count_kind[HOME_WAY_VICTIM]));
    if (env.count_kind[HOME_WAY_HIT] < 50)
      env.error($sformatf("only %0d hits", env.count_kind[HOME_WAY_HIT]));
    // the reduced build has no more general entries than ways, so no set fills up
    if (HOME_LTE_GEN > HOME_SF_WAYS && env.count_second < 5)
      env.error($sformatf("only %0d waiters served", env.count_second));
  endtask

  // two new lines of one set in consecutive cycles, with one way left
  task automatic test_alloc_pair();
    env.pair_set = $urandom_range(0, HOME_SF_SETS - 1);
    for (int w = 0; w < HOME_SF_WAYS - 1; w++)
      install(w, env.make_line(env.pair_set, w), env.owned_by(w));
    for (int w = 0; w < HOME_SF_WAYS - 1; w++) claim(w, env.make_line(env.pair_set, w), 1'b1);
    env.entries[8].keep = 1'b1;
    env.entries[9].keep = 1'b1;
    env.push_lookup(8, env.make_line(env.pair_set, 20), 1'b1);
    env.push_lookup(9, env.make_line(env.pair_set, 21), 1'b1);
    run(SETTLE_CYCLES);
    if (env.result_count[8] != 1 || env.last_result[8].kind != HOME_WAY_FREE ||
        int'(env.last_result[8].way) != HOME_SF_WAYS - 1) begin
      env.error("first of the pair did not get the last free way");
    end
    if (env.result_count[9] != 1 || env.last_result[9].kind != HOME_WAY_NONE) begin
      env.error("second of the pair was not told to wait");
    end

    // the waiter takes the first way given back
    env.close(8, env.owned_by(8));
    env.give_back(3);
    run(SETTLE_CYCLES);
    if (env.result_count[9] != 2 || env.last_result[9].kind != HOME_WAY_VICTIM) begin
      env.error("the waiter of the pair was not served by the way given back");
    end
    env.entries[9].keep = 1'b0;
    for (int w = 0; w < HOME_SF_WAYS - 1; w++) begin
      if (w != 3) env.give_back(w);
    end
    drain("first pair");

    // with every way valid and unclaimed, the pair takes two different victims
    fill_set(env.pair_set, 40);
    env.entries[8].keep = 1'b1;
    env.entries[9].keep = 1'b1;
    env.push_lookup(8, env.make_line(env.pair_set, 30), 1'b1);
    env.push_lookup(9, env.make_line(env.pair_set, 31), 1'b1);
    run(SETTLE_CYCLES);
    if (env.last_result[8].kind != HOME_WAY_VICTIM || env.last_result[9].kind != HOME_WAY_VICTIM ||
        env.last_result[8].way == env.last_result[9].way) begin
      env.error("the second pair did not take two different victims");
    end
    env.entries[8].keep = 1'b0;
    env.entries[9].keep = 1'b0;
    drain("second pair");
  endtask

  // every way claimed, two waiters, then a way frees as a new lookup arrives
  task automatic test_waiters();
    int set;
    set = $urandom_range(0, HOME_SF_SETS - 1);
    for (int w = 0; w < HOME_SF_WAYS; w++)
      install(w, env.make_line(set, w), env.shared_by(w, w + 8));
    for (int w = 0; w < HOME_SF_WAYS; w++) claim(w, env.make_line(set, w), 1'b1);
    for (int e = 8; e < 11; e++) env.entries[e].keep = 1'b1;
    env.push_lookup(8, env.make_line(set, 40), 1'b1);
    run(2);
    env.push_lookup(9, env.make_line(set, 41), 1'b1);
    run(SETTLE_CYCLES);
    if (env.last_result[8].kind != HOME_WAY_NONE || env.last_result[9].kind != HOME_WAY_NONE) begin
      env.error("lookups of a full set were not told to wait");
    end

    // the freed way goes to the oldest waiter, not to a lookup of the same cycle
    env.give_back(0);
    env.push_lookup(10, env.make_line(set, 42), 1'b1);
    run(SETTLE_CYCLES);
    if (env.result_count[8] != 2 || env.result_count[9] != 1)
      env.error("the oldest waiter was not served first");
    if (env.result_count[10] != 1 || env.last_result[10].kind != HOME_WAY_NONE) begin
      env.error("a new lookup passed the waiters");
    end
    env.give_back(1);
    run(SETTLE_CYCLES);
    if (env.result_count[9] != 2 || env.result_count[10] != 1)
      env.error("the second waiter was not served next");
    env.give_back(2);
    run(SETTLE_CYCLES);
    if (env.result_count[10] != 2) env.error("the last waiter was not served");

    // two ways free back to back: the second waiter must not wait for a third
    while (!env.evictions_idle()) step();
    env.entries[11].keep = 1'b1;
    env.entries[HOME_LTE_EVICT_FIRST].keep = 1'b1;
    env.push_lookup(11, env.make_line(set, 43), 1'b1);
    env.push_lookup(HOME_LTE_EVICT_FIRST, env.make_line(set, 44), 1'b1);
    run(SETTLE_CYCLES);
    env.give_back(3);
    env.give_back(4);
    run(SETTLE_CYCLES);
    if (env.result_count[11] != 2 || env.result_count[HOME_LTE_EVICT_FIRST] != 2) begin
      env.error("two freed ways did not serve both waiters");
    end
    for (int w = 5; w < HOME_SF_WAYS; w++) env.give_back(w);
    for (int e = 8; e < 12; e++) env.entries[e].keep = 1'b0;
    env.entries[HOME_LTE_EVICT_FIRST].keep = 1'b0;
    drain("waiters");
  endtask

  // waiters of a full set stay asleep until a way frees, so lookups of other sets in its bank
  // take the bare pipeline from acceptance at L0 to the result at L3
  task automatic test_waiters_other_sets();
    int set;
    int lte;
    int unsigned start;
    set = $urandom_range(0, HOME_SF_SETS - 1);
    for (int w = 0; w < HOME_SF_WAYS; w++)
      install(w, env.make_line(set, w), env.shared_by(w, w + 8));
    for (int w = 0; w < HOME_SF_WAYS; w++) claim(w, env.make_line(set, w), 1'b1);
    for (int e = 8; e < 11; e++) begin
      env.entries[e].keep = 1'b1;
      env.push_lookup(e, env.make_line(set, 40 + e), 1'b1);
      run(SETTLE_CYCLES);
    end

    for (int i = 0; i < 16; i++) begin
      lte = 12 + i;
      env.entries[lte].keep = 1'b1;
      env.push_lookup(lte, env.make_line((set + HOME_SF_BANKS * (i + 1)) % HOME_SF_SETS, 1), 1'b1);
      start = env.cycle;
      while (!env.m_pending[lte] && env.result_count[lte] == 0 && env.cycle - start < 100) step();
      start = env.cycle;
      while (env.result_count[lte] == 0 && env.cycle - start < 100) step();
      if (env.cycle - start > 3) begin
        env.error($sformatf(
                  "lookup of set %0d took %0d cycles from acceptance to result beside the waiters of set %0d, expected 3",
                  (set + HOME_SF_BANKS * (i + 1)) % HOME_SF_SETS,
                  env.cycle - start,
                  set
                  ));
      end
      run(2);
    end
    if (env.result_count[8] != 1 || env.result_count[9] != 1 || env.result_count[10] != 1)
      env.error("a waiter of the full set got a second result with no way freed");

    for (int w = 0; w < HOME_SF_WAYS; w++) env.give_back(w);
    run(SETTLE_CYCLES);
    for (int e = 8; e < 28; e++) env.entries[e].keep = 1'b0;
    drain("waiters_other_sets");
  endtask

  // a lookup that starts the waiting list of a full set, followed in every cycle by lookups of
  // other sets, each of which must still take the bare pipeline from acceptance to result
  task automatic test_waiter_join_stream();
    int set;
    int lte;
    int unsigned accepted[HOME_LTE];
    bit seen[HOME_LTE];
    bit answered[HOME_LTE];
    set = $urandom_range(0, HOME_SF_SETS - 1);
    for (int w = 0; w < HOME_SF_WAYS; w++)
      install(w, env.make_line(set, w), env.shared_by(w, w + 8));
    for (int w = 0; w < HOME_SF_WAYS; w++) claim(w, env.make_line(set, w), 1'b1);

    env.entries[8].keep = 1'b1;
    env.push_lookup(8, env.make_line(set, 48), 1'b1);
    for (int i = 0; i < 12; i++) begin
      lte = 12 + i;
      env.entries[lte].keep = 1'b1;
      env.push_lookup(lte, env.make_line((set + 1 + i) % HOME_SF_SETS, 1), 1'b1);
    end

    for (int c = 0; c < 40; c++) begin
      step();
      for (int i = 0; i < 12; i++) begin
        lte = 12 + i;
        if (!seen[lte] && env.m_pending[lte]) begin
          seen[lte] = 1'b1;
          accepted[lte] = env.cycle;
        end
        if (seen[lte] && !answered[lte] && env.result_count[lte] != 0) begin
          answered[lte] = 1'b1;
          if (env.cycle - accepted[lte] > 3) begin
            env.error($sformatf(
                      "lookup %0d behind a joining waiter took %0d cycles from acceptance to result, expected 3",
                      lte,
                      env.cycle - accepted[lte]
                      ));
          end
        end
      end
    end
    for (int i = 0; i < 12; i++) begin
      if (env.result_count[12+i] != 1) env.error($sformatf("lookup %0d got no result", 12 + i));
    end
    if (env.result_count[8] != 1 || env.last_result[8].kind != HOME_WAY_NONE)
      env.error("the lookup of the full set was not told to wait");

    for (int w = 0; w < HOME_SF_WAYS; w++) env.give_back(w);
    run(SETTLE_CYCLES);
    env.entries[8].keep = 1'b0;
    for (int e = 12; e < 24; e++) env.entries[e].keep = 1'b0;
    drain("waiter_join_stream");
  endtask

  // eleven entries share the eight ways of one set, so each holds a way, gives it back, looks up
  // a new line and waits again, again and again; the ways freed come singly, in pairs, and
  // beside a new lookup, and every entry ends with a lookup that finds a free way at once
  task automatic test_waiter_again();
    localparam int ENTRIES = HOME_SF_WAYS + 3;
    int set;
    int tag;
    int holders[$];
    int freed[$];
    int pick;
    int waiting;
    int expect_served;
    int unsigned served;
    int unsigned start;
    set = $urandom_range(0, HOME_SF_SETS - 1);
    tag = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      env.entries[e].keep = 1'b1;
      env.push_lookup(e, env.make_line(set, tag), 1'b1);
      tag++;
      run(2);
    end
    run(SETTLE_CYCLES);

    for (int round = 0; round < 60; round++) begin
      holders.delete();
      for (int e = 0; e < ENTRIES; e++) begin
        if (env.entries[e].state == LT_HOLD) holders.push_back(e);
      end
      holders.shuffle();
      freed.delete();
      if (holders.size() == 0) begin
        run(SETTLE_CYCLES);
        continue;
      end
      case (round % 4)
        0: freed.push_back(holders[0]);
        1: begin
          freed.push_back(holders[0]);
          if (holders.size() > 1) freed.push_back(holders[1]);
        end
        default: begin
          pick = $urandom_range(0, holders.size() - 1);
          freed.push_back(holders[pick]);
        end
      endcase
      waiting = env.m_wait_list[set].size();
      served  = env.count_second;
      foreach (freed[i]) env.give_back(freed[i]);
      start = env.cycle;
      while (env.cycle - start < 200 && !(env.update_queue.size() == 0 &&
             env.entries[freed[0]].state == LT_IDLE && env.entries[freed[$]].state == LT_IDLE))
      step();
      run(SETTLE_CYCLES);
      // every freed way goes to a waiter while waiters are left; a lookup still in flight at the
      // give-back can join and be served too
      expect_served = (freed.size() < waiting) ? freed.size() : waiting;
      if (env.count_second - served < expect_served || env.count_second - served > freed.size())
      begin
        env.error($sformatf(
                  "%0d ways freed with %0d waiters in set %0d, %0d waiters served",
                  freed.size(),
                  waiting,
                  set,
                  env.count_second - served
                  ));
      end
      foreach (freed[i]) begin
        env.entries[freed[i]].keep = 1'b1;
        env.push_lookup(freed[i], env.make_line(set, tag), 1'b1);
        tag++;
      end
      run((round % 3 == 0) ? 1 : SETTLE_CYCLES);
    end
    run(SETTLE_CYCLES);

    for (int e = 0; e < ENTRIES; e++) env.entries[e].keep = 1'b0;
    drain("waiter_again");
    for (int e = 0; e < ENTRIES; e++) begin
      claim(e, env.make_line(set, tag), 1'b1);
      tag++;
      if (env.last_result[e].kind == HOME_WAY_NONE)
        env.error($sformatf("entry %0d told to wait with no waiter and no claim in its set", e));
      env.entries[e].keep = 1'b0;
      drain("waiter_again, lookups alone");
    end
    if (env.count_second < 40) env.error($sformatf("only %0d waiters served", env.count_second));
  endtask

  // a way of the set is cleared while a lookup of the set is between read and compare
  task automatic test_replay();
    int set;
    int lte;
    int tag;
    set = $urandom_range(0, HOME_SF_SETS - 1);
    tag = 100;
    for (int offset = 0; offset < 6; offset++) begin
      for (int way = 0; way < HOME_SF_WAYS; way += 3) begin
        fill_set(set, tag);
        tag += HOME_SF_WAYS;
        claim(8, env.m_line[set][way], 1'b1);
        lte = 9 + (offset % 2);
        env.push_lookup(lte, env.make_line(set, tag), 1'b1);
        tag++;
        run(offset);
        env.close(8, '{state: HOME_SF_INVALID, holders: '0});
        drain("replay");
      end
    end
    if (env.count_replays == 0) env.error("no lookup was replayed");
  endtask

  // sweep of two agents while some ways are claimed and written
  task automatic test_sweep();
    int sets[2];
    int unsigned start;
    logic [HOME_AGENTS-1:0] mask;
    sets[0] = $urandom_range(0, HOME_SF_SETS - 1);
    sets[1] = (sets[0] + 1) % HOME_SF_SETS;
    mask = '0;
    mask[3] = 1'b1;
    mask[40] = 1'b1;
    for (int k = 0; k < 2; k++) begin
      install(0, env.make_line(sets[k], 0), env.owned_by(3));
      install(1, env.make_line(sets[k], 1), env.owned_by(7));
      install(2, env.make_line(sets[k], 2), env.shared_by(3, 40));
      install(3, env.make_line(sets[k], 3), env.shared_by(3, 9));
      install(4, env.make_line(sets[k], 4), env.owned_by(40));
      install(5, env.make_line(sets[k], 5), env.shared_by(40, 41));
      install(6, env.make_line(sets[k], 6), env.shared_by(5, 6));
    end
    // claimed ways are swept as well, and a closing update that lands meanwhile is kept
    for (int k = 0; k < 2; k++) begin
      claim(8 + k * 3, env.make_line(sets[k], 0), 1'b1);
      claim(9 + k * 3, env.make_line(sets[k], 3), 1'b1);
      claim(10 + k * 3, env.make_line(sets[k], 5), 1'b1);
    end
    ingress_sweep_mask = mask;
    start = env.cycle;
    for (int k = 0; k < 2; k++) begin
      env.push_update(9 + k * 3, env.make_line(sets[k], 3), env.entries[9+k*3].way, 1'b1, 1'b0,
                      env.shared_by(9, 12), ACT_NONE);
    end
    while (!sf_ingress_sweep_done_valid && env.cycle - start < 4 * HOME_SF_ROWS + 200) begin
      step();
      if (!sf_regs_sweep_busy && !sf_ingress_sweep_done_valid && env.cycle - start > 2) begin
        env.error("sweep not busy while it runs");
      end
    end
    if (!sf_ingress_sweep_done_valid) env.error("sweep did not end");
    if (sf_ingress_sweep_done_mask != mask) env.error("sweep reported another mask");
    env.count_sweep_cycles = env.cycle - start;
    $display("PERF sweep %0d cycles", env.count_sweep_cycles);
    // the sweep is judged against the claims it ran under
    env.model_sweep(mask);
    step();
    ingress_sweep_mask = '0;
    run(SETTLE_CYCLES);
    if (sf_regs_sweep_busy) env.error("a second sweep started for the same agents");
    for (int k = 0; k < 2; k++) begin
      env.give_back(8 + k * 3);
      env.give_back(9 + k * 3);
      env.give_back(10 + k * 3);
    end
    drain("sweep claims");

    // read everything back without the mask, no way names a swept agent
    for (int k = 0; k < 2; k++) begin
      for (int t = 0; t < 7; t++) begin
        claim(HOME_LTE_WB_FIRST, env.make_line(sets[k], t), 1'b0);
        if (env.entries[HOME_LTE_WB_FIRST].state == LT_HOLD) env.give_back(HOME_LTE_WB_FIRST);
        env.entries[HOME_LTE_WB_FIRST].keep = 1'b0;
        while (env.entries[HOME_LTE_WB_FIRST].state != LT_IDLE) step();
      end
    end
  endtask

  // closing updates land on the rows while the sweep holds them
  task automatic test_sweep_race();
    int count;
    int unsigned start;
    int due[$];
    logic [HOME_AGENTS-1:0] mask;
    count = (HOME_SF_ROWS < 16) ? HOME_SF_ROWS : 16;
    mask = '0;
    mask[3] = 1'b1;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < count; i++) begin
        install(0, env.make_line(i * HOME_SF_BANKS, round), env.owned_by(3));
      end
      for (int i = 0; i < count; i++) claim(i, env.make_line(i * HOME_SF_BANKS, round), 1'b1);
      due.delete();
      for (int i = 0; i < count; i++) due.push_back(i + ((i + round) % 5));
      ingress_sweep_mask = mask;
      start = env.cycle;
      while (!sf_ingress_sweep_done_valid && env.cycle - start < 4 * HOME_SF_ROWS + 200) begin
        for (int i = 0; i < count; i++) begin
          if (int'(env.cycle - start) == due[i]) env.close(i, env.owned_by(7 + round));
        end
        step();
      end
      if (!sf_ingress_sweep_done_valid) env.error("sweep did not end");
      env.model_sweep(mask);
      step();
      ingress_sweep_mask = '0;
      drain("sweep race");
      for (int i = 0; i < count; i++) begin
        claim(HOME_LTE_WB_FIRST, env.make_line(i * HOME_SF_BANKS, round), 1'b0);
        if (env.last_result[HOME_LTE_WB_FIRST].entry != env.owned_by(7 + round)) begin
          env.error($sformatf("sweep overwrote the update of set %0d", i * HOME_SF_BANKS));
        end
        env.entries[HOME_LTE_WB_FIRST].keep = 1'b0;
        drain("sweep race read-back");
      end
    end
  endtask

  // end the open lookups of the entries as each reaches its way, the closing ones with a write
  task automatic settle_entries(int picked[$], int closing, string what);
    int unsigned start;
    bit busy;
    start = env.cycle;
    do begin
      busy = 1'b0;
      foreach (picked[i]) begin
        if (env.entries[picked[i]].state == LT_HOLD) begin
          if (picked[i] == closing) env.close(picked[i], env.owned_by($urandom_range(0, 63)));
          else env.give_back(picked[i]);
        end
        if (env.entries[picked[i]].state != LT_IDLE) busy = 1'b1;
      end
      if (busy) step();
    end while (busy && env.cycle - start < DRAIN_LIMIT);
    if (busy) env.error($sformatf("%s: entries still busy after %0d cycles", what, DRAIN_LIMIT));
  endtask

  // a valid way of the set that no entry claims, as the reference holds it
  function automatic logic [HOME_LINE_W-1:0] unclaimed_line(int set, int tag);
    for (int w = 0; w < HOME_SF_WAYS; w++) begin
      if (env.m_state[set][w] != HOME_SF_INVALID && !env.claimed_by_other(set, w, -1))
        return env.m_line[set][w];
    end
    return env.make_line(set, tag);
  endfunction

  // a hit, a miss and an allocating lookup, back to back
  task automatic push_round(int set, int general, int tag);
    env.push_lookup(HOME_LTE_WB_FIRST, unclaimed_line(set, tag), 1'b0);
    env.push_lookup(HOME_LTE_WB_FIRST + 1, env.make_line(set, tag + 1), 1'b0);
    env.push_lookup(general, env.make_line(set, tag + 2), 1'b1);
  endtask

  // updates of one bank arrive back to back with lookups of the same bank, either on the
  // lookups' own set or on another set of the bank, so that updates wait in the queue behind them
  task automatic test_update_hold(bit other_set);
    localparam int UPDATERS = 4;
    localparam int ROUNDS = 32;
    int lookup_set;
    int update_set;
    int tag;
    int offset;
    int general;
    int picked[$];
    int unsigned refusals;
    int unsigned replays;
    lookup_set = $urandom_range(0, HOME_SF_SETS - 1);
    update_set = lookup_set;
    if (other_set) begin
      update_set = (lookup_set + HOME_SF_BANKS * $urandom_range(1, HOME_SF_ROWS - 1)) %
          HOME_SF_SETS;
    end

    // lines to hit in the lookup set, and the ways that the updates write
    for (int w = 0; w < 4; w++) begin
      install(0, env.make_line(lookup_set, 200 + w), env.shared_by(w, w + 20));
    end
    for (int u = 0; u < UPDATERS; u++) claim(u, env.make_line(update_set, 300 + u), 1'b1);
    refusals = env.count_refusals;
    replays = env.count_replays;

    tag = 400;
    for (int round = 0; round < ROUNDS; round++) begin
      // the lookups come one cycle ahead of the updates, with them, or up to two cycles later
      offset  = round % 4 - 1;
      general = UPDATERS + round % (HOME_LTE_GEN - UPDATERS);
      picked.delete();
      picked.push_back(HOME_LTE_WB_FIRST);
      picked.push_back(HOME_LTE_WB_FIRST + 1);
      picked.push_back(general);
      foreach (picked[i]) env.entries[picked[i]].keep = 1'b1;
      if (offset < 0) begin
        push_round(lookup_set, general, tag);
        step();
      end
      for (int u = 0; u < UPDATERS; u++) begin
        env.push_update(u, env.entries[u].line, env.entries[u].way, 1'b1, 1'b0, env.random_entry(),
                        ACT_NONE);
      end
      if (offset >= 0) begin
        run(offset);
        push_round(lookup_set, general, tag);
      end
      tag += 3;
      settle_entries(picked, general, "update hold round");
      foreach (picked[i]) env.entries[picked[i]].keep = 1'b0;
    end
    refusals = env.count_refusals - refusals;
    replays  = env.count_replays - replays;
    $display("PERF update hold: %0d update refusals, %0d replays", refusals, replays);

    // on the lookup's own set a waiting update replays it, and the meetings on another set are
    // counted by the checker's cover points
    if (!other_set && replays == 0) env.error("no lookup was replayed by a waiting update of its set");

    for (int u = 0; u < UPDATERS; u++) env.entries[u].keep = 1'b0;
    for (int u = 0; u < UPDATERS; u++) env.give_back(u);
    drain("update hold");
  endtask

  // single lookups of every bank arrive with the input register empty while a sweep runs, so
  // that the sweep takes their bank first and each waits one cycle in the input register
  task automatic test_sweep_direct_lookup();
    localparam int LINES = 2 * HOME_SF_BANKS;
    int sets[LINES];
    int pick;
    int lte;
    int picked[$];
    int unsigned start;
    int unsigned accepted;
    int unsigned took;
    int results;
    int kind;
    int sweeps;
    int unsigned lookups;
    int unsigned delayed;
    bit alloc;
    logic [HOME_LINE_W-1:0] line;
    logic [HOME_AGENTS-1:0] mask;
    mask = '0;
    mask[5] = 1'b1;
    mask[33] = 1'b1;

    // every line keeps an agent outside the mask, so the sweep leaves it valid
    for (int i = 0; i < LINES; i++) begin
      sets[i] = i % HOME_SF_BANKS + HOME_SF_BANKS * $urandom_range(0, HOME_SF_ROWS - 1);
      install(0, env.make_line(sets[i], 2 * i), env.shared_by(5, 9 + i));
      install(0, env.make_line(sets[i], 2 * i + 1), env.owned_by(40 + i));
    end

    ingress_sweep_mask = mask;
    sweeps = env.count_sweeps_done;
    start = env.cycle;
    while (!sf_regs_sweep_busy && env.cycle - start < 10) step();
    if (!sf_regs_sweep_busy) env.error("sweep did not start");
    lookups = 0;
    delayed = 0;
    while (env.count_sweeps_done == sweeps && env.cycle - start < 4 * HOME_SF_ROWS + 200) begin
      pick  = $urandom_range(0, LINES - 1);
      alloc = ($urandom_range(0, 3) == 0);
      kind  = $urandom_range(0, 2);
      case (kind)
        0: line = env.make_line(sets[pick], 2 * pick);
        1: line = env.make_line(sets[pick], 2 * pick + 1);
        default: line = env.make_line(sets[pick], 100 + lookups);
      endcase
      lte = alloc ? 0 : HOME_LTE_WB_FIRST;
      env.entries[lte].keep = 1'b1;
      results = env.result_count[lte];
      env.push_lookup(lte, line, alloc);
      while (!env.m_pending[lte] && env.result_count[lte] == results) step();
      accepted = env.cycle;
      while (env.result_count[lte] == results && env.cycle - accepted < 100) step();
      took = env.cycle - accepted;
      lookups++;
      if (took == 4) delayed++;
      if (took > 4) begin
        env.error($sformatf(
                  "lookup of set %0d took %0d cycles from acceptance to result beside the sweep, expected at most 4",
                  sets[pick],
                  took
                  ));
      end
      picked.delete();
      picked.push_back(lte);
      settle_entries(picked, -1, "sweep lookup");
      env.entries[lte].keep = 1'b0;
      run($urandom_range(0, 3));
    end
    if (env.count_sweeps_done != sweeps + 1) env.error("sweep did not end once");
    if (env.last_done_mask != mask) env.error("sweep reported another mask");
    env.model_sweep(mask);
    ingress_sweep_mask = '0;
    run(SETTLE_CYCLES);
    $display("PERF sweep lookups: %0d, %0d of them one cycle late", lookups, delayed);
    if (lookups < 8) env.error($sformatf("only %0d lookups during the sweep", lookups));
    if (delayed == 0) env.error("no lookup waited for the sweep");

    // read every line back without the mask
    for (int i = 0; i < LINES; i++) begin
      for (int t = 0; t < 2; t++) begin
        claim(HOME_LTE_WB_FIRST, env.make_line(sets[i], 2 * i + t), 1'b0);
        if (env.last_result[HOME_LTE_WB_FIRST].kind != HOME_WAY_HIT)
          env.error($sformatf("line %0d of set %0d lost by the sweep", t, sets[i]));
        env.entries[HOME_LTE_WB_FIRST].keep = 1'b0;
        drain("sweep read-back");
      end
    end
  endtask

  // everything is gone after a reset
  task automatic test_clear();
    test_alloc_pair();
    reset_and_clear();
    for (int t = 0; t < 32; t++) begin
      claim(HOME_LTE_WB_FIRST, env.make_line(env.pair_set, t), 1'b0);
      if (env.last_result[HOME_LTE_WB_FIRST].kind != HOME_WAY_NONE)
        env.error("a line survived the reset");
      env.entries[HOME_LTE_WB_FIRST].keep = 1'b0;
      drain("clear");
    end
    for (int s = 0; s < HOME_SF_SETS; s += (HOME_SF_SETS / 8)) begin
      claim(0, env.make_line(s, 0), 1'b1);
      if (env.last_result[0].kind != HOME_WAY_FREE || env.last_result[0].way != '0) begin
        env.error($sformatf("set %0d not clear after reset", s));
      end
      env.give_back(0);
      drain("clear");
    end
  endtask

  initial begin
    env = new();
    env.errors = 0;
    env.cycle = 0;
    env.count_kind = '{default: 0};
    env.count_second = 0;
    env.count_evictions = 0;
    env.count_give_backs = 0;
    env.count_replays = 0;
    env.count_refusals = 0;
    env.count_sweeps_done = 0;
    env.traffic_on = 1'b0;
    env.alloc_free_traffic = 1'b0;
    ingress_sweep_mask = '0;
    mask_seen = '0;
    table_sf_lookup = '0;
    table_sf_update = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";

    // an empty name runs every test, each from its own reset
    if (test_name == "") begin
      foreach (ALL_TESTS[i]) begin
        reset_and_clear();
        run_test(ALL_TESTS[i]);
      end
    end else begin
      reset_and_clear();
      run_test(test_name);
    end

    $display("results: %0d hit, %0d free, %0d victim, %0d none; %0d second results",
             env.count_kind[HOME_WAY_HIT], env.count_kind[HOME_WAY_FREE],
             env.count_kind[HOME_WAY_VICTIM], env.count_kind[HOME_WAY_NONE], env.count_second);
    $display("evictions %0d, ways given back %0d, replays %0d", env.count_evictions,
             env.count_give_backs, env.count_replays);
    if (env.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", env.errors);
    $finish;
  end

endmodule
