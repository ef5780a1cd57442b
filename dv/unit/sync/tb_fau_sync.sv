module tb_fau_sync;
  import fau_pkg::*;

  localparam int unsigned NUM_LOCS = 6;
  localparam int unsigned NUM_WORDS = 8;
  localparam int unsigned ALU_LATENCY = 4;
  localparam int unsigned THROTTLE_LAG = 5;
  localparam int unsigned WAKE_LIMIT = 4000;
  localparam int unsigned LOSS_LIMIT = 1500;
  localparam int unsigned TIMEOUT_SLACK = 512;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // stimulus sizes, smaller in the reduced build
  localparam int unsigned BAR_IDS = (NUM_BARRIERS < 6) ? NUM_BARRIERS : 6;
  localparam int unsigned PARK_LIMIT = NUM_WAITERS - ((NUM_WAITERS / 4 < 8) ? NUM_WAITERS / 4 : 8);
  localparam int unsigned ARRIVAL_LIMIT = NUM_WAITERS - ((NUM_WAITERS / 2 < 16) ? NUM_WAITERS / 2 : 16);
  localparam int unsigned SWEEP_WAITERS = NUM_WAITERS * 25 / 32;

  logic                      clk;
  logic                      rst_n = 1'b0;

  logic                      ingress_sync_bar_valid;
  fau_bar_req_t              ingress_sync_bar;
  logic                      sync_ingress_bar_ready;
  logic                      alu_sync_evt_valid;
  fau_sync_evt_t             alu_sync_evt;
  logic                      store_sync_loss_valid;
  fau_loc_t                  store_sync_loss;
  logic                      sync_store_loss_ready;
  logic                      regs_sync_bar_reset_valid;
  logic          [BAR_W-1:0] regs_sync_bar_reset_id;
  logic                      sync_sched_recheck_valid;
  fau_issue_t                sync_sched_recheck;
  logic                      sched_sync_recheck_ready;
  logic                      sync_sched_throttle;
  logic                      sync_egress_rsp_valid;
  fau_rsp_t                  sync_egress_rsp;
  logic                      egress_sync_rsp_ready;
  logic                      sync_store_unwatch_valid;
  fau_loc_t                  sync_store_unwatch;
  logic                      sync_regs_log_valid;
  fau_log_t                  sync_regs_log;

  fau_sync dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ingress_sync_bar_valid   (ingress_sync_bar_valid),
      .ingress_sync_bar         (ingress_sync_bar),
      .sync_ingress_bar_ready   (sync_ingress_bar_ready),
      .alu_sync_evt_valid       (alu_sync_evt_valid),
      .alu_sync_evt             (alu_sync_evt),
      .store_sync_loss_valid    (store_sync_loss_valid),
      .store_sync_loss          (store_sync_loss),
      .sync_store_loss_ready    (sync_store_loss_ready),
      .regs_sync_bar_reset_valid(regs_sync_bar_reset_valid),
      .regs_sync_bar_reset_id   (regs_sync_bar_reset_id),
      .sync_sched_recheck_valid (sync_sched_recheck_valid),
      .sync_sched_recheck       (sync_sched_recheck),
      .sched_sync_recheck_ready (sched_sync_recheck_ready),
      .sync_sched_throttle      (sync_sched_throttle),
      .sync_egress_rsp_valid    (sync_egress_rsp_valid),
      .sync_egress_rsp          (sync_egress_rsp),
      .egress_sync_rsp_ready    (egress_sync_rsp_ready),
      .sync_store_unwatch_valid (sync_store_unwatch_valid),
      .sync_store_unwatch       (sync_store_unwatch),
      .sync_regs_log_valid      (sync_regs_log_valid),
      .sync_regs_log            (sync_regs_log)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // waiter model
  class waiter_c;
    int               loc;
    logic      [ 5:0] offset;
    fau_size_e        size;
    logic      [63:0] cmp;
    int               timeout;
    longint           park_time;
    bit               lost;
    longint           lost_time;
    longint           differ_since;
    logic      [63:0] seen         [$];
  endclass

  // barrier arrival model
  typedef struct {
    fau_status_e status;
    logic [15:0] gen;
  } bar_expect_t;

  typedef struct {
    int gen;
    int count;
    int parked[$];
  } bar_model_t;

  typedef struct {
    longint     exit_time;
    fau_issue_t issue;
  } alu_op_t;

  waiter_c             waiters             [int];
  bar_expect_t         bar_expect          [int];
  int                  bar_pending         [int];
  bit                  err_logged          [int];
  bar_model_t          bars                [NUM_BARRIERS];
  fau_loc_t            locs                [    NUM_LOCS];
  logic         [63:0] mem                 [    NUM_LOCS] [NUM_WORDS];
  alu_op_t             alu_pipe            [           $];
  bit                  throttle_hist       [           $];

  longint              now = 0;
  bit                  bar_accepted = 1'b0;
  longint              last_full_time = -1;
  int                  next_id = 1;
  int                  outstanding = 0;
  int                  passed = 0;
  int                  failed = 0;

  // stimulus knobs, set per phase
  int                  park_pct;
  int                  write_pct;
  int                  write_change_pct;
  int                  loss_pct;
  int                  bar_pct;
  int                  bar_reset_pct;
  int                  bar_ids;
  int                  bar_max_count;
  int                  rsp_ready_pct;
  int                  recheck_ready_pct;
  int                  timeout_max;
  bit                  allow_full;
  int                  hold_recheck;
  int                  loss_flood;

  // one cycle of forced stimulus, consumed by the driver
  bit                  force_bar;
  fau_bar_req_t        force_bar_req;
  bit                  force_reset;
  int                  force_reset_id;
  int                  force_park_loc;
  int                  force_park_timeout;
  int                  force_park_id;
  int                  force_write_loc;
  int                  force_write_word;
  logic         [63:0] force_write_value;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL @%0d: %s", now, what);
    end
  endfunction

  function automatic logic [63:0] read_word(int loc, logic [5:0] offset, fau_size_e size);
    logic [63:0] word;
    word = mem[loc][offset[5:3]];
    if (size == SZ_W) return offset[2] ? {32'b0, word[63:32]} : {32'b0, word[31:0]};
    return word;
  endfunction

  function automatic int loc_index(fau_loc_t loc);
    for (int i = 0; i < NUM_LOCS; i++) if (locs[i] == loc) return i;
    return -1;
  endfunction

  function automatic bit throttled_lately();
    foreach (throttle_hist[i]) if (throttle_hist[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit loc_in_alu(int loc);
    foreach (alu_pipe[i]) if (alu_pipe[i].issue.loc == locs[loc]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void refresh_differ(int loc);
    foreach (waiters[id]) begin
      waiter_c w = waiters[id];
      if (w.loc != loc) continue;
      if (read_word(loc, w.offset, w.size) != w.cmp) begin
        if (w.differ_since < 0) w.differ_since = now;
      end else begin
        w.differ_since = -1;
      end
    end
  endfunction

  // responses
  function automatic void take_response(fau_rsp_t rsp);
    int id = {16'b0, rsp.rid, rsp.tag};
    outstanding--;
    if (waiters.exists(id)) begin
      waiter_c w = waiters[id];
      bit      ok = 1'b0;
      case (rsp.status)
        ST_OK: begin
          foreach (w.seen[i]) if (rsp.data == {64'b0, w.seen[i]}) ok = 1'b1;
          check(ok, $sformatf("waiter %0d OK data %h not a changed value", id, rsp.data));
        end
        ST_RECHECK:
        check(w.lost && rsp.data == '0, $sformatf("waiter %0d RECHECK without loss", id));
        ST_TIMEOUT:
        check(w.timeout != 0 && now >= w.park_time + w.timeout && rsp.data == '0, $sformatf(
              "waiter %0d TIMEOUT early (t=%0d parked %0d)", id, w.timeout, w.park_time));
        ST_RETRY:
        check(last_full_time >= w.park_time && rsp.data == '0, $sformatf(
              "waiter %0d RETRY without full table", id));
        default: check(1'b0, $sformatf("waiter %0d status %0d", id, rsp.status));
      endcase
      waiters.delete(id);
    end else if (bar_expect.exists(id)) begin
      if (bar_expect[id].status == ST_ERR_BARRIER) begin
        check(err_logged.exists(id), $sformatf("arrival %0d ERR_BARRIER not logged", id));
        err_logged.delete(id);
      end
      check(rsp.status == bar_expect[id].status && rsp.data == {112'b0, bar_expect[id].gen},
            $sformatf(
            "arrival %0d got %0d/%0h, expected %0d/%0h",
            id,
            rsp.status,
            rsp.data,
            bar_expect[id].status,
            bar_expect[id].gen
            ));
      bar_expect.delete(id);
    end else if (bar_pending.exists(id)) begin
      check(1'b0, $sformatf("arrival %0d answered while parked (status %0d)", id, rsp.status));
      bar_pending.delete(id);
    end else begin
      check(1'b0, $sformatf("response for unknown or answered id %0d", id));
    end
  endfunction

  // barrier model, reset first within a cycle
  function automatic void model_bar_reset(int bar);
    foreach (bars[bar].parked[i]) begin
      bar_expect[bars[bar].parked[i]] = '{ST_ABORTED, 16'h0};
      bar_pending.delete(bars[bar].parked[i]);
    end
    bars[bar].parked.delete();
    bars[bar].gen   = 0;
    bars[bar].count = 0;
  endfunction

  function automatic void model_bar_arrive(int id, fau_bar_req_t req, bit full);
    int bar = int'(req.id);
    int count = int'(req.count);
    if (count == 0 || (bars[bar].count != 0 && bars[bar].count != count)) begin
      bar_expect[id] = '{ST_ERR_BARRIER, 16'h0};
    end else if (bars[bar].parked.size() + 1 == count) begin
      foreach (bars[bar].parked[i]) begin
        bar_expect[bars[bar].parked[i]] = '{ST_OK, 16'(bars[bar].gen)};
        bar_pending.delete(bars[bar].parked[i]);
      end
      bar_expect[id] = '{ST_OK, 16'(bars[bar].gen)};
      bars[bar].parked.delete();
      bars[bar].gen   = (bars[bar].gen + 1) % 65536;
      bars[bar].count = 0;
    end else if (full) begin
      bar_expect[id] = '{ST_RETRY, 16'h0};
    end else begin
      bars[bar].count = count;
      bars[bar].parked.push_back(id);
      bar_pending[id] = bar;
    end
  endfunction

  // stimulus builders
  function automatic fau_sync_evt_t make_park(int loc, int id, int timeout);
    fau_sync_evt_t evt = '0;
    waiter_c       w = new();
    w.loc = loc;
    w.size = ($urandom_range(0, 3) == 0) ? SZ_W : SZ_D;
    w.offset = {3'($urandom_range(0, NUM_WORDS - 1)), (w.size == SZ_W) ? 1'($urandom) : 1'b0, 2'b0};
    w.cmp = read_word(loc, w.offset, w.size);
    w.timeout = timeout;
    w.park_time = now;
    w.lost = 1'b0;
    w.differ_since = -1;
    waiters[id] = w;
    outstanding++;
    evt.kind    = EV_PARK;
    evt.loc     = locs[loc];
    evt.rid     = RID_W'(id >> TAG_W);
    evt.tag     = TAG_W'(id);
    evt.size    = w.size;
    evt.offset  = w.offset;
    evt.value   = w.cmp;
    evt.timeout = TIMEOUT_W'(timeout);
    return evt;
  endfunction

  function automatic fau_sync_evt_t make_write(int loc, int word, logic [63:0] value);
    fau_sync_evt_t evt = '0;
    mem[loc][word] = value;
    refresh_differ(loc);
    evt.kind = EV_WRITE;
    evt.loc  = locs[loc];
    return evt;
  endfunction

  function automatic fau_sync_evt_t make_result(fau_issue_t issue);
    fau_sync_evt_t        evt = '0;
    int                   loc = loc_index(issue.loc);
    logic          [63:0] value = read_word(loc, issue.offset, issue.size);
    evt.kind    = EV_RECHECK;
    evt.loc     = issue.loc;
    evt.waiter  = issue.waiter;
    evt.differs = (value != issue.cmp);
    evt.value   = value;
    if (evt.differs) begin
      foreach (waiters[id]) begin
        waiter_c w = waiters[id];
        if (w.loc == loc && w.offset == issue.offset && w.size == issue.size &&
            w.cmp == issue.cmp && !w.lost)
          w.seen.push_back(value);
      end
    end
    return evt;
  endfunction

  function automatic int new_id();
    int id = next_id;
    next_id = (next_id % 65535) + 1;
    return id;
  endfunction

  function automatic int random_timeout();
    int pick = $urandom_range(0, 9);
    if (pick < 4 || timeout_max == 0) return 0;
    if (pick < 7) return $urandom_range(1, 64);
    return $urandom_range(1, timeout_max);
  endfunction

  function automatic logic [63:0] random_value(int loc, int word);
    int pick = $urandom_range(0, 9);
    if (pick < 4) return mem[loc][word];
    if (pick < 6) return mem[loc][word] ^ (64'h1 << $urandom_range(0, 63));
    return {$urandom, $urandom};
  endfunction

  // obligations and unwatch
  function automatic void check_obligations();
    foreach (waiters[id]) begin
      waiter_c w = waiters[id];
      if (w.timeout != 0 && now > w.park_time + w.timeout + TIMEOUT_SLACK) begin
        check(1'b0, $sformatf("waiter %0d not answered by t+512 (t=%0d)", id, w.timeout));
        w.timeout = 0;
      end
      if (w.lost && now > w.lost_time + LOSS_LIMIT) begin
        check(1'b0, $sformatf("waiter %0d not answered after loss", id));
        w.lost_time = now;
      end
      if (w.differ_since >= 0 && now > w.differ_since + WAKE_LIMIT) begin
        check(1'b0, $sformatf("waiter %0d not woken by a changed value", id));
        w.differ_since = now;
      end
    end
  endfunction

  function automatic void check_unwatch(fau_loc_t loc);
    int index = loc_index(loc);
    bit bad = 1'b0;
    foreach (waiters[id]) begin
      waiter_c w = waiters[id];
      if (w.loc == index && !w.lost && w.seen.size() == 0 && now > w.park_time + 32 &&
          (w.timeout == 0 || now < w.park_time + w.timeout))
        bad = 1'b1;
    end
    check(!bad, $sformatf("unwatch of loc %0d with a parked waiter", index));
  endfunction

  function automatic void check_log(fau_log_t entry);
    int id = {16'b0, entry.rid, entry.tag};
    check(bar_expect.exists(id) && bar_expect[id].status == ST_ERR_BARRIER && !err_logged.exists(id
          ) && entry.code == ST_ERR_BARRIER && entry.opcode == OP_BARRIER && entry.addr == '0,
          $sformatf("log entry for arrival %0d", id));
    err_logged[id] = 1'b1;
  endfunction

  function automatic void check_recheck(fau_issue_t issue);
    int loc = loc_index(issue.loc);
    bit found = 1'b0;
    foreach (waiters[id]) begin
      waiter_c w = waiters[id];
      if (w.loc == loc && w.offset == issue.offset && w.size == issue.size && w.cmp == issue.cmp)
        found = 1'b1;
    end
    check(found && issue.recheck && issue.wordpair == issue.offset[5:4], $sformatf(
          "recheck for loc %0d offset %0d matches no parked waiter", loc, issue.offset));
  endfunction

  // one cycle: decide everything for the coming rising edge
  task automatic step();
    bit            alu_busy;
    bit            can_issue;
    bit            bar_taken;
    int            loc;
    int            loss_loc = -1;
    fau_sync_evt_t evt;

    @(negedge clk);
    now++;
    if (bar_accepted) ingress_sync_bar_valid = 1'b0;
    bar_accepted              = 1'b0;
    alu_sync_evt_valid        = 1'b0;
    alu_sync_evt              = '0;
    store_sync_loss_valid     = 1'b0;
    store_sync_loss           = '0;
    regs_sync_bar_reset_valid = 1'b0;
    regs_sync_bar_reset_id    = '0;
    if (outstanding >= NUM_WAITERS) last_full_time = now;

    throttle_hist.push_back(sync_sched_throttle);
    if (throttle_hist.size() > THROTTLE_LAG) void'(throttle_hist.pop_front());
    can_issue = !throttled_lately();

    // alu results leave in order at a fixed latency
    alu_busy  = 1'b0;
    if (alu_pipe.size() != 0 && alu_pipe[0].exit_time == now) begin
      alu_sync_evt_valid = 1'b1;
      alu_sync_evt       = make_result(alu_pipe[0].issue);
      void'(alu_pipe.pop_front());
      alu_busy = 1'b1;
    end

    if (!alu_busy && can_issue && force_park_loc >= 0) begin
      alu_sync_evt_valid = 1'b1;
      alu_sync_evt       = make_park(force_park_loc, force_park_id, force_park_timeout);
      force_park_loc     = -1;
    end else if (!alu_busy && can_issue && force_write_loc >= 0) begin
      alu_sync_evt_valid = 1'b1;
      alu_sync_evt       = make_write(force_write_loc, force_write_word, force_write_value);
      force_write_loc    = -1;
    end else if (!alu_busy && can_issue) begin
      loc = $urandom_range(0, NUM_LOCS - 1);
      if ($urandom_range(0, 99) < park_pct && (allow_full || outstanding < PARK_LIMIT)) begin
        alu_sync_evt_valid = 1'b1;
        alu_sync_evt       = make_park(loc, new_id(), random_timeout());
      end else if ($urandom_range(0, 99) < write_pct) begin
        int word = $urandom_range(0, NUM_WORDS - 1);
        alu_sync_evt_valid = 1'b1;
        alu_sync_evt = make_write(
            loc,
            word,
            ($urandom_range(
                0, 99
            ) < write_change_pct) ? random_value(
                loc, word) : mem[loc][word]
        );
      end
    end

    // a loss never meets an op of its line in the alu
    if (loss_flood > 0) begin
      loss_loc = 1 + (loss_flood % (NUM_LOCS - 1));
      loss_flood--;
    end else if (can_issue && $urandom_range(0, 999) < loss_pct) begin
      loss_loc = $urandom_range(0, NUM_LOCS - 1);
      if (loc_in_alu(loss_loc) || (alu_sync_evt_valid && alu_sync_evt.loc == locs[loss_loc]))
        loss_loc = -1;
    end
    if (!sync_store_loss_ready) loss_loc = -1;
    if (loss_loc >= 0) begin
      store_sync_loss_valid = 1'b1;
      store_sync_loss       = locs[loss_loc];
      foreach (waiters[id]) begin
        if (waiters[id].loc == loss_loc && !waiters[id].lost) begin
          waiters[id].lost      = 1'b1;
          waiters[id].lost_time = now;
        end
      end
      for (int word = 0; word < NUM_WORDS; word++) mem[loss_loc][word] = {$urandom, $urandom};
      refresh_differ(loss_loc);
    end

    // barrier arrivals and resets
    if (force_reset || (bar_reset_pct != 0 && $urandom_range(0, 999) < bar_reset_pct)) begin
      regs_sync_bar_reset_valid = 1'b1;
      regs_sync_bar_reset_id = force_reset ? BAR_W'(force_reset_id) :
          BAR_W'($urandom_range(0, bar_ids - 1));
      force_reset = 1'b0;
    end
    if (!ingress_sync_bar_valid) begin
      if (force_bar) begin
        ingress_sync_bar_valid = 1'b1;
        ingress_sync_bar       = force_bar_req;
        force_bar              = 1'b0;
      end else if (!allow_full && outstanding < ARRIVAL_LIMIT && $urandom_range(
              0, 99
          ) < bar_pct) begin
        int bar = $urandom_range(0, bar_ids - 1);
        ingress_sync_bar_valid = 1'b1;
        ingress_sync_bar.id = BAR_W'(bar);
        ingress_sync_bar.count = (bars[bar].count != 0 && $urandom_range(0, 19) != 0) ?
            BAR_COUNT_W'(bars[bar].count) : BAR_COUNT_W'($urandom_range(0, bar_max_count));
        ingress_sync_bar.rid = '0;
        ingress_sync_bar.tag = '0;
      end
      if (ingress_sync_bar_valid) {ingress_sync_bar.rid, ingress_sync_bar.tag} = 16'(new_id());
    end

    egress_sync_rsp_ready = ($urandom_range(0, 99) < rsp_ready_pct);
    sched_sync_recheck_ready = (hold_recheck == 0) && can_issue &&
        ($urandom_range(0, 99) < recheck_ready_pct);
    if (hold_recheck > 0) hold_recheck--;

    #1;
    bar_taken = ingress_sync_bar_valid && sync_ingress_bar_ready;
    if (regs_sync_bar_reset_valid) model_bar_reset(int'(regs_sync_bar_reset_id));
    if (bar_taken) begin
      outstanding++;
      model_bar_arrive(int'({ingress_sync_bar.rid, ingress_sync_bar.tag}), ingress_sync_bar,
                       outstanding > NUM_WAITERS);
    end
    if (sync_egress_rsp_valid && egress_sync_rsp_ready) take_response(sync_egress_rsp);
    if (sync_sched_recheck_valid && sched_sync_recheck_ready) begin
      check_recheck(sync_sched_recheck);
      alu_pipe.push_back('{now + ALU_LATENCY, sync_sched_recheck});
    end
    if (sync_store_unwatch_valid) check_unwatch(sync_store_unwatch);
    if (sync_regs_log_valid) check_log(sync_regs_log);
    check_obligations();

    @(posedge clk);
    bar_accepted = bar_taken;
  endtask

  task automatic quiet();
    park_pct          = 0;
    write_pct         = 0;
    write_change_pct  = 0;
    loss_pct          = 0;
    bar_pct           = 0;
    bar_reset_pct     = 0;
    rsp_ready_pct     = 100;
    recheck_ready_pct = 100;
    allow_full        = 1'b0;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // answer everything still parked, then expect an empty model
  task automatic drain(string phase);
    int waited = 0;
    $display("%0d: %s drains", now, phase);
    quiet();
    run(20);
    loss_pct = 1000;
    for (int bar = 0; bar < NUM_BARRIERS; bar++) begin
      if (bars[bar].parked.size() != 0) begin
        force_reset    = 1'b1;
        force_reset_id = bar;
        step();
      end
    end
    while ((outstanding != 0 || alu_pipe.size() != 0) && waited < 5000) begin
      step();
      waited++;
    end
    loss_pct = 0;
    check(outstanding == 0, $sformatf("%s: %0d requests never answered", phase, outstanding));
    if (outstanding != 0) begin
      foreach (waiters[id])
      $display(
          "  waiter %0d loc %0d t=%0d parked %0d lost %0d",
          id,
          waiters[id].loc,
          waiters[id].timeout,
          waiters[id].park_time,
          waiters[id].lost
      );
      foreach (bar_pending[id])
      $display("  arrival %0d parked at barrier %0d", id, bar_pending[id]);
      foreach (bar_expect[id])
      $display("  arrival %0d expects status %0d", id, bar_expect[id].status);
    end
    run(20);
  endtask

  task automatic arrive(int bar, int count);
    force_bar_req       = '0;
    force_bar_req.id    = BAR_W'(bar);
    force_bar_req.count = BAR_COUNT_W'(count);
    force_bar           = 1'b1;
    step();
    while (ingress_sync_bar_valid && !bar_accepted) step();
  endtask

  task automatic park_directed(int loc, int timeout, output int id);
    id                 = new_id();
    force_park_id      = id;
    force_park_loc     = loc;
    force_park_timeout = timeout;
    while (force_park_loc >= 0) step();
  endtask

  task automatic write_directed(int loc, int word, logic [63:0] value);
    force_write_loc   = loc;
    force_write_word  = word;
    force_write_value = value;
    while (force_write_loc >= 0) step();
  endtask

  // phases
  task automatic phase_random(int cycles, bit full);
    quiet();
    park_pct          = full ? 60 : 25;
    write_pct         = 50;
    write_change_pct  = 30;
    loss_pct          = 6;
    bar_pct           = full ? 0 : 10;
    bar_reset_pct     = 8;
    bar_ids           = BAR_IDS;
    bar_max_count     = 6;
    rsp_ready_pct     = 85;
    recheck_ready_pct = 70;
    timeout_max       = 1500;
    allow_full        = full;
    run(cycles);
    drain(full ? "random full" : "random");
  endtask

  // last arrival and reset in one cycle, then a reset during the release
  task automatic phase_barrier_reset();
    int bar = 9 % NUM_BARRIERS;
    quiet();
    bar_ids = 1;
    for (int i = 0; i < 3; i++) arrive(bar, 4);
    run(5);
    force_reset    = 1'b1;
    force_reset_id = bar;
    arrive(bar, 4);
    run(10);
    check(bars[bar].parked.size() == 1, "reset before the last arrival restarts the barrier");
    for (int i = 0; i < 3; i++) arrive(bar, 4);
    run(20);

    for (int i = 0; i < 7; i++) arrive(bar, 8);
    rsp_ready_pct = 0;
    run(3);
    arrive(bar, 8);
    force_reset    = 1'b1;
    force_reset_id = bar;
    step();
    run(10);
    rsp_ready_pct = 100;
    run(30);
    arrive(bar, 1);
    run(10);
    drain("barrier reset");
  endtask

  // the sweep finds the waiter while its recheck waits at the scheduler
  task automatic phase_timeout_in_recheck(bit change);
    int id;
    quiet();
    park_directed(0, 40, id);
    run(3);
    hold_recheck = 300;
    write_directed(0, 0, mem[0][0]);
    run(100);
    check(sync_sched_recheck_valid, "recheck waits at the scheduler");
    run(150);
    check(waiters.exists(id), "no answer while the recheck is in flight");
    if (change) begin
      for (int word = 0; word < NUM_WORDS; word++) write_directed(0, word, ~mem[0][word]);
    end
    run(100);
    check(!waiters.exists(id), "single answer once the recheck returns");
    drain("time-out during recheck");
  endtask

  // every timed waiter meets its bound while rechecks use every cycle
  task automatic phase_sweep_load();
    int id;
    quiet();
    timeout_max = 1500;
    for (int i = 0; i < SWEEP_WAITERS; i++) begin
      park_directed(i % 4, (i % 5 == 0) ? 0 : $urandom_range(50, 1500), id);
    end
    write_pct         = 100;
    write_change_pct  = 0;
    recheck_ready_pct = 100;
    run(2500);
    write_change_pct = 100;
    run(1500);
    drain("sweep under recheck load");
  endtask

  // a full table answers parks and arrivals with RETRY
  task automatic phase_full_table();
    int id;
    int gen;
    quiet();
    while (outstanding < NUM_WAITERS) park_directed(outstanding % NUM_LOCS, 0, id);
    run(50);
    last_full_time = now;
    park_directed(1, 0, id);
    run(10);
    check(!waiters.exists(id), "park into a full table answered at once");
    gen = bars[3].gen;
    arrive(3, 4);
    arrive(3, 1);
    run(20);
    check(bars[3].gen == (gen + 1) % 65536, "count-one barrier completes with a full table");
    drain("full table");
  endtask

  // answers blocked at egress while a wake waits and losses stream in
  task automatic phase_loss_flood();
    int id;
    int waiter;
    int tries;
    quiet();
    for (int loc = 0; loc < NUM_LOCS; loc++) park_directed(loc, 0, id);
    park_directed(0, 0, waiter);
    run(10);
    rsp_ready_pct = 0;
    for (int i = 0; i < 4; i++) begin
      force_bar_req       = '0;
      force_bar_req.id    = BAR_W'((20 + i) % NUM_BARRIERS);
      force_bar_req.count = BAR_COUNT_W'(1);
      force_bar           = 1'b1;
      tries               = 0;
      step();
      while (ingress_sync_bar_valid && !bar_accepted && tries < 20) begin
        step();
        tries++;
      end
    end
    write_directed(0, waiters[waiter].offset[5:3], ~mem[0][waiters[waiter].offset[5:3]]);
    run(20);
    check(waiters.exists(waiter), "wake held while egress is blocked");
    loss_flood = 20;
    run(40);
    rsp_ready_pct = 100;
    run(50);
    check(!waiters.exists(waiter), "waiter answered after the loss flood");
    drain("loss flood");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < NUM_LOCS; i++) locs[i] = fau_loc_t'(i * 73 + 5);
    for (int i = 0; i < NUM_LOCS; i++)
    for (int word = 0; word < NUM_WORDS; word++) mem[i][word] = {$urandom, $urandom};
    for (int bar = 0; bar < NUM_BARRIERS; bar++) begin
      bars[bar].gen   = 0;
      bars[bar].count = 0;
    end
    ingress_sync_bar_valid    = 1'b0;
    ingress_sync_bar          = '0;
    alu_sync_evt_valid        = 1'b0;
    alu_sync_evt              = '0;
    store_sync_loss_valid     = 1'b0;
    store_sync_loss           = '0;
    regs_sync_bar_reset_valid = 1'b0;
    regs_sync_bar_reset_id    = '0;
    sched_sync_recheck_ready  = 1'b0;
    egress_sync_rsp_ready     = 1'b0;
    force_bar                 = 1'b0;
    force_reset               = 1'b0;
    force_park_loc            = -1;
    force_write_loc           = -1;
    hold_recheck              = 0;
    loss_flood                = 0;
    timeout_max               = 0;
    bar_ids                   = 1;
    bar_max_count             = 1;
    quiet();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    phase_random(20000, 1'b0);
    phase_barrier_reset();
    phase_timeout_in_recheck(1'b0);
    phase_timeout_in_recheck(1'b1);
    phase_sweep_load();
    phase_full_table();
    phase_loss_flood();
    phase_random(20000, 1'b1);
    phase_random(20000, 1'b0);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "fau_sync unit test failed");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: fau_sync unit test did not finish");
  end

endmodule
