module fau_store_tb;
  import fau_pkg::*;

  localparam int unsigned NUM_LOCS = NUM_SETS * NUM_WAYS;
  localparam int unsigned RUN_CYCLES = 30000;
  localparam int unsigned DRAIN_CYCLES = 20000;
  localparam int unsigned STALL_LIMIT = 3000;
  localparam int unsigned HOT_START = 12000;
  localparam int unsigned HOT_CYCLES = 400;
  localparam int unsigned PAIR_START = 13000;
  localparam int unsigned PAIR_CYCLES = 1500;
  localparam int unsigned MID_RESET = 20000;
  localparam int unsigned MERGE_START = 24000;
  localparam int unsigned SNOOP_READ_LIMIT = 12;
  localparam int unsigned MERGE_CYCLES = 1500;
  localparam int unsigned RESERVED_LTE = NUM_LTE - 1;
  localparam int unsigned HIST = 8;

  typedef enum int {
    E_FREE,
    E_LOOKUP,
    E_FILL,
    E_READY,
    E_RELEASE,
    E_SNOOPED,
    E_FOLD
  } entry_state_e;

  typedef struct {
    entry_state_e      state;
    logic [LINE_W-1:0] line;
    fau_loc_t          loc;
    int                ops;
    fau_size_e         size;
    logic [5:0]        offset;
    logic [63:0]       addend;
  } entry_t;

  typedef struct {
    bit                valid;
    bit                pinned;
    bit                evict;
    bit                watched;
    bit                dirty;
    logic [LINE_W-1:0] line;
  } loc_state_t;

  typedef struct {
    logic [LINE_W-1:0] line;
    int unsigned       loc;
    logic [511:0]      data;
    bit                dirty;
    bit                loss_seen;
    bit                watched_any;
    bit                watched_all;
    bit                decided;
    int unsigned       cycle;
  } outbound_t;

  typedef struct {
    fau_lookup_e       kind;
    logic [LINE_W-1:0] line;
    fau_size_e         size;
    logic [5:0]        offset;
    logic [63:0]       addend;
  } directed_t;

  typedef struct packed {
    logic             valid;
    logic             read;
    logic             write;
    logic [LTE_W-1:0] lte;
    fau_loc_t         loc;
    logic [1:0]       wordpair;
    logic [ROW_W-1:0] data;
  } alu_op_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // dut ports
  logic                                 sched_store_lookup_valid;
  fau_lookup_t                          sched_store_lookup;
  logic                                 store_sched_lookup_res_valid;
  fau_lookup_res_t                      store_sched_lookup_res;
  logic                                 sched_store_unpin_valid;
  fau_loc_t                             sched_store_unpin;
  logic                                 sched_store_snoop_valid;
  fau_lte_loc_t                         sched_store_snoop;
  logic                                 store_sched_snoop_done;
  logic                                 sched_store_release_valid;
  fau_lte_loc_t                         sched_store_release;
  logic                                 store_sched_release_done_valid;
  logic            [         LTE_W-1:0] store_sched_release_done_lte;
  logic                                 sched_store_fold_valid;
  fau_loc_t                             sched_store_fold;
  logic                                 store_sched_fold_done;
  logic                                 store_sched_filled_valid;
  logic            [         LTE_W-1:0] store_sched_filled_lte;
  logic            [     NUM_BANKS-1:0] store_sched_bank_hold;
  fau_alu_occ_t    [ALU_OCC_STAGES-1:0] alu_occ;
  logic                                 alu_store_rd_valid;
  fau_bank_addr_t                       alu_store_rd_addr;
  logic                                 store_alu_rd_gnt;
  logic            [         ROW_W-1:0] store_alu_rd_data;
  logic                                 alu_store_wr_valid;
  fau_bank_wr_t                         alu_store_wr;
  logic                                 alu_store_watch_valid;
  fau_loc_t                             alu_store_watch;
  fau_loc_t                             alu_store_watchq_loc;
  logic                                 store_alu_watched;
  logic                                 agent_store_fill_valid;
  fau_fill_beat_t                       agent_store_fill;
  logic                                 store_agent_fill_ready;
  logic                                 store_agent_wb_valid;
  fau_wb_t                              store_agent_wb;
  logic                                 agent_store_wb_ready;
  logic                                 store_agent_snp_valid;
  fau_line_beat_t                       store_agent_snp;
  logic                                 agent_store_snp_ready;
  logic                                 store_sync_loss_valid;
  fau_loc_t                             store_sync_loss;
  logic                                 sync_store_loss_ready;
  logic                                 sync_store_unwatch_valid;
  fau_loc_t                             sync_store_unwatch;

  fau_store u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .sched_store_lookup_valid      (sched_store_lookup_valid),
      .sched_store_lookup            (sched_store_lookup),
      .store_sched_lookup_res_valid  (store_sched_lookup_res_valid),
      .store_sched_lookup_res        (store_sched_lookup_res),
      .sched_store_unpin_valid       (sched_store_unpin_valid),
      .sched_store_unpin             (sched_store_unpin),
      .sched_store_snoop_valid       (sched_store_snoop_valid),
      .sched_store_snoop             (sched_store_snoop),
      .store_sched_snoop_done        (store_sched_snoop_done),
      .sched_store_release_valid     (sched_store_release_valid),
      .sched_store_release           (sched_store_release),
      .store_sched_release_done_valid(store_sched_release_done_valid),
      .store_sched_release_done_lte  (store_sched_release_done_lte),
      .sched_store_fold_valid        (sched_store_fold_valid),
      .sched_store_fold              (sched_store_fold),
      .store_sched_fold_done         (store_sched_fold_done),
      .store_sched_filled_valid      (store_sched_filled_valid),
      .store_sched_filled_lte        (store_sched_filled_lte),
      .store_sched_bank_hold         (store_sched_bank_hold),
      .alu_occ                       (alu_occ),
      .alu_store_rd_valid            (alu_store_rd_valid),
      .alu_store_rd_addr             (alu_store_rd_addr),
      .store_alu_rd_gnt              (store_alu_rd_gnt),
      .store_alu_rd_data             (store_alu_rd_data),
      .alu_store_wr_valid            (alu_store_wr_valid),
      .alu_store_wr                  (alu_store_wr),
      .alu_store_watch_valid         (alu_store_watch_valid),
      .alu_store_watch               (alu_store_watch),
      .alu_store_watchq_loc          (alu_store_watchq_loc),
      .store_alu_watched             (store_alu_watched),
      .agent_store_fill_valid        (agent_store_fill_valid),
      .agent_store_fill              (agent_store_fill),
      .store_agent_fill_ready        (store_agent_fill_ready),
      .store_agent_wb_valid          (store_agent_wb_valid),
      .store_agent_wb                (store_agent_wb),
      .agent_store_wb_ready          (agent_store_wb_ready),
      .store_agent_snp_valid         (store_agent_snp_valid),
      .store_agent_snp               (store_agent_snp),
      .agent_store_snp_ready         (agent_store_snp_ready),
      .store_sync_loss_valid         (store_sync_loss_valid),
      .store_sync_loss               (store_sync_loss),
      .sync_store_loss_ready         (sync_store_loss_ready),
      .sync_store_unwatch_valid      (sync_store_unwatch_valid),
      .sync_store_unwatch            (sync_store_unwatch)
  );

  // scoreboard
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;
  int unsigned last_progress = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int unsigned loc_index(fau_loc_t loc);
    return int'(loc.set) * NUM_WAYS + int'(loc.way);
  endfunction

  function automatic fau_loc_t loc_of(int unsigned index);
    fau_loc_t loc;
    loc.set = SET_W'(index / NUM_WAYS);
    loc.way = WAY_W'(index % NUM_WAYS);
    return loc;
  endfunction

  // reference model: home memory, resident lines and their state
  logic        [       511:0] home_mem         [logic      [LINE_W-1:0]];
  bit                         home_held        [logic      [LINE_W-1:0]];
  loc_state_t                 model            [NUM_LOCS];
  logic        [       511:0] model_data       [NUM_LOCS];
  loc_state_t                 snap             [    HIST]                [NUM_LOCS];
  bit          [NUM_LOCS-1:0] held_snap        [    HIST];
  entry_t                     entries          [ NUM_LTE];
  outbound_t                  wb_expect        [       $];
  bit                         loss_wait = 1'b0;
  fau_loc_t                   loss_wait_loc;
  outbound_t                  snp_expect       [       $];
  int unsigned                lookup_cycle     [       $];
  fau_lookup_e                lookup_kind      [       $];
  int unsigned                lookup_lte       [       $];
  logic        [       511:0] fill_data        [ NUM_LTE];

  function automatic logic [511:0] random_line();
    logic [511:0] data;
    for (int i = 0; i < 16; i++) data[i*32+:32] = $urandom;
    return data;
  endfunction

  function automatic logic [LINE_W-1:0] pick_line();
    int unsigned sets[4] = '{0, 1, 2, 9};
    logic [LINE_W-1:0] line;
    line = '0;
    line[SET_W-1:0] = SET_W'(sets[$urandom_range(0, 3)]);
    line[SET_W+:8] = 8'($urandom_range(0, 11));
    line[LINE_W-1] = 1'b1;
    return line;
  endfunction

  function automatic bit line_active(logic [LINE_W-1:0] line);
    for (int e = 0; e < NUM_LTE; e++) begin
      if (entries[e].state != E_FREE && entries[e].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int free_entry();
    int picks[$];
    for (int e = 0; e < RESERVED_LTE; e++) if (entries[e].state == E_FREE) picks.push_back(e);
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(0, picks.size()-1)];
  endfunction

  function automatic int random_entry(entry_state_e state, bit drained);
    int picks[$];
    for (int e = 0; e < NUM_LTE; e++) begin
      if (entries[e].state == state && (!drained || entries[e].ops == 0)) picks.push_back(e);
    end
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(0, picks.size()-1)];
  endfunction

  function automatic int entry_of_line(logic [LINE_W-1:0] line);
    for (int e = 0; e < NUM_LTE; e++) begin
      if (entries[e].state != E_FREE && entries[e].line == line) return e;
    end
    return -1;
  endfunction

  function automatic int resident_way(int unsigned hist, logic [LINE_W-1:0] line);
    for (int w = 0; w < NUM_WAYS; w++) begin
      int unsigned i;
      i = int'(fau_set_of(line)) * NUM_WAYS + w;
      if (snap[hist][i].valid && !snap[hist][i].evict && snap[hist][i].line == line) return w;
    end
    return -1;
  endfunction

  function automatic bit evicting_way(int unsigned hist, logic [LINE_W-1:0] line);
    for (int w = 0; w < NUM_WAYS; w++) begin
      int unsigned i;
      i = int'(fau_set_of(line)) * NUM_WAYS + w;
      if (snap[hist][i].valid && snap[hist][i].evict && snap[hist][i].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // alu pipeline model, stages r, d, x, w
  alu_op_t alu_r;
  alu_op_t alu_d;
  alu_op_t alu_x;
  alu_op_t alu_w;
  logic [ROW_W-1:0] alu_expect_d;

  // home snoop sequencer
  typedef enum int {
    S_IDLE,
    S_LOOKUP,
    S_RESULT,
    S_RETRY,
    S_DRAIN,
    S_READ
  } snoop_state_e;

  snoop_state_e                snoop_state;
  logic         [  LINE_W-1:0] snoop_line;
  int                          snoop_entry;
  int unsigned                 snoop_wait;

  // fill agent
  int                          fill_entry;
  int unsigned                 fill_delay;
  bit                          fill_beat;

  // stimulus controls
  bit                          fold_out;
  int                          fold_entry;
  int                          fold_queue        [      $];
  bit           [NUM_LOCS-1:0] model_partial;
  int unsigned                 merges = 0;
  int unsigned                 snoop_start = 0;
  int unsigned                 snoop_last = 0;
  int unsigned                 snoop_worst = 0;
  bit                          snoop_seen = 1'b1;
  bit                          directed_on;
  directed_t                   directed          [      $];
  int unsigned                 filled_sent       [NUM_LTE];
  bit                          stimulus_on;
  int                          hot_entry;
  int                          pair_entry        [      2];
  logic         [         1:0] pair_wordpair;
  int unsigned                 pair_turn;
  int unsigned                 pair_last;
  int unsigned                 pair_ops;
  logic         [         1:0] hot_wordpair;
  int unsigned                 hot_hold_seen;
  int unsigned                 installs;
  int unsigned                 resets = 0;
  int unsigned                 writebacks;
  int unsigned                 snoop_hits;
  int unsigned                 snoop_misses;
  fau_loc_t                    unpin_queue       [      $];

  task automatic clear_inputs();
    sched_store_lookup_valid  = 1'b0;
    sched_store_lookup        = '0;
    sched_store_unpin_valid   = 1'b0;
    sched_store_unpin         = '0;
    sched_store_snoop_valid   = 1'b0;
    sched_store_snoop         = '0;
    sched_store_release_valid = 1'b0;
    sched_store_release       = '0;
    sched_store_fold_valid    = 1'b0;
    sched_store_fold          = '0;
    alu_store_rd_valid        = 1'b0;
    alu_store_rd_addr         = '0;
    alu_store_wr_valid        = 1'b0;
    alu_store_wr              = '0;
    alu_store_watch_valid     = 1'b0;
    alu_store_watch           = '0;
    sync_store_unwatch_valid  = 1'b0;
    sync_store_unwatch        = '0;
  endtask

  // sample the cycle that ends at this edge
  task automatic sample ();
    int unsigned current;
    int unsigned decided;
    current = cycle % HIST;
    decided = (cycle + HIST - 1) % HIST;

    for (int s = 0; s < ALU_OCC_STAGES; s++) begin
      if (alu_occ[s].valid) held_snap[current][loc_index(alu_occ[s].loc)] = 1'b1;
    end

    // lookup results, checked against the state seen in the deciding cycle
    if (store_sched_lookup_res_valid) begin
      fau_lookup_res_t res;
      res = store_sched_lookup_res;
      check(lookup_cycle.size() != 0, "lookup result without lookup");
      if (lookup_cycle.size() != 0) begin
        int unsigned issued;
        fau_lookup_e kind;
        int unsigned lte;
        issued = lookup_cycle.pop_front();
        kind   = lookup_kind.pop_front();
        lte    = lookup_lte.pop_front();
        check(cycle == issued + 3, $sformatf("lookup result after %0d cycles", cycle - issued));
        check(res.kind == kind && res.lte == LTE_W'(lte), "lookup result order");
        lookup_result(res, lte, decided, current);
      end
    end

    // installs
    if (store_sched_filled_valid) begin
      int e;
      int unsigned i;
      e = int'(store_sched_filled_lte);
      check(entries[e].state == E_FILL, $sformatf(
            "fill of entry %0d in state %0d", e, entries[e].state));
      i = loc_index(entries[e].loc);
      foreach (wb_expect[k]) begin
        check(!(wb_expect[k].loc == i && !wb_expect[k].loss_seen && wb_expect[k].watched_all),
              "install decided victim read-out");
      end

      // lines that left this location before the install take no later watch or loss
      foreach (wb_expect[k]) if (wb_expect[k].loc == i) wb_expect[k].decided = 1'b1;
      foreach (snp_expect[k]) if (snp_expect[k].loc == i) snp_expect[k].decided = 1'b1;
      model[i].valid   = 1'b1;
      model[i].evict   = 1'b0;
      model[i].dirty   = 1'b0;
      model[i].watched = 1'b0;
      model[i].line    = entries[e].line;
      model_partial[i] = 1'b0;
      model_data[i]    = fill_data[e];
      snap[current][i] = model[i];
      entries[e].state = E_READY;
      filled_sent[e]   = 0;
      installs++;
      last_progress = cycle;
    end

    // releases take effect in their own cycle
    if (sched_store_release_valid) begin
      int unsigned i;
      outbound_t   ob;
      i = loc_index(sched_store_release.loc);
      ob = '{
          line: model[i].line,
          loc: i,
          data: model_data[i],
          dirty: model[i].dirty,
          loss_seen: 1'b0,
          watched_any: model[i].watched,
          watched_all: model[i].watched,
          decided: 1'b0,
          cycle: cycle
      };
      wb_expect.push_back(ob);
      model[i].evict = 1'b1;
      snap[current][i].evict = 1'b1;
    end

    // a loss is held until taken
    if (loss_wait) begin
      check(store_sync_loss_valid && store_sync_loss == loss_wait_loc, "loss withdrawn or changed");
    end
    loss_wait     = store_sync_loss_valid && !sync_store_loss_ready;
    loss_wait_loc = store_sync_loss;

    // losses come with read-outs of watched lines
    if (store_sync_loss_valid && sync_store_loss_ready) begin
      int unsigned i;
      bit found;
      i = loc_index(store_sync_loss);
      found = 1'b0;
      foreach (snp_expect[k]) begin
        if (!found && snp_expect[k].loc == i && !snp_expect[k].loss_seen && !snp_expect[k].decided &&
            snp_expect[k].watched_any) begin
          snp_expect[k].loss_seen = 1'b1;
          found = 1'b1;
        end
      end
      foreach (wb_expect[k]) begin
        if (!found && wb_expect[k].loc == i && !wb_expect[k].loss_seen && !wb_expect[k].decided &&
            wb_expect[k].watched_any) begin
          wb_expect[k].loss_seen = 1'b1;
          found = 1'b1;
        end
      end
      check(found, "loss without a departing watched line");
    end

    // write-backs
    if (store_agent_wb_valid && agent_store_wb_ready) begin
      check(wb_expect.size() != 0, "unexpected write-back");
      if (wb_expect.size() != 0) begin
        outbound_t ob;
        ob = wb_expect[0];
        check(store_agent_wb.line == ob.line, "write-back line");
        check(store_agent_wb.dirty == ob.dirty, "write-back dirty flag");
        check(store_agent_wb.data == ob.data[int'(store_agent_wb.beat)*BEAT_W+:BEAT_W],
              "write-back data");
        if (!store_agent_wb.beat) begin
          check(ob.loss_seen || !ob.watched_all, "write-back decided loss");
          if (model[ob.loc].evict && model[ob.loc].line == ob.line) begin
            model[ob.loc].valid   = 1'b0;
            model[ob.loc].evict   = 1'b0;
            model[ob.loc].dirty   = 1'b0;
            model[ob.loc].watched = 1'b0;
            model_partial[ob.loc] = 1'b0;
          end
        end else begin
          home_mem[ob.line]  = ob.data;
          home_held[ob.line] = 1'b0;
          void'(wb_expect.pop_front());
          writebacks++;
          last_progress = cycle;
        end
      end
    end

    // snoop read latency, request to first beat offered
    if (store_agent_snp_valid && !snoop_seen) begin
      snoop_seen = 1'b1;
      if (cycle - snoop_start > snoop_worst) snoop_worst = cycle - snoop_start;
    end
    if (sched_store_snoop_valid) begin
      snoop_start = cycle;
      snoop_seen  = 1'b0;
    end

    // snoop data
    if (store_agent_snp_valid && agent_store_snp_ready) begin
      check(snp_expect.size() != 0, "unexpected snoop data");
      if (snp_expect.size() != 0) begin
        outbound_t ob;
        ob = snp_expect[0];
        check(ob.loss_seen || !ob.watched_all, "snoop data decided loss");
        check(store_agent_snp.data == ob.data[int'(store_agent_snp.beat)*BEAT_W+:BEAT_W],
              "snoop data");
        if (store_agent_snp.beat) begin
          model[ob.loc].valid   = 1'b0;
          model[ob.loc].dirty   = 1'b0;
          model[ob.loc].watched = 1'b0;
          model_partial[ob.loc] = 1'b0;
          home_mem[ob.line]     = ob.data;
          home_held[ob.line]    = 1'b0;
          void'(snp_expect.pop_front());
          last_progress = cycle;
        end
      end
    end

    if (store_sched_fold_done) begin
      check(fold_out, "fold done without fold");
      fold_out = 1'b0;
      if (fold_entry >= 0) begin
        check(entries[fold_entry].state == E_FOLD, "fold done for an entry not folding");
        entries[fold_entry].state = E_READY;
        model_partial[loc_index(entries[fold_entry].loc)] = 1'b0;
      end
    end

    if (store_sched_snoop_done) begin
      check(snoop_state == S_READ, "snoop done without snoop");
      retire(snoop_entry);
      snoop_state = S_IDLE;
      snoop_hits++;
    end

    if (store_sched_release_done_valid) begin
      int e;
      e = int'(store_sched_release_done_lte);
      check(entries[e].state == E_RELEASE, "release done for an entry not releasing");
      retire(e);
      last_progress = cycle;
    end

    // alu reads return one cycle after the grant
    if (alu_d.valid && alu_d.read) begin
      check(store_alu_rd_data == alu_expect_d, $sformatf(
            "alu read data, set %0d way %0d pair %0d", alu_d.loc.set, alu_d.loc.way, alu_d.wordpair
            ));
    end

    // watched bit, read from flops
    check(store_alu_watched == snap[current][loc_index(alu_store_watchq_loc)].watched,
          "watched bit");

    // hot row stream, holds of a snoop of the same banks left out
    if (hot_entry >= 0 && snoop_state != S_IDLE) begin
      if (snoop_line[0] == entries[hot_entry].loc.set[0]) snoop_last = cycle;
    end
    if (hot_entry >= 0 && store_sched_bank_hold[{hot_wordpair, entries[hot_entry].loc.set[0]}]
        && cycle - snoop_last > 2) begin
      hot_hold_seen++;
    end

    // natural state changes
    if (sched_store_unpin_valid) model[loc_index(sched_store_unpin)].pinned = 1'b0;
    if (alu_store_wr_valid) begin
      int unsigned i;
      i = loc_index(alu_store_wr.loc);
      model[i].dirty = 1'b1;
      model_data[i][int'(alu_store_wr.addr.bank[2:1])*ROW_W+:ROW_W] = alu_store_wr.data;
    end
    if (sync_store_unwatch_valid) begin
      model[loc_index(sync_store_unwatch)].watched = 1'b0;
      foreach (wb_expect[k])
      if (wb_expect[k].loc == loc_index(sync_store_unwatch) && !wb_expect[k].decided)
        wb_expect[k].watched_all = 1'b0;
      foreach (snp_expect[k])
      if (snp_expect[k].loc == loc_index(sync_store_unwatch) && !snp_expect[k].decided)
        snp_expect[k].watched_all = 1'b0;
    end
    if (alu_store_watch_valid) begin
      model[loc_index(alu_store_watch)].watched = 1'b1;
      foreach (wb_expect[k])
      if (wb_expect[k].loc == loc_index(alu_store_watch) && !wb_expect[k].decided)
        wb_expect[k].watched_any = 1'b1;
      foreach (snp_expect[k])
      if (snp_expect[k].loc == loc_index(alu_store_watch) && !snp_expect[k].decided)
        snp_expect[k].watched_any = 1'b1;
    end

    if (store_agent_fill_ready && agent_store_fill_valid) begin
      if (agent_store_fill.beat) begin
        home_held[entries[fill_entry].line] = 1'b1;
        fill_entry = -1;
      end
      fill_beat = !fill_beat;
    end

    alu_advance();

    snap[(cycle+1)%HIST] = model;
    held_snap[(cycle+1)%HIST] = '0;
  endtask

  task automatic lookup_result(fau_lookup_res_t res, int unsigned lte, int unsigned decided,
                               int unsigned current);
    logic        [  LINE_W-1:0] line;
    int                         way;
    int unsigned                set;
    bit          [NUM_WAYS-1:0] cand;
    bit          [NUM_WAYS-1:0] free;
    bit          [NUM_WAYS-1:0] pref;
    line = (res.kind == LK_SNOOP) ? snoop_line : entries[lte].line;
    set  = int'(fau_set_of(line));
    way  = resident_way(decided, line);
    for (int w = 0; w < NUM_WAYS; w++) begin
      loc_state_t st;
      st = snap[decided][set*NUM_WAYS+w];
      cand[w] = !st.pinned && !st.evict && !held_snap[decided][set*NUM_WAYS+w];
      free[w] = cand[w] && !st.valid;
      pref[w] = cand[w] && !st.watched && !model_partial[set*NUM_WAYS+w];
    end

    check(res.hit == (way >= 0), $sformatf("lookup hit %0d for line %h", res.hit, line));
    if (res.hit && way >= 0) check(res.way == WAY_W'(way), "lookup hit way");

    if (res.kind == LK_SNOOP) begin
      check(res.evicting == (way < 0 && evicting_way(decided, line)), "snoop evicting flag");
      check(!res.merged && !res.no_way, "snoop result flags");
      if (res.hit) begin
        int unsigned i;
        i = set * NUM_WAYS + int'(res.way);
        model[i].pinned = 1'b1;
        snap[current][i].pinned = 1'b1;
        snoop_entry = entry_of_line(line);
        if (snoop_entry < 0) snoop_entry = RESERVED_LTE;
        entries[snoop_entry].state = E_SNOOPED;
        entries[snoop_entry].line = line;
        entries[snoop_entry].loc = loc_of(i);
        snoop_state = S_DRAIN;
      end else if (res.evicting) begin
        snoop_state = S_RETRY;
        snoop_wait  = $urandom_range(1, 6);
      end else begin
        snoop_state = S_IDLE;
        snoop_misses++;
      end
      return;
    end

    check(!res.evicting && (res.hit || (!res.merged && !res.partial)), "activate result flags");
    check(!res.merged || res.kind == LK_MERGE, "merged activation");
    if (res.merged) begin
      int unsigned i;
      i = set * NUM_WAYS + int'(res.way);
      check(!snap[decided][i].watched, "merge into a watched line");
      if (entries[lte].size == SZ_W) begin
        model_data[i][int'(entries[lte].offset[5:2])*32+:32] += entries[lte].addend[31:0];
      end else begin
        model_data[i][int'(entries[lte].offset[5:3])*64+:64] += entries[lte].addend;
      end
      model_partial[i]   = 1'b1;
      model[i].dirty     = 1'b1;
      entries[lte].state = E_FREE;
      merges++;
      return;
    end
    if (res.hit) begin
      int unsigned i;
      i = set * NUM_WAYS + int'(res.way);
      model[i].pinned = 1'b1;
      snap[current][i].pinned = 1'b1;
      entries[lte].loc = loc_of(i);
      check(!res.partial || model_partial[i], "partial flag without a merge");
      // the first op of a line with a partial waits for a fold
      if (res.partial) begin
        entries[lte].state = E_FOLD;
        fold_queue.push_back(lte);
      end else begin
        entries[lte].state = E_READY;
      end
      return;
    end

    check(res.no_way == (cand == '0), "no_way flag");
    if (res.no_way) begin
      entries[lte].state = E_FREE;
      return;
    end

    begin
      int unsigned i;
      loc_state_t  st;
      i  = set * NUM_WAYS + int'(res.way);
      st = snap[decided][i];
      check(cand[res.way], "victim pinned, evicting or held by the alu");
      if (free != '0) check(free[res.way], "victim valid while an invalid way was free");
      else if (pref != '0) check(!st.watched, "victim watched while an unwatched way was free");
      if (st.valid) begin
        outbound_t   ob;
        int unsigned at;
        ob = '{
            line: st.line,
            loc: i,
            data: model_data[i],
            dirty: model[i].dirty,
            loss_seen: 1'b0,
            watched_any: model[i].watched,
            watched_all: model[i].watched,
            decided: 1'b0,
            cycle: cycle - 1
        };
        // a release in the deciding cycle queues behind the victim
        at = wb_expect.size();
        while (at > 0 && wb_expect[at-1].cycle == cycle - 1) at--;
        wb_expect.insert(at, ob);
        model[i].evict = 1'b1;
        snap[current][i].evict = 1'b1;
      end
      model[i].pinned = 1'b1;
      snap[current][i].pinned = 1'b1;
      entries[lte].state = E_FILL;
      entries[lte].loc = loc_of(i);
    end
  endtask

  function automatic void retire(int e);
    unpin_queue.push_back(entries[e].loc);
    entries[e].state = E_FREE;
  endfunction

  // alu stages move on unless a read in r is refused
  function automatic void alu_advance();
    bit r_moves;
    r_moves = alu_r.valid && (!alu_r.read || store_alu_rd_gnt);
    if (alu_w.valid) entries[alu_w.lte].ops--;
    alu_w = alu_x;
    alu_x = alu_d;
    alu_d = '0;
    if (r_moves) begin
      alu_d = alu_r;
      if (alu_r.read) begin
        alu_expect_d = model_data[loc_index(alu_r.loc)][int'(alu_r.wordpair)*ROW_W+:ROW_W];
      end
      alu_r = '0;
    end
  endfunction

  task automatic drive();
    clear_inputs();

    // alu issue into stage r
    if (!alu_r.valid && stimulus_on) begin
      int e;
      alu_op_t op;
      if (pair_entry[0] >= 0) begin
        // read-modify-write ops on two rows of one bank, every other cycle
        e = pair_entry[pair_turn%2];
        if (cycle - pair_last < 2 || entries[e].state != E_READY) e = -1;
        op.wordpair = pair_wordpair;
        op.read = 1'b1;
        op.write = 1'b1;
      end else if (hot_entry >= 0) begin
        e = (entries[hot_entry].state == E_READY) ? hot_entry : -1;
        op.wordpair = hot_wordpair;
        op.read = 1'b0;
        op.write = 1'b1;
      end else begin
        e = random_entry(E_READY, 1'b0);
        op.wordpair = 2'($urandom_range(0, 3));
        op.write = ($urandom_range(0, 1) == 0);
        op.read = !op.write;
      end
      if (e >= 0 && ($urandom_range(0, 3) != 0 || hot_entry >= 0 || pair_entry[0] >= 0)) begin
        op.valid = 1'b1;
        op.lte   = LTE_W'(e);
        op.loc   = entries[e].loc;
        op.data  = {$urandom, $urandom, $urandom, $urandom};
        if (!store_sched_bank_hold[fau_bank_of(op.loc, op.wordpair).bank]) begin
          alu_r = op;
          entries[e].ops++;
          if (pair_entry[0] >= 0) begin
            pair_turn++;
            pair_last = cycle;
            pair_ops++;
          end
        end
      end
    end
    alu_store_rd_valid = alu_r.valid && alu_r.read;
    alu_store_rd_addr = fau_bank_of(alu_r.loc, alu_r.wordpair);
    alu_store_wr_valid = alu_w.valid && alu_w.write;
    alu_store_wr.addr = fau_bank_of(alu_w.loc, alu_w.wordpair);
    alu_store_wr.loc = alu_w.loc;
    alu_store_wr.data = alu_w.data;
    alu_occ[0] = '{valid: alu_r.valid, lte: LTE_W'(alu_r.lte), loc: alu_r.loc};
    alu_occ[1] = '{valid: alu_d.valid, lte: LTE_W'(alu_d.lte), loc: alu_d.loc};
    alu_occ[2] = '{valid: alu_x.valid, lte: LTE_W'(alu_x.lte), loc: alu_x.loc};
    alu_occ[3] = '{valid: alu_w.valid, lte: LTE_W'(alu_w.lte), loc: alu_w.loc};
    alu_store_watchq_loc = loc_of($urandom_range(0, NUM_LOCS - 1));

    // watch and unwatch resident lines
    if (stimulus_on && $urandom_range(0, 15) == 0) begin
      int e;
      e = random_entry(E_READY, 1'b0);
      if (e >= 0) begin
        alu_store_watch_valid = 1'b1;
        alu_store_watch = entries[e].loc;
      end
    end
    if ($urandom_range(0, 15) == 0) begin
      sync_store_unwatch_valid = 1'b1;
      sync_store_unwatch = loc_of(int'(fau_set_of(pick_line())) * NUM_WAYS + $urandom_range(0, 7));
    end

    // entry retirement
    if (unpin_queue.size() != 0) begin
      sched_store_unpin_valid = 1'b1;
      sched_store_unpin = unpin_queue.pop_front();
    end else if ($urandom_range(0, 5) == 0 || !stimulus_on) begin
      int e;
      e = random_entry(E_READY, 1'b1);
      // an entry whose line a snoop has looked up stays until the snoop ends
      if (e >= 0 && !kept_ready(
              e
          ) && !(snoop_state != S_IDLE && snoop_line == entries[e].line)) begin
        if ($urandom_range(0, 2) == 0 && stimulus_on) begin
          entries[e].state = E_RELEASE;
          sched_store_release_valid = 1'b1;
          sched_store_release = '{lte: LTE_W'(e), loc: entries[e].loc};
        end else begin
          retire(e);
          sched_store_unpin_valid = 1'b1;
          sched_store_unpin = unpin_queue.pop_front();
        end
      end
    end

    // home snoops and the snoop sequencer
    case (snoop_state)
      S_IDLE: begin
        if ((stimulus_on && $urandom_range(
                0, 19
            ) == 0) || (!stimulus_on && !directed_on && resident_lines() != 0)) begin
          logic [LINE_W-1:0] line;
          int e;
          line = pick_line();
          // at the end every resident line leaves through a snoop, partials included
          if (!stimulus_on) begin
            for (int i = 0; i < NUM_LOCS; i++) begin
              if (model[i].valid && !model[i].evict) line = model[i].line;
            end
          end
          e = entry_of_line(line);
          if (home_held.exists(
                  line
              ) && home_held[line] && (e < 0 || entries[e].state == E_READY ||
                                       entries[e].state == E_RELEASE) && !(e >= 0 && kept_ready(
                  e
              ))) begin
            snoop_line  = line;
            snoop_state = S_LOOKUP;
          end
        end
      end
      S_RETRY: begin
        if (snoop_wait != 0) snoop_wait--;
        else snoop_state = S_LOOKUP;
      end
      S_DRAIN: begin
        if (entries[snoop_entry].ops == 0) begin
          int unsigned i;
          outbound_t   ob;
          i = loc_index(entries[snoop_entry].loc);
          ob = '{
              line: snoop_line,
              loc: i,
              data: model_data[i],
              dirty: model[i].dirty,
              loss_seen: 1'b0,
              watched_any: model[i].watched,
              watched_all: model[i].watched,
              decided: 1'b0,
              cycle: cycle
          };
          snp_expect.push_back(ob);
          sched_store_snoop_valid = 1'b1;
          sched_store_snoop = '{lte: LTE_W'(snoop_entry), loc: entries[snoop_entry].loc};
          snoop_state = S_READ;
        end
      end
      default: ;
    endcase

    // one lookup per cycle, snoops first
    if (snoop_state == S_LOOKUP) begin
      sched_store_lookup_valid = 1'b1;
      sched_store_lookup.kind  = LK_SNOOP;
      sched_store_lookup.lte   = LTE_W'(RESERVED_LTE);
      sched_store_lookup.line  = snoop_line;
      lookup_cycle.push_back(cycle);
      lookup_kind.push_back(LK_SNOOP);
      lookup_lte.push_back(RESERVED_LTE);
      snoop_state = S_RESULT;
    end else if (directed_on) begin
      int e;
      e = free_entry();
      if (directed.size() != 0 && e >= 0 && !line_active(directed[0].line)) begin
        directed_t d;
        d = directed.pop_front();
        entries[e] = '{
            state: E_LOOKUP,
            line: d.line,
            loc: '0,
            ops: 0,
            size: d.size,
            offset: d.offset,
            addend: d.addend
        };
        sched_store_lookup_valid = 1'b1;
        sched_store_lookup.kind = d.kind;
        sched_store_lookup.lte = LTE_W'(e);
        sched_store_lookup.line = d.line;
        sched_store_lookup.size = d.size;
        sched_store_lookup.offset = d.offset;
        sched_store_lookup.addend = d.addend;
        lookup_cycle.push_back(cycle);
        lookup_kind.push_back(d.kind);
        lookup_lte.push_back(e);
      end
    end else if (stimulus_on && ($urandom_range(0, 2) == 0 || merge_phase())) begin
      logic [LINE_W-1:0] line;
      int e;
      line = pick_line();
      if (merge_phase()) begin
        int unsigned i;
        i = int'(fau_set_of(line)) * NUM_WAYS + $urandom_range(0, NUM_WAYS - 1);
        line = model[i].line;
        if (!model[i].valid || model[i].evict) line = '0;
      end
      e = free_entry();
      if (e >= 0 && line != '0 && !line_active(
              line
          ) && !(snoop_state != S_IDLE && snoop_line == line)) begin
        entries[e] = '{
            state: E_LOOKUP,
            line: line,
            loc: '0,
            ops: 0,
            size: SZ_D,
            offset: '0,
            addend: '0
        };
        sched_store_lookup_valid = 1'b1;
        sched_store_lookup.kind = ($urandom_range(0, 1) == 0 || merge_phase()) ? LK_MERGE :
            LK_ACTIVATE;
        sched_store_lookup.lte = LTE_W'(e);
        sched_store_lookup.line = line;
        entries[e].size = ($urandom_range(0, 1) == 0) ? SZ_W : SZ_D;
        entries[e].offset = 6'($urandom_range(0, 15) * 4);
        if (entries[e].size == SZ_D) entries[e].offset[2] = 1'b0;
        entries[e].addend = {$urandom, $urandom};
        sched_store_lookup.size = entries[e].size;
        sched_store_lookup.offset = entries[e].offset;
        sched_store_lookup.addend = entries[e].addend;
        lookup_cycle.push_back(cycle);
        lookup_kind.push_back(sched_store_lookup.kind);
        lookup_lte.push_back(e);
      end
    end

    // fill agent, one line at a time, only for lines the home holds back no more
    agent_store_fill_valid = 1'b0;
    if (fill_entry < 0) begin
      int e;
      e = random_entry(E_FILL, 1'b0);
      if (e >= 0 && !(home_held.exists(
              entries[e].line
          ) && home_held[entries[e].line]) && !fill_pending(
              e
          )) begin
        fill_entry = e;
        filled_sent[e] = 1;
        fill_delay = $urandom_range(0, 20);
        if (!home_mem.exists(entries[e].line)) home_mem[entries[e].line] = random_line();
        fill_data[e] = home_mem[entries[e].line];
        fill_beat = 1'b0;
      end
    end else if (fill_delay != 0) begin
      fill_delay--;
    end else begin
      agent_store_fill_valid    = 1'b1;
      agent_store_fill.lte      = LTE_W'(fill_entry);
      agent_store_fill.loc      = entries[fill_entry].loc;
      agent_store_fill.line_tag = fau_tag_of(entries[fill_entry].line);
      agent_store_fill.beat     = fill_beat;
      agent_store_fill.data     = fill_data[fill_entry][int'(fill_beat)*BEAT_W+:BEAT_W];
    end

    // back-pressure on the outbound channels
    // the home stalls its write-back channel now and then
    agent_store_wb_ready  = ($urandom_range(0, 3) != 0) && (cycle % 2000 >= 300);
    agent_store_snp_ready = ($urandom_range(0, 2) != 0);
    sync_store_loss_ready = ($urandom_range(0, 3) != 0);

    // one fold at a time, for waiting entries or for any location
    if (!fold_out && fold_queue.size() != 0) begin
      fold_entry = fold_queue.pop_front();
      fold_out = 1'b1;
      sched_store_fold_valid = 1'b1;
      sched_store_fold = entries[fold_entry].loc;
    end else if (!fold_out && $urandom_range(0, 63) == 0) begin
      fold_entry = -1;
      fold_out = 1'b1;
      sched_store_fold_valid = 1'b1;
      sched_store_fold = loc_of($urandom_range(0, NUM_LOCS - 1));
    end
  endtask

  // entries of the hot row and the row pair stay ready
  function automatic bit kept_ready(int e);
    return e == hot_entry || e == pair_entry[0] || e == pair_entry[1];
  endfunction

  // two ready entries whose rows share a bank
  function automatic void pick_pair();
    for (int a = 0; a < NUM_LTE; a++) begin
      for (int b = a + 1; b < NUM_LTE; b++) begin
        if (pair_entry[0] < 0 && entries[a].state == E_READY && entries[b].state == E_READY
            && entries[a].loc.set[0] == entries[b].loc.set[0] && entries[a].loc != entries[b].loc
            && !(snoop_state != S_IDLE && (snoop_line == entries[a].line
                                           || snoop_line == entries[b].line))) begin
          pair_entry[0] = a;
          pair_entry[1] = b;
        end
      end
    end
  endfunction

  // a stretch of merges only fills every partial slot
  function automatic bit merge_phase();
    return cycle >= MERGE_START && cycle < MERGE_START + MERGE_CYCLES;
  endfunction

  function automatic int resident_lines();
    int count;
    count = 0;
    for (int i = 0; i < NUM_LOCS; i++) count += int'(model[i].valid);
    return count;
  endfunction

  function automatic bit work_waiting();
    return wb_expect.size() != 0 || snp_expect.size() != 0 || random_entry(E_FILL, 1'b0) >= 0 ||
        random_entry(E_FOLD, 1'b0) >= 0;
  endfunction

  // a line already handed to the landing buffer is not sent twice
  function automatic bit fill_pending(int e);
    return filled_sent[e] != 0;
  endfunction


  function automatic logic [LINE_W-1:0] directed_line(int k);
    logic [LINE_W-1:0] line;
    line = '0;
    line[SET_W-1:0] = SET_W'(16 + k);
    line[SET_W+:8] = 8'(8'h5a + (16 + k) / NUM_SETS);
    return line;
  endfunction

  // run until the directed lookups and everything they started are done
  task automatic run_directed();
    int unsigned start;
    start = cycle;
    while (cycle - start < STALL_LIMIT) begin
      @(posedge clk);
      sample ();
      cycle++;
      if (directed.size() == 0 && !work_waiting() && lookup_cycle.size() == 0 && !fold_out
          && unpin_queue.size() == 0 && random_entry(
              E_READY, 1'b0
          ) < 0) begin
        break;
      end
      #0.5 drive();
    end
    check(cycle - start < STALL_LIMIT, "directed sequence finished");
  endtask

  // a reset drops every line without a write-back, and the home takes them back
  task automatic reset_model();
    for (int e = 0; e < NUM_LTE; e++) begin
      entries[e] = '{
          state: E_FREE,
          line: '0,
          loc: '0,
          ops: 0,
          size: SZ_D,
          offset: '0,
          addend: '0
      };
      filled_sent[e] = 0;
    end
    for (int i = 0; i < NUM_LOCS; i++) begin
      model[i] = '{
          valid: 1'b0,
          pinned: 1'b0,
          evict: 1'b0,
          watched: 1'b0,
          dirty: 1'b0,
          line: '0
      };
      model_data[i] = '0;
    end
    for (int h = 0; h < HIST; h++) begin
      snap[h] = model;
      held_snap[h] = '0;
    end
    alu_r = '0;
    alu_d = '0;
    alu_x = '0;
    alu_w = '0;
    snoop_state = S_IDLE;
    snoop_entry = -1;
    fill_entry = -1;
    fill_beat = 1'b0;
    hot_entry = -1;
    loss_wait = 1'b0;
    pair_entry = '{-1, -1};
    pair_turn = 0;
    pair_last = 0;
    hot_wordpair = '0;
    wb_expect.delete();
    snp_expect.delete();
    lookup_cycle.delete();
    lookup_kind.delete();
    lookup_lte.delete();
    unpin_queue.delete();
    home_held.delete();
    fold_out   = 1'b0;
    fold_entry = -1;
    fold_queue.delete();
    model_partial = '0;
  endtask

  initial begin
    int unsigned limit;
    clear_inputs();
    agent_store_fill_valid = 1'b0;
    agent_store_fill       = '0;
    agent_store_wb_ready   = 1'b0;
    agent_store_snp_ready  = 1'b0;
    sync_store_loss_ready  = 1'b0;
    alu_occ                = '0;
    alu_store_watchq_loc   = '0;
    reset_model();
    hot_hold_seen = 0;
    pair_ops      = 0;
    stimulus_on   = 1'b1;

    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // directed: ten lines, in ten sets at full size, then merges into all of
    // them so that every partial slot fills and the oldest is folded while
    // merges to its own line keep arriving
    stimulus_on = 1'b0;
    directed_on = 1'b1;
    for (int k = 0; k < 10; k++) begin
      directed.push_back('{kind: LK_ACTIVATE, line: directed_line(k), size: SZ_D, offset: '0,
                         addend: '0});
    end
    run_directed();
    for (int k = 0; k < 10; k++) begin
      directed.push_back('{kind: LK_MERGE, line: directed_line(k), size: SZ_W, offset: 6'd4,
                         addend: 64'(k + 1)});
    end
    for (int k = 0; k < 12; k++) begin
      directed.push_back('{kind: LK_MERGE, line: directed_line(0),
                         size: (k % 3 == 0) ? SZ_D : SZ_W, offset: 6'(8 * (k % 4)),
                         addend: {$urandom, $urandom}});
    end
    run_directed();
    check(merges >= 8, $sformatf("directed merges %0d", merges));
    directed_on = 1'b0;
    stimulus_on = 1'b1;

    limit = RUN_CYCLES + DRAIN_CYCLES;
    while (cycle < limit) begin
      @(posedge clk);
      sample ();
      cycle++;
      if (cycle == RUN_CYCLES) stimulus_on = 1'b0;

      // reset in mid-traffic, then stimulus from the first cycle after it
      if (cycle == MID_RESET) begin
        #0.5 rst_n = 1'b0;
        clear_inputs();
        agent_store_fill_valid = 1'b0;
        alu_occ = '0;
        repeat (3) @(posedge clk);
        reset_model();
        resets++;
        last_progress = cycle;
        #0.5 rst_n = 1'b1;
      end
      if (cycle >= HOT_START && cycle < HOT_START + HOT_CYCLES && hot_entry < 0) begin
        hot_entry = random_entry(E_READY, 1'b0);
        if (hot_entry >= 0) hot_wordpair = 2'($urandom_range(0, 3));
      end
      if (cycle == HOT_START + HOT_CYCLES) hot_entry = -1;
      if (cycle >= PAIR_START && cycle < PAIR_START + PAIR_CYCLES && pair_entry[0] < 0) begin
        pick_pair();
        pair_wordpair = 2'($urandom_range(0, 3));
      end
      if (cycle == PAIR_START + PAIR_CYCLES) pair_entry = '{-1, -1};
      if (cycle - last_progress > STALL_LIMIT && work_waiting()) begin
        check(1'b0, $sformatf(
              "no progress, deadlock: %0d write-backs, %0d snoops, fill entry %0d",
              wb_expect.size(),
              snp_expect.size(),
              fill_entry
              ));
        break;
      end
      if (!stimulus_on && !work_waiting() && random_entry(
              E_READY, 1'b0
          ) < 0 && snoop_state == S_IDLE && lookup_cycle.size() == 0 && !fold_out && resident_lines(
              ) == 0 && !alu_r.valid && !alu_d.valid && !alu_x.valid && !alu_w.valid) begin
        break;
      end
      #0.5 drive();
    end

    check(!stimulus_on, "stimulus phase ended");
    check(wb_expect.size() == 0 && snp_expect.size() == 0, "outbound lines left at the end");
    check(resident_lines() == 0, "resident lines left at the end");
    check(installs > 100, $sformatf("installs %0d", installs));
    check(writebacks > 50, $sformatf("write-backs %0d", writebacks));
    check(snoop_hits > 5, $sformatf("snoop hits %0d", snoop_hits));
    check(resets == 1, "reset in mid-traffic");
    check(merges > 50, $sformatf("merges %0d", merges));
    // the store share of the snoop budget
    check(snoop_worst <= SNOOP_READ_LIMIT, $sformatf("slowest snoop read %0d cycles", snoop_worst));
    check(hot_hold_seen > 0, $sformatf("bank holds under the hot row %0d", hot_hold_seen));
    check(pair_ops > 200, $sformatf("read-modify-write ops on the row pair %0d", pair_ops));
    $display("installs %0d, write-backs %0d, merges %0d, snoop hits %0d, snoop misses %0d",
             installs, writebacks, merges, snoop_hits, snoop_misses);
    $display("hot-row bank holds %0d, slowest snoop read %0d cycles", hot_hold_seen, snoop_worst);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "store unit test failed");
    $finish;
  end

endmodule
