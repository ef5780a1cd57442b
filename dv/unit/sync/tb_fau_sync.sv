module tb_fau_sync;
  import fau_pkg::*;

  localparam int unsigned NUM_LOCS = 6;
  localparam int unsigned NUM_WORDS = 8;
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
    fau_op_e   op;
    fau_size_e size;
  } write_kind_t;

  typedef struct {
    int           loc;
    fau_op_e      op;
    fau_size_e    size;
    logic [5:0]   offset;
    logic [127:0] a;
    logic [127:0] b;
  } write_op_t;

  waiter_c              waiters             [int];
  bar_expect_t          bar_expect          [int];
  int                   bar_pending         [int];
  bit                   err_logged          [int];
  bar_model_t           bars                [NUM_BARRIERS];
  fau_loc_t             locs                [    NUM_LOCS];
  logic         [ 63:0] mem                 [    NUM_LOCS] [NUM_WORDS];
  bit                   throttle_hist       [           $];

  longint               now = 0;
  bit                   bar_accepted = 1'b0;
  longint               last_full_time = -1;
  int                   next_id = 1;
  int                   outstanding = 0;
  int                   passed = 0;
  int                   failed = 0;

  // stimulus knobs, set per phase
  int                   park_pct;
  int                   write_pct;
  int                   write_change_pct;
  int                   loss_pct;
  int                   bar_pct;
  int                   bar_reset_pct;
  int                   bar_ids;
  int                   bar_max_count;
  int                   rsp_ready_pct;
  int                   timeout_max;
  bit                   allow_full;
  int                   loss_flood;

  // one cycle of forced stimulus, consumed by the driver
  bit                   force_bar;
  fau_bar_req_t         force_bar_req;
  bit                   force_reset;
  int                   force_reset_id;
  int                   force_park_loc;
  int                   force_park_timeout;
  int                   force_park_id;
  bit                   force_park_at;
  fau_size_e            force_park_size;
  logic         [  5:0] force_park_offset;
  bit                   force_write;
  write_op_t            force_write_op;
  int                   force_loss_loc;
  fau_status_e          answer_status       [int];
  logic         [127:0] answer_data         [int];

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

  // a write leaves every waiter of its line a word that any later OK answer may carry
  function automatic void note_write(int loc);
    foreach (waiters[id]) begin
      waiter_c w = waiters[id];
      logic [63:0] word;
      if (w.loc != loc || w.lost) continue;
      word = read_word(loc, w.offset, w.size);
      if (word != w.cmp) begin
        w.seen.push_back(word);
        if (w.differ_since < 0) w.differ_since = now;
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
      answer_status[id] = rsp.status;
      answer_data[id]   = rsp.data;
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
  function automatic fau_sync_evt_t make_park_at(int loc, int id, int timeout, fau_size_e size,
                                                 logic [5:0] offset);
    fau_sync_evt_t evt = '0;
    waiter_c       w = new();
    w.loc = loc;
    w.size = size;
    w.offset = offset;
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
    evt.value   = ROW_W'(w.cmp);
    evt.timeout = TIMEOUT_W'(timeout);
    return evt;
  endfunction

  function automatic fau_sync_evt_t make_park(int loc, int id, int timeout);
    fau_size_e size = ($urandom_range(0, 3) == 0) ? SZ_W : SZ_D;
    logic [5:0] offset = {
      3'($urandom_range(0, NUM_WORDS - 1)), (size == SZ_W) ? 1'($urandom) : 1'b0, 2'b0
    };
    return make_park_at(loc, id, timeout, size, offset);
  endfunction

  // operand bytes of a size, from byte 0
  function automatic logic [127:0] size_mask(fau_size_e size);
    if (size == SZ_W) return {96'b0, {32{1'b1}}};
    if (size == SZ_D) return {64'b0, {64{1'b1}}};
    return '1;
  endfunction

  function automatic bit less_than(logic [127:0] x, logic [127:0] y, fau_size_e size,
                                   bit signed_cmp);
    if (size == SZ_W)
      return signed_cmp ? ($signed(x[31:0]) < $signed(y[31:0])) : (x[31:0] < y[31:0]);
    return signed_cmp ? ($signed(x[63:0]) < $signed(y[63:0])) : (x[63:0] < y[63:0]);
  endfunction

  // the new operand of a write, as the interface specification defines each opcode
  function automatic logic [127:0] op_result(fau_op_e op, fau_size_e size, logic [127:0] m,
                                             logic [127:0] a, logic [127:0] b);
    logic [127:0] mask = size_mask(size);
    logic [127:0] r;
    m = m & mask;
    a = a & mask;
    b = b & mask;
    case (op)
      OP_SWAP: r = a;
      OP_ADD:  r = m + a;
      OP_AND:  r = m & a;
      OP_OR:   r = m | a;
      OP_XOR:  r = m ^ a;
      OP_MIN:  r = less_than(a, m, size, 1'b1) ? a : m;
      OP_MAX:  r = less_than(m, a, size, 1'b1) ? a : m;
      OP_MINU: r = less_than(a, m, size, 1'b0) ? a : m;
      OP_MAXU: r = less_than(m, a, size, 1'b0) ? a : m;
      OP_CAS:  r = (m == a) ? b : m;
      default: r = m;
    endcase
    return r & mask;
  endfunction

  function automatic logic [127:0] row_of(int loc, logic [5:0] offset);
    return {mem[loc][{offset[5:4], 1'b1}], mem[loc][{offset[5:4], 1'b0}]};
  endfunction

  function automatic logic [127:0] operand_of(int loc, fau_size_e size, logic [5:0] offset);
    return (row_of(loc, offset) >> (8 * int'(offset[3:0]))) & size_mask(size);
  endfunction

  // a write as the alu reports it, applied to the model's line
  function automatic fau_sync_evt_t make_write_op(write_op_t w);
    fau_sync_evt_t         evt = '0;
    int                    shift = 8 * int'(w.offset[3:0]);
    logic          [127:0] old_row = row_of(w.loc, w.offset);
    logic          [127:0] result;
    logic          [127:0] new_row;
    result = op_result(w.op, w.size, old_row >> shift, w.a, w.b);
    new_row = (old_row & ~(size_mask(w.size) << shift)) | (result << shift);
    mem[w.loc][{w.offset[5:4], 1'b0}] = new_row[63:0];
    mem[w.loc][{w.offset[5:4], 1'b1}] = new_row[127:64];
    note_write(w.loc);
    evt.kind   = EV_WRITE;
    evt.loc    = locs[w.loc];
    evt.size   = w.size;
    evt.offset = w.offset;
    evt.value  = new_row;
    for (int lane = 0; lane < ROW_LANES; lane++)
    evt.changed[lane] = (new_row[32*lane+:32] != old_row[32*lane+:32]);
    return evt;
  endfunction

  // a SWAP of a random size, which leaves its operand as it was unless change is set
  function automatic fau_sync_evt_t make_random_write(int loc, bit change);
    write_op_t w;
    int        pick = $urandom_range(0, 3);
    w.loc  = loc;
    w.op   = OP_SWAP;
    w.size = (pick == 0) ? SZ_W : ((pick == 1) ? SZ_Q : SZ_D);
    case (w.size)
      SZ_W: w.offset = {4'($urandom), 2'b0};
      SZ_D: w.offset = {3'($urandom), 3'b0};
      default: w.offset = {2'($urandom), 4'b0};
    endcase
    w.a = operand_of(loc, w.size, w.offset);
    if (change) begin
      pick = $urandom_range(0, 9);
      if (pick < 4) w.a = w.a ^ (128'h1 << $urandom_range(0, (w.size == SZ_W) ? 31 : 63));
      else w.a = {$urandom, $urandom, $urandom, $urandom};
    end
    w.b = '0;
    return make_write_op(w);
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

  // one cycle: decide everything for the coming rising edge
  task automatic step();
    bit can_issue;
    bit bar_taken;
    int loc;
    int loss_loc = -1;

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

    if (can_issue && force_park_loc >= 0) begin
      alu_sync_evt_valid = 1'b1;
      alu_sync_evt = force_park_at ? make_park_at(force_park_loc, force_park_id, force_park_timeout,
                                                  force_park_size, force_park_offset) :
          make_park(force_park_loc, force_park_id, force_park_timeout);
      force_park_loc = -1;
    end else if (can_issue && force_write) begin
      alu_sync_evt_valid = 1'b1;
      alu_sync_evt       = make_write_op(force_write_op);
      force_write        = 1'b0;
    end else if (can_issue) begin
      loc = $urandom_range(0, NUM_LOCS - 1);
      if ($urandom_range(0, 99) < park_pct && (allow_full || outstanding < PARK_LIMIT)) begin
        alu_sync_evt_valid = 1'b1;
        alu_sync_evt       = make_park(loc, new_id(), random_timeout());
      end else if ($urandom_range(0, 99) < write_pct) begin
        alu_sync_evt_valid = 1'b1;
        alu_sync_evt       = make_random_write(loc, $urandom_range(0, 99) < write_change_pct);
      end
    end

    // a loss never meets an op of its line in the alu
    if (loss_flood > 0) begin
      loss_loc = 1 + (loss_flood % (NUM_LOCS - 1));
      loss_flood--;
    end else if (can_issue && $urandom_range(0, 999) < loss_pct) begin
      loss_loc = $urandom_range(0, NUM_LOCS - 1);
      if (alu_sync_evt_valid && alu_sync_evt.loc == locs[loss_loc]) loss_loc = -1;
    end
    // a forced loss is held until the unit can take it, as the store holds its read-out
    if (force_loss_loc >= 0 && loss_loc < 0 && sync_store_loss_ready &&
        !(alu_sync_evt_valid && alu_sync_evt.loc == locs[force_loss_loc])) begin
      loss_loc       = force_loss_loc;
      force_loss_loc = -1;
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

    #1;
    bar_taken = ingress_sync_bar_valid && sync_ingress_bar_ready;
    if (regs_sync_bar_reset_valid) model_bar_reset(int'(regs_sync_bar_reset_id));
    if (bar_taken) begin
      outstanding++;
      model_bar_arrive(int'({ingress_sync_bar.rid, ingress_sync_bar.tag}), ingress_sync_bar,
                       outstanding > NUM_WAITERS);
    end
    if (sync_egress_rsp_valid && egress_sync_rsp_ready) take_response(sync_egress_rsp);
    if (sync_store_unwatch_valid) check_unwatch(sync_store_unwatch);
    if (sync_regs_log_valid) check_log(sync_regs_log);
    check_obligations();

    @(posedge clk);
    bar_accepted = bar_taken;
  endtask

  task automatic quiet();
    park_pct         = 0;
    write_pct        = 0;
    write_change_pct = 0;
    loss_pct         = 0;
    bar_pct          = 0;
    bar_reset_pct    = 0;
    rsp_ready_pct    = 100;
    allow_full       = 1'b0;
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
    while (outstanding != 0 && waited < 5000) begin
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

  task automatic park_at(int loc, fau_size_e size, logic [5:0] offset, output int id);
    force_park_at     = 1'b1;
    force_park_size   = size;
    force_park_offset = offset;
    park_directed(loc, 0, id);
    force_park_at = 1'b0;
  endtask

  task automatic write_op_directed(write_op_t w);
    force_write_op = w;
    force_write    = 1'b1;
    while (force_write) step();
  endtask

  task automatic write_directed(int loc, int word, logic [63:0] value);
    write_op_t w;
    w.loc    = loc;
    w.op     = OP_SWAP;
    w.size   = SZ_D;
    w.offset = {3'(word), 3'b0};
    w.a      = {64'b0, value};
    w.b      = '0;
    write_op_directed(w);
  endtask

  // phases
  task automatic phase_random(int cycles, bit full);
    quiet();
    park_pct         = full ? 60 : 25;
    write_pct        = 50;
    write_change_pct = 30;
    loss_pct         = 6;
    bar_pct          = full ? 0 : 10;
    bar_reset_pct    = 8;
    bar_ids          = BAR_IDS;
    bar_max_count    = 6;
    rsp_ready_pct    = 85;
    timeout_max      = 1500;
    allow_full       = full;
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

  // three count-one arrivals and a waiter answered by a loss fill the response queue
  task automatic fill_responses();
    int filler;
    park_directed(NUM_LOCS - 1, 0, filler);
    run(5);
    rsp_ready_pct = 0;
    for (int i = 0; i < 3; i++) arrive((30 + i) % NUM_BARRIERS, 1);
    force_loss_loc = NUM_LOCS - 1;
    run(10);
    check(dut.rsp_count == 3'(4), "response queue full");
  endtask

  // a time-out and a wake of one waiter meet while its answer cannot leave, and it gets one
  // answer. A wake before the time-out is due is answered OK.
  task automatic phase_timeout_race(bit wake_first);
    int          id;
    int          word;
    logic [63:0] woken;
    quiet();
    park_directed(0, 40, id);
    word = int'(waiters[id].offset[5:3]);
    fill_responses();
    if (wake_first) begin
      write_directed(0, word, ~mem[0][word]);
      woken = read_word(0, waiters[id].offset, waiters[id].size);
    end
    while (now < waiters[id].park_time + 450) step();
    if (!wake_first) write_directed(0, word, ~mem[0][word]);
    run(5);
    check(waiters.exists(id), "no answer while the response queue is full");
    rsp_ready_pct = 100;
    run(50);
    check(!waiters.exists(id), "one answer once the response queue drains");
    if (wake_first) begin
      check(answer_status[id] == ST_OK && answer_data[id] == {64'b0, woken}, $sformatf(
            "waiter woken before its time-out answered %0d data %h",
            answer_status[id],
            answer_data[id]
            ));
    end
    drain(wake_first ? "wake before time-out" : "write after time-out");
  endtask

  // wakes fill every wake buffer while the response queue is full, and the next waking write
  // holds the event queue until a buffer is free
  task automatic phase_wake_buffers();
    int          ids         [5];
    logic [63:0] woken       [5];
    bit          held = 1'b0;
    quiet();
    foreach (ids[i]) park_at(2, SZ_D, {3'(i), 3'b0}, ids[i]);
    fill_responses();
    foreach (ids[i]) begin
      write_directed(2, i, ~mem[2][i]);
      woken[i] = mem[2][i];
    end
    repeat (10) begin
      step();
      if (dut.ev_hold) held = 1'b1;
    end
    check(held, "a waking write waits for a wake buffer");
    rsp_ready_pct = 100;
    run(60);
    foreach (ids[i]) begin
      check(!waiters.exists(ids[i]
            ) && answer_status[ids[i]] == ST_OK && answer_data[ids[i]] == {64'b0, woken[i]},
            $sformatf(
            "waiter %0d of the wake buffer test answered %0d data %h, expected OK %h",
            i,
            answer_status[ids[i]],
            answer_data[ids[i]],
            woken[i]
            ));
    end
    drain("wake buffers");
  endtask

  // every timed waiter meets its bound while writes use every cycle
  task automatic phase_sweep_load();
    int id;
    quiet();
    timeout_max = 1500;
    for (int i = 0; i < SWEEP_WAITERS; i++) begin
      park_directed(i % 4, (i % 5 == 0) ? 0 : $urandom_range(50, 1500), id);
    end
    write_pct        = 100;
    write_change_pct = 0;
    run(2500);
    write_change_pct = 100;
    run(1500);
    drain("sweep under write load");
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

  function automatic bit left_parked(int ids[$]);
    foreach (ids[i]) if (waiters.exists(ids[i])) return 1'b1;
    return 1'b0;
  endfunction

  // the first write of a pair changes the operand and the second undoes it
  function automatic void undo_pair(write_kind_t kind, int loc, logic [5:0] offset,
                                    output write_op_t first, output write_op_t second);
    logic [127:0] mask = size_mask(kind.size);
    logic [127:0] m = operand_of(loc, kind.size, offset);
    logic [127:0] flip = ({$urandom, $urandom, $urandom, $urandom} | 128'h1) & mask;
    logic [127:0] bit0 = 128'h0000_0001_0000_0001_0000_0001_0000_0001 & mask;
    logic [127:0] bit1 = bit0 << 1;
    first.loc    = loc;
    first.size   = kind.size;
    first.offset = offset;
    first.op     = kind.op;
    first.b      = '0;
    second       = first;
    case (kind.op)
      OP_SWAP: begin
        first.a  = m ^ flip;
        second.a = m;
      end
      OP_ADD: begin
        first.a  = flip;
        second.a = (~flip + 1'b1) & mask;
      end
      OP_XOR: begin
        first.a  = flip;
        second.a = flip;
      end
      OP_AND: begin
        first.a   = mask & ~bit0;
        second.op = OP_OR;
        second.a  = bit0;
      end
      OP_OR: begin
        first.a   = bit1;
        second.op = OP_AND;
        second.a  = mask & ~bit1;
      end
      OP_MIN, OP_MINU: begin
        first.a   = (m - 1'b1) & mask;
        second.op = (kind.op == OP_MIN) ? OP_MAX : OP_MAXU;
        second.a  = m;
      end
      OP_MAX, OP_MAXU: begin
        first.a   = (m + 1'b1) & mask;
        second.op = (kind.op == OP_MAX) ? OP_MIN : OP_MINU;
        second.a  = m;
      end
      default: begin
        first.a  = m;
        first.b  = m ^ flip;
        second.a = m ^ flip;
        second.b = m;
      end
    endcase
  endfunction

  // Two writes to a watched row with 0 to 9 idle cycles between them, the second undoing the
  // first. A waiter whose word the first write changed is answered OK with the word that write
  // left, since no later word differs from its value. Every other waiter stays parked.
  task automatic phase_restore_write();
    write_kind_t kinds          [$];
    int          case_count = 0;
    quiet();
    for (int op = int'(OP_SWAP); op <= int'(OP_MAXU); op++) begin
      kinds.push_back('{fau_op_e'(op), SZ_W});
      kinds.push_back('{fau_op_e'(op), SZ_D});
    end
    kinds.push_back('{OP_CAS, SZ_D});
    kinds.push_back('{OP_CAS, SZ_Q});
    foreach (kinds[k]) begin
      for (int gap = 0; gap < 10; gap++) begin
        int               loc = case_count % NUM_LOCS;
        logic      [ 1:0] row = 2'($urandom);
        logic      [ 5:0] offset;
        int               ids                         [$];
        logic      [63:0] after_first                 [int];
        write_op_t        first;
        write_op_t        second;
        int               waited = 0;
        case_count++;

        // lanes with bit 0 set and bit 1 clear, so every opcode can change them and undo it
        for (int word = 0; word < NUM_WORDS; word++)
        mem[loc][word] = ({$urandom, $urandom} | 64'h0000_0001_0000_0001) & ~64'h0000_0002_0000_0002;

        // a waiter on every word of the row and one on the next row
        for (int lane = 0; lane < 4; lane++) begin
          int id;
          park_at(loc, SZ_W, {row, 2'(lane), 2'b0}, id);
          ids.push_back(id);
        end
        for (int half = 0; half < 2; half++) begin
          int id;
          park_at(loc, SZ_D, {row, 1'(half), 3'b0}, id);
          ids.push_back(id);
        end
        begin
          int id;
          park_at(loc, SZ_D, {row ^ 2'b01, 4'b0}, id);
          ids.push_back(id);
        end
        run(3);

        case (kinds[k].size)
          SZ_W: offset = {row, 2'($urandom), 2'b0};
          SZ_D: offset = {row, 1'($urandom), 3'b0};
          default: offset = {row, 4'b0};
        endcase
        undo_pair(kinds[k], loc, offset, first, second);
        write_op_directed(first);
        foreach (ids[i])
        after_first[ids[i]] = read_word(loc, waiters[ids[i]].offset, waiters[ids[i]].size);
        run(gap);
        write_op_directed(second);
        run(30);

        foreach (ids[i]) begin
          int id = ids[i];
          string what = $sformatf(
              "%s.%s gap %0d, waiter %0d", kinds[k].op.name(), kinds[k].size.name(), gap, id
          );
          if (waiters.exists(id)) begin
            check(after_first[id] == waiters[id].cmp, {what, ": not answered after its word changed"
                  });
          end else begin
            check(answer_status[id] == ST_OK && answer_data[id] == {64'b0, after_first[id]},
                  $sformatf(
                  "%s: answered %0d data %h, expected OK %h",
                  what,
                  answer_status[id],
                  answer_data[id],
                  after_first[id]
                  ));
          end
        end

        // a loss answers the waiters left parked
        force_loss_loc = loc;
        while (waited < 200 && left_parked(
            ids
        )) begin
          step();
          waited++;
        end
        foreach (ids[i]) begin
          answer_status.delete(ids[i]);
          answer_data.delete(ids[i]);
        end
        check(!left_parked(ids), "waiters of a restore case answered after the loss");
      end
    end
    drain("restore write");
  endtask

  // Waiters of a line, then a write of the line queued behind a held wake, then the loss of the
  // line 0 to 3 cycles after the write. The write reached the line before it was given up, so a
  // waiter whose word it changed is answered OK with that word and only the others RECHECK.
  task automatic phase_loss_behind_write();
    int held_loc = 2;
    quiet();
    for (int gap = 0; gap < 4; gap++) begin
      int               loc = gap % 2;
      logic      [ 1:0] row = 2'($urandom);
      int               held_ids                    [5];
      int               ids                         [$];
      logic      [63:0] after_write                 [int];
      bit               changed                     [int];
      write_op_t        w;
      int               pick = $urandom_range(0, 2);
      int               waited = 0;
      bit               held = 1'b0;

      // five waiters on the held line, and on the target line one per word of a row and one on
      // the next row
      foreach (held_ids[i]) park_at(held_loc, SZ_D, {3'(i), 3'b0}, held_ids[i]);
      // at the reduced size (8 waiters, one of them the filler of the response queue) the
      // target row keeps one word
      for (int lane = 0; lane < 4; lane++) begin
        int id;
        if (NUM_WAITERS < 12 && lane != 2'(gap)) continue;
        park_at(loc, SZ_W, {row, 2'(lane), 2'b0}, id);
        ids.push_back(id);
      end
      for (int half = 0; half < 2; half++) begin
        int id;
        if (NUM_WAITERS < 12) continue;
        park_at(loc, SZ_D, {row, 1'(half), 3'b0}, id);
        ids.push_back(id);
      end
      begin
        int id;
        park_at(loc, SZ_D, {row ^ 2'b01, 4'b0}, id);
        ids.push_back(id);
      end
      run(40);

      // four wakes take every wake buffer and the fifth holds the event queue
      fill_responses();
      foreach (held_ids[i]) write_directed(held_loc, i, ~mem[held_loc][i]);
      while (!held && waited < 20) begin
        step();
        held = dut.ev_hold;
        waited++;
      end
      check(held, $sformatf("gap %0d: the event queue is held by a waking write", gap));

      // the target write queues behind the held one
      w.loc  = loc;
      w.op   = OP_SWAP;
      w.size = (pick == 0) ? SZ_W : ((pick == 1) ? SZ_D : SZ_Q);
      case (w.size)
        SZ_W: w.offset = {row, 2'($urandom), 2'b0};
        SZ_D: w.offset = {row, 1'($urandom), 3'b0};
        default: w.offset = {row, 4'b0};
      endcase
      w.a = operand_of(loc, w.size, w.offset) ^
          (({$urandom, $urandom, $urandom, $urandom} | 128'h1) & size_mask(w.size));
      w.b = '0;
      write_op_directed(w);
      foreach (ids[i]) begin
        waiter_c waiter = waiters[ids[i]];
        after_write[ids[i]] = read_word(loc, waiter.offset, waiter.size);
        changed[ids[i]]     = (after_write[ids[i]] != waiter.cmp);
      end

      // the loss of the same line
      run(gap);
      force_loss_loc = loc;
      waited = 0;
      while (force_loss_loc >= 0 && waited < 50) begin
        step();
        waited++;
      end
      check(force_loss_loc < 0, $sformatf("gap %0d: loss of loc %0d accepted", gap, loc));
      force_loss_loc = -1;
      run(10);

      // with the answers still blocked, a loss of another line is taken at once, because a
      // snoop answer must not wait for response credits
      check(dut.ev_hold, $sformatf("gap %0d: the event queue is still held", gap));
      force_loss_loc = loc ^ 1;
      waited = 0;
      while (force_loss_loc >= 0 && waited < 3) begin
        step();
        waited++;
      end
      check(force_loss_loc < 0, $sformatf(
            "gap %0d: loss of loc %0d taken while the answers are blocked", gap, loc ^ 1));
      force_loss_loc = -1;
      run(2);

      rsp_ready_pct = 100;
      waited = 0;
      while (waited < 300 && left_parked(
          ids
      )) begin
        step();
        waited++;
      end
      run(20);

      foreach (ids[i]) begin
        int id = ids[i];
        string what = $sformatf(
            "gap %0d, %s write at %h, waiter %0d", gap, w.size.name(), w.offset, id
        );
        if (!answer_status.exists(id)) begin
          check(1'b0, {what, ": not answered"});
        end else if (changed[id]) begin
          check(answer_status[id] == ST_OK && answer_data[id] == {64'b0, after_write[id]},
                $sformatf(
                "%s: answered %0d data %h, expected OK %h",
                what,
                answer_status[id],
                answer_data[id],
                after_write[id]
                ));
        end else begin
          check(answer_status[id] == ST_RECHECK, $sformatf(
                "%s: answered %0d, expected RECHECK", what, answer_status[id]));
        end
        answer_status.delete(id);
        answer_data.delete(id);
      end
    end
    drain("loss behind write");
  endtask

  // Barrier arrivals that complete at once, offered in every cycle, with parks queued behind
  // them. Each park must reach the wait table within a few cycles.
  task automatic phase_barrier_stream();
    quiet();
    rsp_ready_pct = 100;
    bar_pct       = 100;
    bar_ids       = 4;
    bar_max_count = 1;
    run(20);
    for (int round = 0; round < 8; round++) begin
      int id;
      int waited = 0;
      park_directed(round % NUM_LOCS, 0, id);
      while (dut.u_evq.count_q != 0 && waited < 40) begin
        step();
        waited++;
      end
      check(dut.u_evq.count_q == 0, $sformatf(
            "round %0d: park left the event queue between barrier arrivals", round));
      run($urandom_range(0, 7));
    end
    bar_pct = 0;
    drain("barrier stream");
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
    int    seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "";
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
    egress_sync_rsp_ready     = 1'b0;
    force_bar                 = 1'b0;
    force_reset               = 1'b0;
    force_park_loc            = -1;
    force_park_at             = 1'b0;
    force_write               = 1'b0;
    force_loss_loc            = -1;
    loss_flood                = 0;
    timeout_max               = 0;
    bar_ids                   = 1;
    bar_max_count             = 1;
    quiet();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    if (test == "restore_write") begin
      phase_restore_write();
    end else if (test == "loss_behind_write") begin
      phase_loss_behind_write();
    end else if (test == "barrier_stream") begin
      phase_barrier_stream();
    end else begin
      phase_random(20000, 1'b0);
      phase_barrier_reset();
      phase_timeout_race(1'b1);
      phase_timeout_race(1'b0);
      phase_sweep_load();
      phase_full_table();
      phase_loss_flood();
      phase_restore_write();
      phase_wake_buffers();
      phase_random(20000, 1'b1);
      phase_random(20000, 1'b0);
    end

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
