class fau_tests;
  fau_env   env;
  tb_config cfg;
  int       programs_done;
  int       consumed[bit   [63:0]];
  bit       apply_done;
  bit       reset_done;
  localparam int QUEUE_SLOTS = 8;
  localparam int WAITED_LINES = 6;

  function new(fau_env env);
    this.env = env;
    this.cfg = env.cfg;
  endfunction

  function line_t owned_line(int index);
    return line_t'(48'h0000_8000_0000 >> 6) + line_t'(index);
  endfunction

  function traffic_profile lines_profile(int count, int stride = 1, int first = 0);
    traffic_profile p = new();
    for (int i = 0; i < count; i++) p.lines.push_back(owned_line(first + i * stride));
    return p;
  endfunction

  task start();
    env.reset_unit();
    env.cycles(200);
    if (env.req_credits != NUM_ENTRIES) begin
      tb_report::error(
          $sformatf("%0d request credits after reset, expected %0d", env.req_credits, NUM_ENTRIES));
    end
    env.setup_default();
  endtask

  // send one operation and wait for its answer
  task send_wait(tb_op o);
    env.issue(o);
    wait_answer(o);
  endtask

  task wait_answer(tb_op o);
    longint deadline = tb_report::cycle + longint'(cfg.watchdog);
    while (!o.responded && tb_report::cycle < deadline) env.cycles(1);
    if (!o.responded) tb_report::error($sformatf("%s: never answered", o.describe()));
  endtask

  task directed_amoadd();
    bit [47:0] addr[4] = '{48'h8000_1040, 48'h8000_1048, 48'h8000_2004, 48'h8000_2fc0};
    start();
    foreach (addr[i]) begin
      fau_size_e size = addr[i][2] ? SZ_W : SZ_D;
      bit [127:0] expected = read_operand(
          env.home.memory(addr[i][47:6]), int'(addr[i][5:0]), size_bytes(size)
      );
      for (int k = 0; k < 6; k++) begin
        bit [127:0] addend = k == 0 ? 128'd1 : {64'd0, rand64()} & size_mask(size);
        tb_op o = env.make(1 + k % 3, OP_ADD, size, addr[i], addend);
        send_wait(o);
        if (o.rsp_status != ST_OK || o.rsp_data != expected) begin
          tb_report::error($sformatf(
                           "%s: returned %h, expected %h", o.describe(), o.rsp_data, expected));
        end
        expected = (expected + addend) & size_mask(size);
      end
    end
    env.drain();
  endtask

  task rand_amoadd_few_lines();
    traffic_profile p = lines_profile(4);
    p.words = 2;
    start();
    env.add_requesters(32, 250, 4, p);
    env.drain();
  endtask

  task rand_amoadd_many_lines();
    traffic_profile p = lines_profile(4096, 3);
    p.words = 4;
    start();
    env.add_requesters(16, 600, 8, p);
    env.drain();
  endtask

  task rand_all_ops();
    traffic_profile p = lines_profile(64, 7);
    p.opcodes = 16'h03ff;
    p.nr_pct  = 20;
    p.words   = 4;
    start();
    env.add_requesters(16, 400, 4, p);
    env.drain();
  endtask

  // 24 lines of one set, so that victims are chosen while operations are queued
  task rand_set_conflict();
    traffic_profile p = lines_profile(24, NUM_SETS);
    p.opcodes = 16'h03ff;
    p.nr_pct = 20;
    p.words = 2;
    cfg.snoop_permille = 20;
    start();
    env.add_requesters(16, 400, 6, p);
    env.drain();
  endtask

  // first flit and first register access right after reset, then random traffic
  task rand_init();
    traffic_profile p = lines_profile(256, 3);
    bit [31:0] id;
    p.opcodes = 16'h03ff;
    p.nr_pct  = 20;
    env.reset_unit(20, 1);
    env.read_reg(12'h000, id);
    if (id != 32'h4641_5501) tb_report::error($sformatf("ID read %h right after reset", id));
    if (env.first_send != env.first_credit + 1) begin
      tb_report::error($sformatf(
                       "first flit after reset in cycle %0d, first credit in %0d",
                       env.first_send,
                       env.first_credit
                       ));
    end
    env.setup_default();
    env.add_requesters(16, 300, 6, p);
    env.drain();
  endtask

  task cas_q_upper_fail();
    bit [47:0] addr = 48'h8000_3000;
    bit [127:0] value;
    bit [127:0] swap = {rand64(), rand64()};
    tb_op o;
    start();

    o = env.make(2, OP_CAS, SZ_Q, addr, {rand64(), rand64()}, {rand64(), rand64()});
    send_wait(o);
    value = o.rsp_data;

    o = env.make(2, OP_CAS, SZ_Q, addr, {~value[127:64], value[63:0]}, swap);
    send_wait(o);
    if (o.rsp_data != value)
      tb_report::error($sformatf("upper-half CAS.Q returned %h, expected %h", o.rsp_data, value));

    o = env.make(2, OP_CAS, SZ_Q, addr, {value[127:64], ~value[63:0]}, swap);
    send_wait(o);
    if (o.rsp_data != value)
      tb_report::error($sformatf("lower-half CAS.Q returned %h, expected %h", o.rsp_data, value));

    o = env.make(2, OP_CAS, SZ_Q, addr, value, swap);
    send_wait(o);
    if (o.rsp_data != value)
      tb_report::error($sformatf(
                       "CAS.Q stored on a failed compare: %h, expected %h", o.rsp_data, value));

    o = env.make(2, OP_CAS, SZ_Q, addr, swap, value);
    send_wait(o);
    if (o.rsp_data != swap)
      tb_report::error($sformatf("matching CAS.Q did not store: %h, expected %h", o.rsp_data, swap
                       ));
    env.drain();
  endtask

  task errors();
    tb_op sent[$];
    bit [31:0] data;
    bit [31:0] count;
    bit [47:0] good = 48'h8000_5000;
    start();

    sent.push_back(env.make(3, fau_op_e'(4'd12), SZ_D, good));
    sent.push_back(env.make(3, fau_op_e'(4'd15), SZ_W, good));
    sent.push_back(env.make(3, OP_ADD, fau_size_e'(2'd3), good));
    sent.push_back(env.make(3, OP_ADD, SZ_Q, good));
    sent.push_back(env.make(3, OP_CAS, SZ_W, good));
    sent.push_back(env.make(3, OP_CAS, SZ_D, good, 0, 0, 1));
    sent.push_back(env.make(3, OP_WAITNE, SZ_D, good, 0, 0, 1));
    sent.push_back(env.make(3, OP_ADD, SZ_D, good + 48'd4));
    sent.push_back(env.make(3, OP_CAS, SZ_Q, good + 48'd8));
    sent.push_back(env.make(3, OP_SWAP, SZ_W, good + 48'd2));
    sent.push_back(env.make(3, OP_ADD, SZ_D, 48'h0000_a000_0000));
    sent.push_back(env.make(3, OP_ADD, SZ_D, 48'h0000_a000_0004));
    env.write_reg(12'h010, 32'h1);
    foreach (sent[i]) send_wait(sent[i]);

    read_reg_expect(12'h018, 32'h0000_0408, "LOG_COUNT");
    read_reg_expect(12'h004, 32'h6, "STATUS");
    read_reg_expect(12'h014, 32'h1, "IRQ_STATUS");
    if (!env.vif.fau_soc_irq)
      tb_report::error("interrupt low with a pending log entry and IRQ_EN set");
    for (int i = 0; i < 8; i++) begin
      tb_op o = sent[i];
      env.read_reg(12'h020, data);
      if (data != {o.flit.hdr.tag, o.flit.hdr.rid, 6'd0, 2'(o.flit.hdr.size), 4'(o.flit.hdr.opcode), 4'(o.expected)}) begin
        tb_report::error($sformatf("log entry %0d info %h for %s", i, data, o.describe()));
      end
      env.read_reg(12'h024, data);
      if (data != o.flit.hdr.addr[31:0])
        tb_report::error($sformatf("log entry %0d address %h", i, data));
      env.read_reg(12'h028, data);
      if (data != {16'd0, o.flit.hdr.addr[47:32]})
        tb_report::error($sformatf("log entry %0d high address %h", i, data));
      env.write_reg(12'h01c, 32'h1);
    end
    env.read_reg(12'h018, count);
    if (count != 32'h0000_0400)
      tb_report::error($sformatf("LOG_COUNT %h after popping, expected 00000400", count));
    env.write_reg(12'h01c, 32'h2);
    read_reg_expect(12'h018, 32'h0, "LOG_COUNT after clear");
    read_reg_expect(12'h000, 32'h4641_5501, "ID");
    if (env.vif.fau_soc_irq) tb_report::error("interrupt high with an empty log");
    bus_errors();
    env.drain();
  endtask

  // accesses that must complete with PSLVERR and no effect
  task bus_errors();
    bit [31:0] data;
    bit slverr;
    env.apb(1, 12'h000, 32'h1234_5678, data, slverr);
    if (!slverr) tb_report::error("write to ID without PSLVERR");
    env.apb(1, 12'h110, 32'h3, data, slverr, 4'h3);
    if (!slverr) tb_report::error("write with partial strobes without PSLVERR");
    env.apb(0, 12'h0f0, 0, data, slverr);
    if (!slverr || data != 0)
      tb_report::error($sformatf("read of an undefined address: PSLVERR %0d data %h", slverr, data
                       ));
    read_reg_expect(12'h000, 32'h4641_5501, "ID after a write");
    read_reg_expect(12'h110, 32'h1, "REGION_CTRL(0) after a partial write");
  endtask

  task read_reg_expect(bit [11:0] addr, bit [31:0] expected, string name);
    bit [31:0] data;
    env.read_reg(addr, data);
    if (data != expected)
      tb_report::error($sformatf("%s read %h, expected %h", name, data, expected));
  endtask

  task backpressure();
    traffic_profile p = lines_profile(256, 5);
    p.opcodes = 16'h03ff;
    p.nr_pct = 10;
    cfg.rsp_credit_pct = 30;
    cfg.rsp_starve_period = 3000;
    cfg.rsp_starve_length = 1500;
    cfg.home_req_ready_pct = 50;
    cfg.home_ready_pct = 40;
    cfg.fill_gap_pct = 50;
    cfg.fill_jitter = 40;
    cfg.req_rate_pct = 70;
    start();
    env.add_requesters(24, 200, 6, p);
    env.drain();
  endtask

  // with early set rst_n falls a few picoseconds before a rising edge of clk
  task reset_mid_traffic(bit early = 0);
    traffic_profile p = lines_profile(128, 3);
    p.opcodes = 16'h03ff;
    cfg.snoop_permille = 20;
    start();
    env.add_requesters(16, 300, 8, p);
    repeat (2) begin
      env.cycles(1500 + $urandom_range(500));
      env.reset_unit(5 + $urandom_range(30), 1, early);
      env.setup_default();
      if (env.first_send != env.first_credit + 1) begin
        tb_report::error($sformatf(
                         "first flit after reset in cycle %0d, first credit in %0d",
                         env.first_send,
                         env.first_credit
                         ));
      end
    end
    env.cycles(500);
    if (env.credits_since_ready < NUM_ENTRIES) begin
      tb_report::error($sformatf(
                       "only %0d credits returned after the reset", env.credits_since_ready));
    end
    env.drain();
  endtask

  task snoop_random();
    traffic_profile p = lines_profile(64, 5);
    p.opcodes = 16'h03ff;
    p.nr_pct = 10;
    cfg.snoop_permille = 100;
    start();
    env.add_requesters(16, 400, 4, p);
    env.drain();
    if (env.home.snoops_done < 200)
      tb_report::error($sformatf("only %0d snoops completed", env.home.snoops_done));
  endtask

  task snoop_during_rerequest();
    traffic_profile p = lines_profile(6);
    cfg.snoop_permille = 300;
    cfg.snoop_rerequest_pct = 60;
    start();
    env.add_requesters(12, 300, 4, p);
    env.drain();
    if (env.home.rerequest_snoops < 5) begin
      tb_report::error($sformatf(
                       "only %0d snoops met a ReadOwn in flight", env.home.rerequest_snoops));
    end
  endtask

  task passthru();
    traffic_profile p = new();
    bit [47:0] base = 48'h0000_9000_0000;
    for (int i = 0; i < 32; i++) p.lines.push_back(line_t'(base >> 6) + line_t'(i * 3));
    p.opcodes = 16'h03ff;
    start();
    env.set_region(1, base, base + 48'hffff, MODE_PASSTHRU);
    env.apply(16'h0002);
    env.add_requesters(8, 200, 4, p);
    env.wait_traffic();
    env.cycles(400);
    if (env.home.line_outs < 100)
      tb_report::error($sformatf("only %0d PASSTHRU releases", env.home.line_outs));
    foreach (p.lines[i]) begin
      if (env.home.held_set.exists(p.lines[i]))
        tb_report::error($sformatf("PASSTHRU line %h still held", p.lines[i]));
    end
    env.drain();
  endtask

  function void perf(string name, real value, real target);
    $display("PERF %s %0.3f", name, value);
    if (value < target)
      tb_report::error($sformatf("%s %0.3f below the target %0.3f", name, value, target));
  endfunction

  task perf_hot_counter();
    traffic_profile p = new();
    int total = 10240;
    p.lines.push_back(owned_line(40));
    p.words = 1;
    p.word_pct = 0;
    p.offset = 0;
    start();
    env.record_times = 1;
    env.add_requesters(64, total / 64, 4, p);
    env.wait_traffic();
    if (env.rsp_times.size() < 10001) tb_report::error("too few responses for the measurement");
    else perf("perf_hot_counter", 10000.0 / real'(env.rsp_times[10000] - env.rsp_times[0]), 0.95);
    env.drain();
  endtask

  task perf_random_lines();
    traffic_profile p = lines_profile(8192);
    int total = 12000;
    p.words = 4;
    start();
    env.record_times = 1;
    env.add_requesters(32, total / 32, 8, p);
    env.wait_traffic();
    $display("INFO  %0d ReadOwns, %0.1f trackers busy on average", env.home.readowns,
             real'(env.home.tracker_cycles) / real'(env.home.busy_cycles));
    if (env.rsp_times.size() < total) tb_report::error("too few responses for the measurement");
    else
      perf($sformatf("perf_random_lines_lat%0d", cfg.fill_latency),
           real'(total - 2000) / real'(env.rsp_times[total-1] - env.rsp_times[1999]), 0.45);
    env.drain();
  endtask

  task perf_snoop_latency();
    bit background;
    longint worst = 0;
    void'($value$plusargs("BACKGROUND=%d", background));
    start();
    if (background) begin
      traffic_profile p = lines_profile(2048, 1, 4096);
      env.add_requesters(16, 400, 4, p, 100);
    end
    for (int round = 0; round < 4; round++) begin
      line_t line = owned_line(round * 64 + 7);
      longint deadline;
      int queued_ops;
      tb_op round_ops[$];
      for (int i = 0; i < 64; i++) begin
        tb_op o = env.make(i, OP_ADD, SZ_D, {line, 6'd8 * 6'(i % 8)}, {64'd0, rand64()});
        env.issue(o);
        round_ops.push_back(o);
      end
      deadline = tb_report::cycle + 5000;
      while (!(env.home.lines.exists(
          line
      ) && env.home.lines[line].state == 2) && tb_report::cycle < deadline) begin
        env.cycles(1);
      end
      env.home.force_queue.push_back(line);
      queued_ops = 0;
      foreach (round_ops[i]) if (!round_ops[i].responded) queued_ops++;
      if (queued_ops < 32)
        tb_report::error($sformatf("only %0d operations queued at the snoop", queued_ops));
      env.cycles(1);
      while ((env.home.snp_pending || env.home.snp_out) && tb_report::cycle < deadline)
      env.cycles(1);
      if (tb_report::cycle >= deadline)
        tb_report::error($sformatf("snoop round %0d did not complete", round));
      else if (env.home.last_snoop_latency > worst) worst = env.home.last_snoop_latency;
      foreach (round_ops[i]) begin
        while (!round_ops[i].responded && tb_report::cycle < deadline + 20000) env.cycles(1);
      end
    end
    $display("PERF perf_snoop_latency %0d", worst);
    if (worst > 24) tb_report::error($sformatf("snoop answered after %0d cycles, limit 24", worst));
    env.drain();
  endtask

  task send_all(tb_op ops[$]);
    foreach (ops[i]) env.issue(ops[i]);
  endtask

  task wait_all(tb_op ops[$], int limit);
    longint deadline = tb_report::cycle + longint'(limit);
    foreach (ops[i]) begin
      while (!ops[i].responded && tb_report::cycle < deadline) env.cycles(1);
      if (!ops[i].responded) begin
        tb_report::error($sformatf("%s: never answered", ops[i].describe()));
        return;
      end
    end
  endtask

  function bit [31:0] barrier_aux(int id, int count);
    return {15'd0, 9'(count), 2'd0, 6'(id)};
  endfunction

  // rounds of 16 arrivals, fewer where the wait table is smaller, a disagreeing
  // arrival while a generation is open, a reset that aborts parked arrivals, and
  // a count of zero
  task barrier();
    int parties = (NUM_WAITERS < 16) ? NUM_WAITERS : 16;
    tb_op ops[$];
    tb_op odd;
    start();
    for (int round = 0; round < 3; round++) begin
      ops.delete();
      for (int i = 0; i < parties; i++)
      ops.push_back(env.make(i, OP_BARRIER, SZ_D, 0, 0, 0, 0, barrier_aux(9, parties)));
      for (int i = 0; i < parties - 1; i++) env.issue(ops[i]);
      env.cycles(300);
      foreach (ops[i])
      if (ops[i].responded)
        tb_report::error($sformatf("barrier arrival answered early: %s", ops[i].describe()));
      if (round == 1) begin
        odd = env.make(40, OP_BARRIER, SZ_D, 0, 0, 0, 0, barrier_aux(9, parties + 1));
        send_wait(odd);
        if (odd.rsp_status != ST_ERR_BARRIER)
          tb_report::error($sformatf("disagreeing count answered %0d", odd.rsp_status));
      end
      env.issue(ops[parties-1]);
      wait_all(ops, 5000);
      foreach (ops[i]) begin
        if (ops[i].rsp_status != ST_OK || ops[i].rsp_data != 128'(round)) begin
          tb_report::error($sformatf(
                           "barrier round %0d answered status %0d data %h",
                           round,
                           ops[i].rsp_status,
                           ops[i].rsp_data
                           ));
        end
      end
    end

    ops.delete();
    for (int i = 0; i < 5; i++)
      ops.push_back(env.make(i, OP_BARRIER, SZ_W, 0, 0, 0, 0, barrier_aux(9, 8)));
    send_all(ops);
    env.cycles(300);
    env.write_reg(12'h00c, 32'd9);
    wait_all(ops, 2000);
    foreach (ops[i])
      if (ops[i].rsp_status != ST_ABORTED)
        tb_report::error($sformatf("reset barrier arrival answered %0d", ops[i].rsp_status));

    ops.delete();
    for (int i = 0; i < 2; i++)
      ops.push_back(env.make(i, OP_BARRIER, SZ_W, 0, 0, 0, 0, barrier_aux(9, 2)));
    send_all(ops);
    wait_all(ops, 2000);
    foreach (ops[i])
      if (ops[i].rsp_status != ST_OK || ops[i].rsp_data != 0)
        tb_report::error("generation did not restart at 0 after the barrier reset");

    odd = env.make(3, OP_BARRIER, SZ_W, 0, 0, 0, 0, barrier_aux(10, 0));
    send_wait(odd);
    env.drain();
  endtask

  // a waiter on the current value, woken by a write from another requester
  task waitne_write();
    bit [47:0] addr = 48'h8000_6010;
    bit [127:0] value;
    bit [127:0] fresh = {64'd0, rand64()};
    tb_op probe;
    tb_op waiter;
    tb_op writer;
    start();
    probe = env.make(1, OP_ADD, SZ_D, addr, 0);
    send_wait(probe);
    value  = probe.rsp_data;
    waiter = env.make(2, OP_WAITNE, SZ_D, addr, value, 0, 0, 0);
    env.issue(waiter);
    env.cycles(200);
    if (waiter.responded)
      tb_report::error($sformatf("WAITNE on an equal word answered at once: %0d", waiter.rsp_status
                       ));
    writer = env.make(3, OP_SWAP, SZ_D, addr, value);
    send_wait(writer);
    env.cycles(100);
    if (waiter.responded) tb_report::error("WAITNE woken by a write that left the word equal");
    writer = env.make(3, OP_SWAP, SZ_D, addr, fresh);
    send_wait(writer);
    wait_answer(waiter);
    if (waiter.rsp_status != ST_OK || waiter.rsp_data != fresh) begin
      tb_report::error($sformatf(
                       "WAITNE answered status %0d data %h, expected OK %h",
                       waiter.rsp_status,
                       waiter.rsp_data,
                       fresh
                       ));
    end
    waiter = env.make(2, OP_WAITNE, SZ_D, addr, value, 0, 0, 0);
    send_wait(waiter);
    if (waiter.rsp_status != ST_OK || waiter.rsp_data != fresh)
      tb_report::error("WAITNE on a different word did not answer at once");
    env.drain();
  endtask

  task waitne_timeout();
    bit [47:0] addr = 48'h8000_6020;
    tb_op probe;
    tb_op waiter;
    longint timeout = 1000;
    start();
    probe = env.make(1, OP_ADD, SZ_D, addr, 0);
    send_wait(probe);
    waiter = env.make(2, OP_WAITNE, SZ_D, addr, probe.rsp_data, 0, 0, 32'(timeout));
    send_wait(waiter);
    if (waiter.rsp_status != ST_TIMEOUT)
      tb_report::error($sformatf("WAITNE time-out answered %0d", waiter.rsp_status));
    else if (waiter.rsp_cycle - waiter.send_cycle < longint'(timeout) || waiter.rsp_cycle - waiter.send_cycle > longint'(timeout + 612)) begin
      tb_report::error($sformatf(
                       "WAITNE time-out after %0d cycles, expected %0d to %0d",
                       waiter.rsp_cycle - waiter.send_cycle,
                       timeout,
                       timeout + 512
                       ));
    end
    env.drain();
  endtask

  task waitne_snoop();
    bit [47:0] addr = 48'h8000_6040;
    tb_op probe;
    tb_op waiter;
    start();
    probe = env.make(1, OP_ADD, SZ_D, addr, 0);
    send_wait(probe);
    waiter = env.make(2, OP_WAITNE, SZ_D, addr, probe.rsp_data, 0, 0, 0);
    env.issue(waiter);
    env.cycles(200);
    env.home.force_queue.push_back(addr[47:6]);
    wait_answer(waiter);
    if (waiter.rsp_status != ST_RECHECK)
      tb_report::error($sformatf("WAITNE on a snooped line answered %0d", waiter.rsp_status));
    env.drain();
  endtask

  task wait_table_full();
    bit [47:0] addr = 48'h8000_6080;
    bit [127:0] fresh = {64'd0, rand64()};
    tb_op probe;
    tb_op writer;
    tb_op extra;
    tb_op waiters[$];
    start();
    probe = env.make(1, OP_ADD, SZ_D, addr, 0);
    send_wait(probe);
    for (int i = 0; i < NUM_WAITERS; i++)
      waiters.push_back(env.make(i % 64, OP_WAITNE, SZ_D, addr, probe.rsp_data, 0, 0, 0));
    send_all(waiters);
    env.cycles(3000);
    foreach (waiters[i])
      if (waiters[i].responded)
        tb_report::error($sformatf("parked waiter answered %0d", waiters[i].rsp_status));
    extra = env.make(100, OP_WAITNE, SZ_D, addr, probe.rsp_data, 0, 0, 0);
    send_wait(extra);
    if (extra.rsp_status != ST_RETRY)
      tb_report::error($sformatf("WAITNE in a full wait table answered %0d", extra.rsp_status));
    writer = env.make(101, OP_SWAP, SZ_D, addr, fresh);
    send_wait(writer);
    wait_all(waiters, 5000);
    foreach (waiters[i]) begin
      if (waiters[i].rsp_status != ST_OK || waiters[i].rsp_data != fresh) begin
        tb_report::error(
            $sformatf(
            "woken waiter answered %0d data %h", waiters[i].rsp_status, waiters[i].rsp_data));
      end
    end
    env.drain();
  endtask

  task region_change_in_flight();
    traffic_profile p = new();
    bit [47:0] base = 48'h0000_9100_0000;
    for (int i = 0; i < 24; i++) p.lines.push_back(line_t'(base >> 6) + line_t'(i * 5));
    p.opcodes = 16'h03ff;
    p.nr_pct  = 20;
    start();
    env.set_region(2, base, base + 48'hffff, MODE_OWNED);
    env.apply(16'h0004);
    env.add_requesters(12, 400, 6, p);
    repeat (4) begin
      env.cycles(600);
      env.set_region(2, base, base + 48'hffff,
                     env.shadow[2].mode == MODE_OWNED ? MODE_PASSTHRU : MODE_OWNED);
      env.apply(16'h0004);
    end
    env.wait_traffic();
    env.drain();
  endtask

  task partial_eviction();
    traffic_profile p = lines_profile(1024, 1);
    p.nr_pct = 90;
    p.words = 2;
    cfg.snoop_permille = 30;
    start();
    env.add_requesters(16, 500, 8, p);
    env.drain();
  endtask

  // ticket lock around a non-atomic increment: a lost wake-up hangs, a broken lock loses counts
  task ticket_program(int rid, int rounds, bit [47:0] ticket, bit [47:0] serving,
                      bit [47:0] counter);
    for (int k = 0; k < rounds; k++) begin
      tb_op o = env.make(rid, OP_ADD, SZ_D, ticket, 1);
      bit [127:0] mine;
      bit [127:0] now;
      send_wait(o);
      mine = o.rsp_data;
      o = env.make(rid, OP_ADD, SZ_D, serving, 0);
      send_wait(o);
      now = o.rsp_data;
      while (now != mine && tb_report::errors == 0) begin
        o = env.make(rid, OP_WAITNE, SZ_D, serving, now);
        send_wait(o);
        if (o.rsp_status == ST_OK) now = o.rsp_data;
        else begin
          o = env.make(rid, OP_ADD, SZ_D, serving, 0);
          send_wait(o);
          now = o.rsp_data;
        end
      end
      o = env.make(rid, OP_ADD, SZ_D, counter, 0);
      send_wait(o);
      o = env.make(rid, OP_SWAP, SZ_D, counter, o.rsp_data + 128'd1);
      send_wait(o);
      o = env.make(rid, OP_ADD, SZ_D, serving, 1);
      send_wait(o);
    end
    programs_done++;
  endtask

  // read a word until it holds the wanted value, parking on WAITNE in between
  task wait_until(int rid, bit [47:0] addr, bit [127:0] wanted);
    tb_op o = env.make(rid, OP_ADD, SZ_D, addr, 0);
    bit [127:0] now;
    send_wait(o);
    now = o.rsp_data;
    while (now != wanted && tb_report::errors == 0) begin
      o = env.make(rid, OP_WAITNE, SZ_D, addr, now);
      send_wait(o);
      if (o.rsp_status == ST_OK) now = o.rsp_data;
      else begin
        o = env.make(rid, OP_ADD, SZ_D, addr, 0);
        send_wait(o);
        now = o.rsp_data;
      end
    end
  endtask

  // slot n holds its state word at ring + 16n and its data word after it. State 2r means
  // empty for round r, 2r + 1 full.
  task producer(int rid, int items, bit [47:0] ring, bit [47:0] tail);
    for (int k = 0; k < items; k++) begin
      tb_op o = env.make(rid, OP_ADD, SZ_D, tail, 1);
      bit [47:0] slot;
      bit [63:0] round;
      send_wait(o);
      slot  = ring + 48'(16 * (o.rsp_data % 128'(QUEUE_SLOTS)));
      round = 64'(o.rsp_data / 128'(QUEUE_SLOTS));
      wait_until(rid, slot, 128'(2 * round));
      send_wait(env.make(rid, OP_SWAP, SZ_D, slot + 48'd8, {64'd0, 32'(rid), 32'(k)}));
      send_wait(env.make(rid, OP_SWAP, SZ_D, slot, 128'(2 * round + 1)));
    end
    programs_done++;
  endtask

  task consumer(int rid, int items, bit [47:0] ring, bit [47:0] head);
    for (int k = 0; k < items; k++) begin
      tb_op o = env.make(rid, OP_ADD, SZ_D, head, 1);
      bit [47:0] slot;
      bit [63:0] round;
      send_wait(o);
      slot  = ring + 48'(16 * (o.rsp_data % 128'(QUEUE_SLOTS)));
      round = 64'(o.rsp_data / 128'(QUEUE_SLOTS));
      wait_until(rid, slot, 128'(2 * round + 1));
      o = env.make(rid, OP_ADD, SZ_D, slot + 48'd8, 0);
      send_wait(o);
      consumed[o.rsp_data[63:0]]++;
      send_wait(env.make(rid, OP_SWAP, SZ_D, slot, 128'(2 * round + 2)));
    end
    programs_done++;
  endtask

  task producer_consumer();
    bit [47:0] ring = 48'h8000_7100;
    bit [47:0] head = 48'h8000_7200;
    bit [47:0] tail = 48'h8000_7208;
    int parties = 4;
    int items = 24;
    cfg.snoop_permille   = 5;
    cfg.agent_modify_pct = 0;
    start();
    for (int i = 0; i < QUEUE_SLOTS; i++)
      send_wait(env.make(60, OP_SWAP, SZ_D, ring + 48'(16 * i), 0));
    send_wait(env.make(60, OP_SWAP, SZ_D, head, 0));
    send_wait(env.make(60, OP_SWAP, SZ_D, tail, 0));
    programs_done = 0;
    consumed.delete();
    for (int i = 0; i < parties; i++) begin
      automatic int rid = i;
      fork
        producer(rid, items, ring, tail);
        consumer(rid + 8, items, ring, head);
      join_none
    end
    while (programs_done < 2 * parties && tb_report::errors == 0) env.cycles(1);
    for (int p = 0; p < parties; p++) begin
      for (int k = 0; k < items; k++) begin
        bit [63:0] value = {32'(p), 32'(k)};
        if (!consumed.exists(value) || consumed[value] != 1) begin
          tb_report::error($sformatf(
                           "item %0d of producer %0d consumed %0d times",
                           k,
                           p,
                           consumed.exists(
                               value
                           ) ? consumed[value] : 0
                           ));
        end
      end
    end
    env.drain();
  endtask

  task ticket_lock();
    bit [47:0] ticket = 48'h8000_7000;
    bit [47:0] serving = 48'h8000_7008;
    bit [47:0] counter = 48'h8000_7040;
    int parties = 8;
    int rounds = 12;
    tb_op o;
    cfg.snoop_permille   = 5;
    cfg.agent_modify_pct = 0;
    start();
    send_wait(env.make(60, OP_SWAP, SZ_D, ticket, 0));
    send_wait(env.make(60, OP_SWAP, SZ_D, serving, 0));
    send_wait(env.make(60, OP_SWAP, SZ_D, counter, 0));
    programs_done = 0;
    for (int i = 0; i < parties; i++) begin
      automatic int rid = i;
      fork
        ticket_program(rid, rounds, ticket, serving, counter);
      join_none
    end
    while (programs_done < parties && tb_report::errors == 0) env.cycles(1);
    o = env.make(60, OP_ADD, SZ_D, counter, 0);
    send_wait(o);
    if (o.rsp_data != 128'(parties * rounds)) begin
      tb_report::error($sformatf(
                       "counter %0d after %0d locked increments", o.rsp_data, parties * rounds));
    end
    env.drain();
  endtask

  function line_t set_line(int set, int index);
    return owned_line(set + index * NUM_SETS);
  endfunction

  function bit held(line_t line);
    return env.home.lines.exists(line) && env.home.lines[line].state == home_model::HELD;
  endfunction

  task wait_held(line_t line, int limit = 2000);
    longint deadline = tb_report::cycle + longint'(limit);
    while (!held(line) && tb_report::cycle < deadline) env.cycles(1);
    if (!held(line)) tb_report::error($sformatf("line %h never held", line));
  endtask

  // make a line resident and idle
  task touch(line_t line, int rid = 200);
    send_wait(env.make(rid, OP_ADD, SZ_D, {line, 6'd0}, 0));
    wait_held(line);
  endtask

  function bit snoop_idle();
    return !env.home.snp_pending && !env.home.snp_out && env.home.force_queue.size() == 0;
  endfunction

  task wait_snoop_idle(int limit = 3000);
    longint deadline = tb_report::cycle + longint'(limit);
    while (!snoop_idle() && tb_report::cycle < deadline) env.cycles(1);
    if (!snoop_idle()) tb_report::error("snoop not answered");
  endtask

  task wait_wb_valid(line_t line, int limit, output bit seen);
    longint deadline = tb_report::cycle + longint'(limit);
    seen = 0;
    while (tb_report::cycle < deadline) begin
      if (env.vif.fau_home_wb_valid && env.vif.fau_home_wb.line == line) begin
        seen = 1;
        return;
      end
      env.cycles(1);
    end
  endtask

  function longint last_response(tb_op ops[$], line_t line);
    longint last = -1;
    foreach (ops[i]) if (ops[i].line == line && ops[i].rsp_cycle > last) last = ops[i].rsp_cycle;
    return last;
  endfunction

  // eight lines of a set with queued ops and a ninth waiting for a way
  task evict_last_op();
    int close_evictions = 0;
    longint closest = 1000000;
    start();
    for (int round = 0; round < 48; round++) begin
      int set = round;
      tb_op ops[$];
      longint round_start = tb_report::cycle;
      for (int k = 0; k < 9; k++) begin
        int count = 1 + (k + round) % 4;
        for (int n = 0; n < count; n++) begin
          ops.push_back(env.make(
                        k * 4 + n,
                        OP_ADD,
                        (n % 2) != 0 ? SZ_W : SZ_D,
                        {
                          set_line(set, k), 6'(8 * ((k + n) % 8))
                        },
                        {
                          64'd0, rand64()
                        }
                        ));
        end
      end
      send_all(ops);
      wait_all(ops, 5000);
      env.cycles(50);
      for (int k = 0; k < 8; k++) begin
        line_t line = set_line(set, k);
        if (env.home.line_out_first.exists(
                line
            ) && env.home.line_out_first[line] > round_start) begin
          longint gap = env.home.line_out_first[line] - last_response(ops, line);
          if (gap < closest) closest = gap;
          if (gap <= 8) close_evictions++;
        end
      end
    end
    $display("INFO  %0d victims written back within 8 cycles of their last response, closest %0d",
             close_evictions, closest);
    if (close_evictions < 4)
      tb_report::error($sformatf(
                       "only %0d victims chosen right behind their last op", close_evictions));
    env.drain();
  endtask

  // sixteen lines of one set with long queues
  task wait_way_all_pinned();
    longint corner_cycles = 0;
    start();
    for (int round = 0; round < 6; round++) begin
      int set = 40 + round;
      tb_op ops[$];
      longint deadline;
      for (int n = 0; n < 7; n++) begin
        for (int k = 0; k < 16; k++) begin
          ops.push_back(env.make(
                        k, OP_ADD, SZ_D, {set_line(set, k), 6'(8 * (n % 8))}, {64'd0, rand64()}));
        end
      end
      send_all(ops);
      deadline = tb_report::cycle + 20000;
      while (tb_report::cycle < deadline) begin
        int busy_held = 0;
        int waiting = 0;
        bit all_done = 1;
        for (int k = 0; k < 16; k++) begin
          line_t line = set_line(set, k);
          bit pending = 0;
          foreach (ops[i]) if (ops[i].line == line && ops[i].sent && !ops[i].responded) pending = 1;
          foreach (ops[i]) if (!ops[i].responded) all_done = 0;
          if (pending && env.home.lines.exists(
                  line
              ) && env.home.lines[line].state != home_model::HOME)
            busy_held++;
          else if (pending && !(env.home.lines.exists(line) && env.home.lines[line].req_pending))
            waiting++;
        end
        if (busy_held == NUM_WAYS && waiting > 0) corner_cycles++;
        if (all_done) break;
        env.cycles(1);
      end
      wait_all(ops, 100);
    end
    $display("INFO  %0d cycles with every way held by a busy line and another line waiting",
             corner_cycles);
    if (corner_cycles == 0) tb_report::error("never saw every way of the set held by busy lines");
    env.drain();
  endtask

  task setup_passthru(int n, bit [47:0] base);
    env.set_region(n, base, base + 48'hffff, MODE_PASSTHRU);
    env.apply(16'(1 << n));
  endtask

  // snoop of a PASSTHRU line whose write-back the home holds
  task snoop_in_release();
    bit [47:0] base = 48'h0000_9200_0000;
    int corner_rounds = 0;
    start();
    setup_passthru(1, base);
    for (int round = 0; round < 32; round++) begin
      line_t line = line_t'(base >> 6) + line_t'(round * 3);
      tb_op ops[$];
      longint misses = env.home.held_misses;
      bit held_during_snoop = 0;
      for (int n = 0; n <= round % 3; n++)
      ops.push_back(env.make(n, OP_ADD, SZ_D, {line, 6'(16 * n)}, {64'd0, rand64()}));
      env.home.wb_hold = 1;
      send_all(ops);
      wait_all(ops, 3000);
      env.cycles(round % 6);
      if (held(line)) env.home.force_queue.push_back(line);
      for (int i = 0; i < 24; i++) begin
        env.cycles(1);
        if (env.home.snp_out && env.vif.fau_home_wb_valid && env.vif.fau_home_wb.line == line)
          held_during_snoop = 1;
      end
      env.home.wb_hold = 0;
      wait_snoop_idle();
      env.cycles(20);
      if (held_during_snoop && env.home.held_misses > misses) corner_rounds++;
      if (held(line))
        tb_report::error($sformatf("PASSTHRU line %h still held after its release", line));
    end
    $display("INFO  %0d snoops answered miss while the write-back was held", corner_rounds);
    if (corner_rounds < 8)
      tb_report::error($sformatf("only %0d snoops met a line in release", corner_rounds));
    env.drain();
  endtask

  // snoop of a victim while the home refuses ReadOwn
  task snoop_evicting_blocked();
    int corner_rounds = 0;
    start();
    for (int round = 0; round < 16; round++) begin
      int set = 16 + round;
      tb_op o;
      longint readowns;
      longint deadline;
      bit found = 0;
      bit taken;
      line_t victim;
      for (int k = 0; k < 8; k++) touch(set_line(set, k));
      env.cycles(20);
      readowns = env.home.readowns;

      // hold the victim's first beat so that the snoop finds it EVICTING
      env.home.req_hold = 1;
      env.home.wb_hold = 1;
      o = env.make(1, OP_ADD, SZ_D, {set_line(set, 8), 6'd0}, 1);
      env.issue(o);
      deadline = tb_report::cycle + 200;
      while (!found && tb_report::cycle < deadline) begin
        env.cycles(1);
        for (int k = 0; k < 8; k++) begin
          if (env.vif.fau_home_wb_valid && env.vif.fau_home_wb.line == set_line(set, k)) begin
            found  = 1;
            victim = set_line(set, k);
          end
        end
      end
      if (!found)
        tb_report::error($sformatf("round %0d: no victim written back while ReadOwn was held", round
                         ));
      else env.home.force_queue.push_back(victim);
      env.cycles(2 + round % 8);
      taken = env.home.snp_out;
      env.home.wb_hold = 0;
      deadline = tb_report::cycle + 300;
      while (!snoop_idle() && tb_report::cycle < deadline) env.cycles(1);
      if (!snoop_idle())
        tb_report::error($sformatf(
                         "round %0d: snoop of the victim waits for the held ReadOwn", round));
      if (taken && !o.responded && env.home.readowns == readowns) corner_rounds++;
      env.home.req_hold = 0;
      wait_answer(o);
      wait_snoop_idle();
    end
    $display("INFO  %0d snoops taken while the victim was evicting and ReadOwn was held",
             corner_rounds);
    if (corner_rounds < 12)
      tb_report::error($sformatf("only %0d snoops met an evicting victim", corner_rounds));
    env.drain();
  endtask

  // CompAcks owed while the home refuses ReadOwn
  task compack_blocked_readown();
    tb_op first[$];
    tb_op second[$];
    longint base;
    longint deadline;
    start();
    base = env.home.readowns;
    for (int i = 0; i < 40; i++)
      first.push_back(env.make(i, OP_ADD, SZ_D, {owned_line(1000 + i), 6'd0}, 1));
    send_all(first);
    deadline = tb_report::cycle + 2000;
    while (env.home.readowns < base + 40 && tb_report::cycle < deadline) env.cycles(1);
    env.home.req_hold = 1;
    for (int i = 0; i < 40; i++)
      second.push_back(env.make(64 + i, OP_ADD, SZ_D, {owned_line(2000 + i), 6'd0}, 1));
    send_all(second);
    env.cycles(2000);
    foreach (first[i])
      if (!first[i].responded)
        tb_report::error($sformatf("%s: unanswered while ReadOwn was refused", first[i].describe()
                         ));
    $display("INFO  %0d CompAcks accepted while a ReadOwn was refused",
             env.home.acks_while_req_blocked);
    if (env.home.acks_while_req_blocked < ((NUM_TRACKERS < 20) ? NUM_TRACKERS : 20)) begin
      tb_report::error($sformatf(
                       "only %0d CompAcks met a refused ReadOwn", env.home.acks_while_req_blocked));
    end
    env.home.req_hold = 0;
    wait_all(second, 5000);
    env.drain();
  endtask

  task timed_snoop(line_t line, output longint latency);
    latency = -1;
    if (!held(line)) begin
      tb_report::error($sformatf("line %h not held for its snoop", line));
      return;
    end
    env.home.force_queue.push_back(line);
    env.cycles(1);
    wait_snoop_idle();
    latency = env.home.last_snoop_latency;
  endtask

  // every line-table entry but the reserved one in FILL, then snoops of idle lines
  task reserved_entry_fill();
    start();
    for (int round = 0; round < 2; round++) begin
      line_t first_line = owned_line(3000 + 2 * round);
      line_t second_line = owned_line(3001 + 2 * round);
      tb_op fills[$];
      tb_op late;
      longint latency;
      int waiting = 0;
      cfg.fill_latency = 60;
      touch(first_line);
      touch(second_line);
      env.cycles(20);
      cfg.fill_latency = 1500;
      for (int i = 0; i < NUM_LTE - 1; i++)
      fills.push_back(env.make(i, OP_ADD, SZ_D, {owned_line(4000 + 64 * round + i), 6'd0}, 1));
      send_all(fills);
      env.cycles(200);
      foreach (fills[i]) if (fills[i].sent && !fills[i].responded) waiting++;
      if (waiting != NUM_LTE - 1 || env.home.trk_line.num() != NUM_TRACKERS) begin
        tb_report::error($sformatf(
                         "%0d lines waiting for fills and %0d trackers busy at the snoop",
                         waiting,
                         env.home.trk_line.num()
                         ));
      end

      env.home.force_queue.push_back(first_line);
      env.cycles(1 + 2 * round);
      late = env.make(100, OP_ADD, SZ_D, {first_line, 6'd8}, 1);
      env.issue(late);
      wait_snoop_idle();
      latency = env.home.last_snoop_latency;
      $display("INFO  round %0d: snoop with a request behind it answered in %0d cycles", round,
               latency);
      if (latency > 32)
        tb_report::error($sformatf("snoop of an idle line answered after %0d cycles", latency));
      if (late.send_cycle > env.home.snp_start + latency)
        tb_report::error("request reached the unit after the snoop answer");

      timed_snoop(second_line, latency);
      $display("INFO  round %0d: next snoop answered in %0d cycles", round, latency);
      if (latency > 32)
        tb_report::error($sformatf("snoop after a queued request answered after %0d cycles", latency
                         ));
      fills.push_back(late);
      wait_all(fills, 8000);
    end
    cfg.fill_latency = 60;
    env.drain();
  endtask

  // snoop of an idle line and requests to it a few cycles apart
  task snoop_then_request();
    int crossed = 0;
    int round = 0;
    start();
    for (int kind = 0; kind < 3; kind++) begin
      for (int offset = -1; offset <= 3; offset++) begin
        for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
          line_t line = owned_line(5000 + round);
          tb_op ops[$];
          longint hits = env.home.hit_snoops;
          longint answer;
          round++;
          touch(line);
          env.cycles(repeat_index);
          case (kind)
            0: ops.push_back(env.make(7, OP_ADD, SZ_D, {line, 6'd8}, {64'd0, rand64()}));
            1: ops.push_back(env.make(7, OP_ADD, SZ_D, {line, 6'd8}, {64'd0, rand64()}, 0, 1));
            default: begin
              ops.push_back(env.make(7, OP_ADD, SZ_D, {line, 6'd8}, {64'd0, rand64()}, 0, 1));
              ops.push_back(env.make(7, OP_ADD, SZ_D, {line, 6'd8}, {64'd0, rand64()}));
              ops.push_back(env.make(7, OP_ADD, SZ_W, {line, 6'd16}, {64'd0, rand64()}, 0, 1));
            end
          endcase
          if (offset < 0) begin
            send_all(ops);
            env.cycles(1);
            env.home.force_queue.push_back(line);
          end else begin
            env.home.force_queue.push_back(line);
            env.cycles(offset);
            send_all(ops);
          end
          env.cycles(1);
          wait_snoop_idle();
          answer = env.home.snp_start + env.home.last_snoop_latency;
          wait_all(ops, 3000);
          if (env.home.hit_snoops > hits && ops[0].send_cycle >= env.home.snp_start && ops[0].send_cycle <= answer)
            crossed++;
        end
      end
    end
    $display("INFO  %0d of %0d requests reached the unit during a snoop hit", crossed, round);
    if (crossed < 20)
      tb_report::error($sformatf("only %0d requests met a snoop in flight", crossed));
    env.drain();
  endtask

  // eviction and re-request while the home's snoop of the line is unanswered
  task snoop_crossing_writeback();
    int crossed = 0;
    start();
    cfg.fill_latency = 4;
    for (int round = 0; round < 16; round++) begin
      int set = 32 + round;
      line_t victim = set_line(set, 0);
      tb_op ops[$];
      bit seen;
      longint deferred_before = env.home.fills_deferred;
      for (int k = 0; k < 8; k++) touch(set_line(set, k));
      env.cycles(20);
      ops.push_back(env.make(1, OP_ADD, SZ_D, {set_line(set, 8), 6'd0}, 1));
      send_all(ops);
      env.cycles(1 + round % 3);
      ops.push_back(env.make(2, OP_ADD, SZ_D, {victim, 6'd8}, 1));
      env.issue(ops[1]);
      wait_wb_valid(victim, 400, seen);
      if (seen && held(victim)) begin
        env.home.wb_hold = 1;
        env.home.snprsp_hold = 1;
        env.home.force_queue.push_back(victim);
        env.cycles(3);
        env.home.wb_hold = 0;
        env.cycles(8);
        env.home.snprsp_hold = 0;
      end
      wait_snoop_idle();
      wait_all(ops, 3000);
      if (env.home.fills_deferred > deferred_before) crossed++;
    end
    cfg.fill_latency = 60;
    $display("INFO  %0d rounds held a grant behind an unanswered snoop", crossed);
    if (crossed < 4)
      tb_report::error($sformatf("only %0d snoops crossed a write-back and a re-request", crossed));
    env.drain();
  endtask

  // snoops to rows in the bank of a hot counter
  task hot_row_bank();
    traffic_profile hot = new();
    traffic_profile other = new();
    longint worst = 0;
    start();
    hot.lines.push_back(owned_line(6000));
    hot.words = 1;
    hot.word_pct = 0;
    for (int j = 1; j < 16; j++) other.lines.push_back(owned_line(6000 + 2 * j));
    other.words = 1;
    other.word_pct = 0;
    foreach (other.lines[j]) touch(other.lines[j]);
    env.record_times = 1;
    env.add_requesters(32, 320, 4, hot);
    env.add_requesters(8, 60, 2, other, 100);
    env.cycles(600);
    for (int n = 0; n < 12; n++) begin
      line_t  line = other.lines[(n*7)%other.lines.size()];
      longint latency;
      longint hot_answers = 0;
      longint window_start;
      if (!held(line)) begin
        env.cycles(50);
        continue;
      end
      timed_snoop(line, latency);
      // the snooped line's banks take no new op during the snoop, so only the
      // cycles before it show whether the hot row was busy
      window_start = env.home.snp_start - 40;
      foreach (env.rsp_times[i]) begin
        if (env.rsp_times[i] >= window_start && env.rsp_times[i] < env.home.snp_start)
          hot_answers++;
      end
      if (latency > worst) worst = latency;
      if (hot_answers < 16) begin
        tb_report::error($sformatf(
                         "only %0d answers in the 40 cycles before a snoop, the hot row was not busy",
                         hot_answers
                         ));
      end
      env.cycles(100);
    end
    $display("INFO  worst snoop latency next to the hot row %0d", worst);
    if (worst == 0) tb_report::error("no snoop met the hot row");
    if (worst > 24)
      tb_report::error($sformatf(
                       "snoop answered after %0d cycles next to a hot row, limit 24", worst));
    env.wait_traffic();
    env.drain();
  endtask

  // response credits withheld with traffic in flight
  task egress_no_credit();
    traffic_profile p = lines_profile(128, 3);
    longint deadline;
    longint stalled_at;
    int in_flight = 0;
    p.opcodes = 16'h03ff;
    p.nr_pct  = 20;
    start();
    cfg.rsp_credit_pct = 0;
    env.add_requesters(32, 40, 8, p);
    deadline = tb_report::cycle + 5000;
    while (env.rsp_grants > 0 && tb_report::cycle < deadline) env.cycles(1);
    if (env.rsp_grants > 0) tb_report::error("response credits never ran out");
    stalled_at = env.responses;
    env.cycles(3000);
    foreach (env.outstanding[k]) if (env.outstanding[k].sent) in_flight++;
    $display("INFO  %0d requests waiting for response credits", in_flight);
    if (in_flight < NUM_ENTRIES * 25 / 32)
      tb_report::error($sformatf("only %0d requests in flight without credits", in_flight));
    if (env.responses != stalled_at) tb_report::error("responses sent without credits");
    cfg.rsp_credit_pct = 100;
    env.drain();
  endtask

  // one test that meets every response status
  task every_error_status();
    bit [47:0] good = 48'h8000_5100;
    bit [47:0] word = 48'h8000_5200;
    tb_op checks[$];
    fau_status_e wanted[$];
    tb_op probe;
    tb_op waiter;
    tb_op writer;
    tb_op extra;
    tb_op ops[$];
    bit seen[fau_status_e];
    fau_status_e all[$] = '{
        ST_OK,
        ST_RECHECK,
        ST_TIMEOUT,
        ST_RETRY,
        ST_ABORTED,
        ST_ERR_ALIGN,
        ST_ERR_REGION,
        ST_ERR_OPCODE,
        ST_ERR_BARRIER
    };
    start();

    // checks in order
    checks.push_back(env.make(3, OP_ADD, SZ_D, good, 5));
    wanted.push_back(ST_OK);
    checks.push_back(env.make(3, OP_ADD, SZ_D, good + 48'd4));
    wanted.push_back(ST_ERR_ALIGN);
    checks.push_back(env.make(3, OP_ADD, SZ_D, 48'h0000_a000_0000));
    wanted.push_back(ST_ERR_REGION);
    checks.push_back(env.make(3, fau_op_e'(4'd13), SZ_D, good));
    wanted.push_back(ST_ERR_OPCODE);
    checks.push_back(env.make(3, OP_ADD, SZ_D, 48'h0000_a000_0003));
    wanted.push_back(ST_ERR_ALIGN);
    checks.push_back(env.make(3, OP_BARRIER, SZ_D, 0, 0, 0, 0, barrier_aux(20, 0)));
    wanted.push_back(ST_ERR_BARRIER);
    checks.push_back(env.make(3, OP_BARRIER, SZ_D, 0, 0, 0, 0, barrier_aux(21, 300)));
    wanted.push_back(ST_ERR_BARRIER);
    foreach (checks[i]) begin
      send_wait(checks[i]);
      seen[checks[i].rsp_status] = 1;
      if (checks[i].rsp_status != wanted[i]) begin
        tb_report::error(
            $sformatf(
            "%s: status %0d, expected %0d", checks[i].describe(), checks[i].rsp_status, wanted[i]));
      end
    end

    // waiters
    probe = env.make(1, OP_ADD, SZ_D, word, 0);
    send_wait(probe);
    waiter = env.make(2, OP_WAITNE, SZ_D, word, probe.rsp_data, 0, 0, 200);
    send_wait(waiter);
    seen[waiter.rsp_status] = 1;
    if (waiter.rsp_status != ST_TIMEOUT)
      tb_report::error($sformatf("WAITNE with time-out answered %0d", waiter.rsp_status));
    waiter = env.make(2, OP_WAITNE, SZ_D, word, probe.rsp_data, 0, 0, 0);
    env.issue(waiter);
    env.cycles(200);
    wait_held(word[47:6]);
    env.home.force_queue.push_back(word[47:6]);
    wait_answer(waiter);
    seen[waiter.rsp_status] = 1;
    if (waiter.rsp_status != ST_RECHECK)
      tb_report::error($sformatf("WAITNE on a snooped line answered %0d", waiter.rsp_status));

    // barrier reset
    for (int i = 0; i < 3; i++)
      ops.push_back(env.make(i, OP_BARRIER, SZ_W, 0, 0, 0, 0, barrier_aux(21, 8)));
    send_all(ops);
    env.cycles(200);
    env.write_reg(12'h00c, 32'd21);
    wait_all(ops, 2000);
    foreach (ops[i]) begin
      seen[ops[i].rsp_status] = 1;
      if (ops[i].rsp_status != ST_ABORTED)
        tb_report::error($sformatf("reset barrier arrival answered %0d", ops[i].rsp_status));
    end

    // full wait table
    probe = env.make(1, OP_ADD, SZ_D, word, 0);
    send_wait(probe);
    ops.delete();
    for (int i = 0; i < NUM_WAITERS; i++)
      ops.push_back(env.make(i % 64, OP_WAITNE, SZ_D, word, probe.rsp_data, 0, 0, 0));
    send_all(ops);
    env.cycles(3000);
    extra = env.make(100, OP_WAITNE, SZ_D, word, probe.rsp_data, 0, 0, 0);
    send_wait(extra);
    seen[extra.rsp_status] = 1;
    if (extra.rsp_status != ST_RETRY)
      tb_report::error($sformatf("WAITNE in a full wait table answered %0d", extra.rsp_status));
    writer = env.make(101, OP_SWAP, SZ_D, word, probe.rsp_data + 128'd1);
    send_wait(writer);
    wait_all(ops, 5000);
    foreach (ops[i])
      if (ops[i].rsp_status != ST_OK)
        tb_report::error($sformatf("woken waiter answered %0d", ops[i].rsp_status));

    foreach (all[i])
      if (!seen.exists(all[i])) tb_report::error($sformatf("status %0d never seen", all[i]));
    env.drain();
  endtask

  // a parked waiter whose line is evicted by set-conflict traffic
  task waitne_evict();
    traffic_profile p = new();
    line_t line = set_line(24, 0);
    tb_op probe;
    tb_op waiter;
    longint deadline;
    int outs;
    start();
    probe = env.make(1, OP_ADD, SZ_D, {line, 6'd16}, 0);
    send_wait(probe);
    waiter = env.make(2, OP_WAITNE, SZ_D, {line, 6'd16}, probe.rsp_data, 0, 0, 0);
    env.issue(waiter);
    env.cycles(200);
    if (waiter.responded)
      tb_report::error($sformatf("WAITNE on an equal word answered %0d at once", waiter.rsp_status
                       ));
    outs = env.home.line_out_count.exists(line) ? env.home.line_out_count[line] : 0;
    for (int k = 1; k <= 16; k++) p.lines.push_back(set_line(24, k));
    p.words = 2;
    env.add_requesters(16, 200, 6, p, 10);
    deadline = tb_report::cycle + 20000;
    while (!waiter.responded && tb_report::cycle < deadline) env.cycles(1);
    if (!waiter.responded)
      tb_report::error("parked WAITNE never answered while its line was evicted");
    else if (waiter.rsp_status != ST_RECHECK)
      tb_report::error($sformatf("WAITNE on an evicted line answered %0d", waiter.rsp_status));
    if (!env.home.line_out_count.exists(line) || env.home.line_out_count[line] == outs) begin
      tb_report::error("the watched line was never evicted");
    end
    env.wait_traffic();
    env.drain();
  endtask

  // a producer's ADD.NR to a watched line wakes its waiter
  task merge_watched();
    start();
    for (int round = 0; round < 12; round++) begin
      bit [47:0] addr = {owned_line(7100 + round), 6'd24};
      bit [127:0] addend = {64'd0, rand64()} | 128'd1;
      tb_op probe = env.make(1, OP_ADD, SZ_D, addr, 0);
      tb_op waiter;
      tb_op producer;
      send_wait(probe);
      wait_held(addr[47:6]);
      waiter = env.make(2, OP_WAITNE, SZ_D, addr, probe.rsp_data, 0, 0, 0);
      env.issue(waiter);
      env.cycles(round < 4 ? 100 : round % 4);
      if (round < 4 && waiter.responded)
        tb_report::error("WAITNE on an equal word answered at once");
      producer = env.make(3, OP_ADD, SZ_D, addr, addend, 0, 1);
      send_wait(producer);
      wait_answer(waiter);
      if (waiter.rsp_status != ST_OK || waiter.rsp_data != ((probe.rsp_data + addend) & size_mask(
              SZ_D
          ))) begin
        tb_report::error($sformatf(
                         "round %0d: waiter answered %0d data %h, expected OK %h",
                         round,
                         waiter.rsp_status,
                         waiter.rsp_data,
                         (probe.rsp_data + addend) & size_mask(
                             SZ_D
                         )
                         ));
      end
    end
    env.drain();
  endtask

  // AMOADD, ADD.NR and AMOADD back to back on a line with a partial
  task merge_in_alu();
    start();
    for (int round = 0; round < 24; round++) begin
      bit [47:0] addr = {owned_line(7200 + round), 6'd32};
      bit [127:0] add[4];
      tb_op ops[4];
      tb_op probe = env.make(1, OP_ADD, SZ_D, addr, 0);
      bit [127:0] value;
      send_wait(probe);
      wait_held(addr[47:6]);
      foreach (add[i]) add[i] = {64'd0, rand64()};
      ops[0] = env.make(5, OP_ADD, SZ_D, addr, add[0], 0, 1);
      send_wait(ops[0]);
      env.cycles(5);
      ops[1] = env.make(5, OP_ADD, SZ_D, addr, add[1]);
      ops[2] = env.make(5, OP_ADD, SZ_D, addr, add[2], 0, 1);
      ops[3] = env.make(5, OP_ADD, SZ_D, addr, add[3]);
      env.issue(ops[1]);
      env.cycles(round % 3);
      env.issue(ops[2]);
      env.cycles(round / 3 % 3);
      env.issue(ops[3]);
      for (int i = 1; i < 4; i++) wait_answer(ops[i]);
      value = (probe.rsp_data + add[0]) & size_mask(SZ_D);
      if (ops[1].rsp_data != value)
        tb_report::error(
            $sformatf(
            "round %0d: first AMOADD returned %h, expected %h", round, ops[1].rsp_data, value));
      value = (value + add[1] + add[2]) & size_mask(SZ_D);
      if (ops[3].rsp_data != value)
        tb_report::error(
            $sformatf(
            "round %0d: second AMOADD returned %h, expected %h", round, ops[3].rsp_data, value));
    end
    env.drain();
  endtask

  function void expect_answer(tb_op o, fau_status_e status, bit [127:0] data, string what);
    if (!o.responded) return;
    if (o.rsp_status != status || o.rsp_data != data) begin
      tb_report::error($sformatf(
                       "%s: answered status %0d data %h, expected %0d %h (%s)",
                       what,
                       o.rsp_status,
                       o.rsp_data,
                       status,
                       data,
                       o.describe()
                       ));
    end
  endfunction

  function void expect_timeout(tb_op o, int timeout, string what);
    longint waited = o.rsp_cycle - o.send_cycle;
    expect_answer(o, ST_TIMEOUT, 0, what);
    if (o.responded && (waited < longint'(timeout) || waited > longint'(timeout) + 612))
      tb_report::error(
          $sformatf(
          "%s: time-out after %0d cycles, expected %0d to %0d", what, waited, timeout, timeout + 512
          ));
  endfunction

  // WAITNE.W on the two halves of one 8-byte word, with writes to either half
  task waitne_word();
    bit [47:0] addr = {owned_line(7500), 6'd16};
    bit [63:0] word;
    int timeout = 1500;
    tb_op probe;
    tb_op waiter;
    tb_op writer;
    cfg.snoop_permille = 0;
    start();
    word  = 64'(read_operand(env.home.memory(addr[47:6]), 16, 8));
    probe = env.make(1, OP_ADD, SZ_D, addr, 0);
    send_wait(probe);
    expect_answer(probe, ST_OK, 128'(word), "probe of the word");

    // differs at once
    for (int h = 0; h < 2; h++) begin
      bit [31:0] half = word[32*h+:32];
      waiter = env.make(2, OP_WAITNE, SZ_W, addr + 48'(4 * h), {96'd0, ~half});
      send_wait(waiter);
      expect_answer(waiter, ST_OK, 128'(half), $sformatf(
                    "WAITNE.W at +%0d on a different word", 4 * h));
    end

    // parked, woken by a write to its own half
    for (int h = 0; h < 2; h++) begin
      bit [31:0] half = word[32*h+:32];
      bit [31:0] fresh = half ^ ($urandom() | 32'd1);
      waiter = env.make(2, OP_WAITNE, SZ_W, addr + 48'(4 * h), {rand64(), 32'($urandom()), half});
      env.issue(waiter);
      env.cycles(200);
      if (waiter.responded)
        tb_report::error(
            $sformatf(
            "WAITNE.W at +%0d on an equal word answered %0d at once", 4 * h, waiter.rsp_status));
      writer = env.make(3, OP_SWAP, SZ_W, addr + 48'(4 * h), {96'd0, fresh});
      send_wait(writer);
      expect_answer(writer, ST_OK, 128'(half), "SWAP.W on the watched half");
      word[32*h+:32] = fresh;
      wait_answer(waiter);
      expect_answer(waiter, ST_OK, 128'(fresh), $sformatf("WAITNE.W at +%0d after its write", 4 * h
                    ));
    end

    // parked through writes to the other half, then woken by its own half or timed out
    for (int h = 0; h < 2; h++) begin
      int other = 1 - h;
      bit [31:0] half = word[32*h+:32];
      waiter = env.make(2, OP_WAITNE, SZ_W, addr + 48'(4 * h), {96'd0, half}, 0, 0,
                        h == 0 ? 32'd0 : 32'(timeout));
      env.issue(waiter);
      env.cycles(200);
      for (int k = 0; k < 3; k++) begin
        bit [31:0] value = $urandom();
        bit [63:0] after = word;
        case (k)
          0: begin
            writer = env.make(3, OP_SWAP, SZ_W, addr + 48'(4 * other), {96'd0, value});
            after[32*other+:32] = value;
          end
          1: begin
            writer = env.make(3, OP_ADD, SZ_W, addr + 48'(4 * other), {96'd0, value});
            after[32*other+:32] = word[32*other+:32] + value;
          end
          default: begin
            // a write of the whole word that leaves the watched half equal
            after[32*other+:32] = value;
            writer = env.make(3, OP_SWAP, SZ_D, addr, {64'd0, after});
          end
        endcase
        send_wait(writer);
        expect_answer(writer, ST_OK, k < 2 ? 128'(word[32*other+:32]) : 128'(word), $sformatf(
                      "write %0d to the other half", k));
        word = after;
      end
      env.cycles(100);
      if (waiter.responded && waiter.rsp_status == ST_OK)
        tb_report::error($sformatf("WAITNE.W at +%0d woken by writes to the other half", 4 * h));
      if (h == 0) begin
        bit [31:0] fresh = half ^ ($urandom() | 32'd1);
        if (waiter.responded)
          tb_report::error($sformatf(
                           "WAITNE.W at +0 answered %0d before its write", waiter.rsp_status));
        writer = env.make(3, OP_SWAP, SZ_W, addr, {96'd0, fresh});
        send_wait(writer);
        word[31:0] = fresh;
        wait_answer(waiter);
        expect_answer(waiter, ST_OK, 128'(fresh), "WAITNE.W at +0 after writes to both halves");
      end else begin
        wait_answer(waiter);
        expect_timeout(waiter, timeout, "WAITNE.W at +4 after writes to the other half");
      end
    end

    // plain time-out
    waiter = env.make(2, OP_WAITNE, SZ_W, addr, {96'd0, word[31:0]}, 0, 0, 32'd500);
    send_wait(waiter);
    expect_timeout(waiter, 500, "WAITNE.W at +0 with a time-out");

    probe = env.make(1, OP_ADD, SZ_D, addr, 0);
    send_wait(probe);
    expect_answer(probe, ST_OK, 128'(word), "final read of the word");
    env.drain();
  endtask

  // BARRIER.Q arrivals alone and mixed with the other sizes, which mean nothing to a barrier
  task barrier_quad();
    int parties = 8;
    int id = 17;
    tb_op ops[$];
    tb_op odd;
    start();
    for (int round = 0; round < 3; round++) begin
      ops.delete();
      for (int i = 0; i < parties; i++) begin
        fau_size_e size = round == 0 ? SZ_Q : fau_size_e'(2'((i + round) % 3));
        // alignment and region are not checked for a barrier
        bit [47:0] addr = round == 2 ? 48'(rand64()) : 48'd0;
        bit [127:0] a = {rand64(), rand64()};
        bit [127:0] b = {rand64(), rand64()};
        ops.push_back(env.make(i, OP_BARRIER, size, addr, a, b, 0, barrier_aux(id, parties)));
      end
      for (int i = 0; i < parties - 1; i++) env.issue(ops[i]);
      env.cycles(300);
      foreach (ops[i])
      if (ops[i].responded)
        tb_report::error($sformatf("barrier arrival answered early: %s", ops[i].describe()));
      if (round == 1) begin
        odd = env.make(40, OP_BARRIER, SZ_Q, 0, 0, 0, 0, barrier_aux(id, parties - 1));
        send_wait(odd);
        expect_answer(odd, ST_ERR_BARRIER, 0, "BARRIER.Q with a disagreeing count");
      end
      env.issue(ops[parties-1]);
      wait_all(ops, 5000);
      foreach (ops[i])
      expect_answer(ops[i], ST_OK, 128'(round), $sformatf("barrier round %0d", round));
    end

    // parked BARRIER.Q arrivals aborted by a barrier reset
    ops.delete();
    for (int i = 0; i < 3; i++)
      ops.push_back(env.make(i, OP_BARRIER, SZ_Q, 0, 0, 0, 0, barrier_aux(id, parties)));
    send_all(ops);
    env.cycles(300);
    env.write_reg(12'h00c, 32'(id));
    wait_all(ops, 2000);
    foreach (ops[i]) expect_answer(ops[i], ST_ABORTED, 0, "BARRIER.Q parked across a reset");

    ops.delete();
    for (int i = 0; i < 2; i++)
      ops.push_back(env.make(i, OP_BARRIER, SZ_Q, 0, 0, 0, 0, barrier_aux(id, 2)));
    send_all(ops);
    wait_all(ops, 2000);
    foreach (ops[i]) expect_answer(ops[i], ST_OK, 0, "first BARRIER.Q generation after a reset");

    odd = env.make(3, OP_BARRIER, SZ_Q, 0, 0, 0, 0, barrier_aux(id + 1, 0));
    send_wait(odd);
    expect_answer(odd, ST_ERR_BARRIER, 0, "BARRIER.Q with count 0");
    odd = env.make(3, OP_BARRIER, SZ_Q, 0, 0, 0, 1, barrier_aux(id + 1, 1));
    send_wait(odd);
    expect_answer(odd, ST_ERR_OPCODE, 0, "non-returning BARRIER.Q");
    odd = env.make(3, OP_BARRIER, SZ_Q, 48'h8000_0003, 0, 0, 0, barrier_aux(id + 1, 1));
    send_wait(odd);
    expect_answer(odd, ST_OK, 0, "BARRIER.Q with count 1");
    env.drain();
  endtask

  function bit [63:0] home_word(line_t line, int offset);
    return 64'(read_operand(env.home.memory(line), offset, 8));
  endfunction

  // a non-returning add to a resident line without queued ops, so that it can merge
  task merge_add(line_t line, output bit [63:0] addend);
    tb_op add;
    addend = rand64() | 64'd1;
    env.cycles(20);
    add = env.make(6, OP_ADD, SZ_D, {line, 6'd24}, {64'd0, addend}, 0, 1);
    send_wait(add);
    expect_answer(add, ST_OK, 0, "ADD.NR");
  endtask

  // Every way of a set takes an ADD.NR, or all but the way of a parked waiter, then further
  // lines of the set come in and each takes an ADD.NR in turn. Note that the unit may fold a
  // partial early (for example when every partial slot is taken), so a victim that took an
  // ADD.NR need not hold a partial when it is chosen. Its write-back is dirty with the sum
  // either way.
  task evict_merged_set(int set, int waiter_way, int rounds, output int merged_victims);
    bit    [63:0] expected [line_t];
    bit           merged   [line_t];
    line_t        resident [     $];
    line_t        watched;
    tb_op         waiter;
    bit    [63:0] addend;
    int           next = 0;
    merged_victims = 0;

    for (int k = 0; k < NUM_WAYS; k++) begin
      line_t line = set_line(set, next++);
      expected[line] = home_word(line, 24);
      touch(line);
      if (k == waiter_way) begin
        watched = line;
        waiter  = env.make(7, OP_WAITNE, SZ_D, {line, 6'd24}, {64'd0, expected[line]});
        env.issue(waiter);
        env.cycles(100);
        if (waiter.responded)
          tb_report::error($sformatf("WAITNE on an equal word answered %0d", waiter.rsp_status));
      end else begin
        merge_add(line, addend);
        expected[line] += addend;
        merged[line] = 1;
      end
      resident.push_back(line);
    end
    foreach (resident[i])
      if (count_of(env.home.line_out_count, resident[i]) > 0)
        tb_report::error($sformatf("line %h left the unit before its set was full", resident[i]));

    for (int round = 0; round < rounds; round++) begin
      line_t line = set_line(set, next++);
      int wb_before[line_t];
      line_t victim;
      bit found = 0;
      longint deadline;
      foreach (resident[i]) wb_before[resident[i]] = count_of(env.home.wb_count, resident[i]);
      expected[line] = home_word(line, 24);
      touch(line);
      deadline = tb_report::cycle + 500;
      while (!found && tb_report::cycle < deadline) begin
        foreach (resident[i]) begin
          if (!found && count_of(env.home.wb_count, resident[i]) > wb_before[resident[i]]) begin
            found  = 1;
            victim = resident[i];
          end
        end
        if (!found) env.cycles(1);
      end
      if (!found) begin
        tb_report::error($sformatf("set %0d round %0d: no line of the set written back", set, round
                         ));
        break;
      end

      if (merged.exists(victim)) begin
        merged_victims++;
        if (!env.home.wb_dirty_last[victim])
          tb_report::error($sformatf("line %h with a merged add written back clean", victim));
        else if (home_word(victim, 24) != expected[victim])
          tb_report::error($sformatf(
                           "line %h written back with %h, expected the folded sum %h",
                           victim,
                           home_word(
                               victim, 24
                           ),
                           expected[victim]
                           ));
        merged.delete(victim);
      end else if (waiter_way >= 0 && victim == watched) begin
        wait_answer(waiter);
        expect_answer(waiter, ST_RECHECK, 0, "WAITNE on an evicted line");
      end
      foreach (resident[i]) begin
        if (resident[i] == victim) begin
          resident.delete(i);
          break;
        end
      end

      merge_add(line, addend);
      expected[line] += addend;
      merged[line] = 1;
      resident.push_back(line);
    end
    tb_report::info($sformatf(
                    "set %0d: %0d victims written back after an ADD.NR", set, merged_victims));

    if (waiter_way >= 0 && !waiter.responded) begin
      tb_op wake = env.make(8, OP_ADD, SZ_D, {watched, 6'd24}, 1);
      send_wait(wake);
      expect_answer(wake, ST_OK, 128'(expected[watched]), "ADD on the watched word");
      expected[watched] += 1;
      wait_answer(waiter);
      expect_answer(waiter, ST_OK, 128'(expected[watched]), "WAITNE woken by an ADD");
    end

    // every line reads its sum, from a partial or from the home after the write-back
    foreach (expected[l]) begin
      tb_op o = env.make(5, OP_ADD, SZ_D, {l, 6'd24}, 0);
      send_wait(o);
      expect_answer(o, ST_OK, 128'(expected[l]), "read after merged adds");
    end
  endtask

  task evict_merged();
    int victims[3];
    cfg.snoop_permille = 0;
    start();
    evict_merged_set(50, -1, 4, victims[0]);
    evict_merged_set(51, NUM_WAYS - 1, 6, victims[1]);
    evict_merged_set(52, 0, 6, victims[2]);
    foreach (victims[i])
      if (victims[i] == 0)
        tb_report::error($sformatf("set %0d: no victim written back after an ADD.NR", 50 + i));
    env.drain();
  endtask

  // region change to OWNED while a PASSTHRU line waits for its write-back
  task apply_during_release();
    bit [47:0] base = 48'h0000_9300_0000;
    int corner_rounds = 0;
    start();
    setup_passthru(1, base);
    for (int round = 0; round < 6; round++) begin
      line_t line = line_t'(base >> 6) + line_t'(round * 5);
      bit [127:0] add[3];
      tb_op first;
      tb_op merged;
      tb_op check;
      bit seen;
      foreach (add[i]) add[i] = {64'd0, rand64()};
      env.home.wb_hold = 1;
      first = env.make(1, OP_ADD, SZ_D, {line, 6'd0}, add[0]);
      send_wait(first);
      wait_wb_valid(line, 200, seen);
      env.set_region(1, base, base + 48'hffff, MODE_OWNED);
      apply_done = 0;
      fork
        begin
          env.apply(16'h0002);
          apply_done = 1;
        end
      join_none
      env.cycles(20);
      merged = env.make(2, OP_ADD, SZ_D, {line, 6'd0}, add[1], 0, 1);
      env.issue(merged);
      env.cycles(100);
      if (seen && env.vif.fau_home_wb_valid && env.vif.fau_home_wb.line == line) corner_rounds++;
      env.home.wb_hold = 0;
      while (!apply_done) env.cycles(1);
      wait_answer(merged);
      check = env.make(3, OP_ADD, SZ_D, {line, 6'd0}, add[2]);
      send_wait(check);
      if (check.rsp_data != ((first.rsp_data + add[0] + add[1]) & size_mask(SZ_D))) begin
        tb_report::error(
            $sformatf("round %0d: ADD.NR behind the release lost, read %h", round, check.rsp_data));
      end
      env.set_region(1, base, base + 48'hffff, MODE_PASSTHRU);
      env.apply(16'h0002);
      env.cycles(50);
    end
    $display("INFO  %0d applies met a held write-back", corner_rounds);
    if (corner_rounds < 4)
      tb_report::error($sformatf("only %0d applies met a line in release", corner_rounds));
    env.drain();
  endtask

  // the last arrival of a generation and a barrier reset a few cycles apart
  task barrier_reset_release();
    int completed = 0;
    int aborted = 0;
    int close_rounds = 0;
    int parties = (NUM_WAITERS < 64) ? NUM_WAITERS : 64;
    start();
    for (int round = 0; round < 16; round++) begin
      tb_op parked[$];
      tb_op last;
      longint reset_cycle;
      int ok_count = 0;
      for (int i = 0; i < parties - 1; i++)
      parked.push_back(env.make(i, OP_BARRIER, SZ_W, 0, 0, 0, 0, barrier_aux(30, parties)));
      send_all(parked);
      env.cycles(300);
      last = env.make(parties - 1, OP_BARRIER, SZ_W, 0, 0, 0, 0, barrier_aux(30, parties));
      reset_done = 0;
      if ((round % 2) != 0) begin
        env.issue(last);
        env.cycles(round / 2);
      end
      fork
        begin
          env.write_reg(12'h00c, 32'd30);
          reset_done = 1;
        end
      join_none
      if ((round % 2) == 0) begin
        env.cycles(round / 2);
        env.issue(last);
      end
      while (!reset_done) env.cycles(1);
      reset_cycle = tb_report::cycle;
      wait_all(parked, 3000);
      env.cycles(50);
      if (last.send_cycle >= reset_cycle - 8 && last.send_cycle <= reset_cycle + 1) close_rounds++;
      foreach (parked[i]) if (parked[i].rsp_status == ST_OK) ok_count++;
      if (ok_count == parties - 1) begin
        completed++;
        if (!last.responded || last.rsp_status != ST_OK || last.rsp_data != 0) begin
          tb_report::error($sformatf(
                           "round %0d: generation completed but the last arrival answered %0d",
                           round,
                           last.rsp_status
                           ));
        end
        foreach (parked[i])
        if (parked[i].rsp_data != 0) tb_report::error("completed generation with a wrong number");
      end else if (ok_count == 0) begin
        aborted++;
        foreach (parked[i])
        if (parked[i].rsp_status != ST_ABORTED)
          tb_report::error($sformatf("round %0d: arrival answered %0d", round, parked[i].rsp_status
                           ));
        if (last.responded)
          tb_report::error(
              $sformatf("round %0d: arrival after the reset answered %0d", round, last.rsp_status));
        env.write_reg(12'h00c, 32'd30);
        wait_answer(last);
        if (last.rsp_status != ST_ABORTED)
          tb_report::error(
              $sformatf("round %0d: lone arrival answered %0d on reset", round, last.rsp_status));
      end else begin
        tb_report::error(
            $sformatf(
            "round %0d: %0d of %0d parked arrivals answered OK", round, ok_count, parties - 1));
      end
    end
    $display(
        "INFO  %0d generations completed, %0d aborted, %0d last arrivals within a few cycles of the reset",
        completed, aborted, close_rounds);
    if (close_rounds < 4 || completed == 0 || aborted == 0) begin
      tb_report::error($sformatf(
                       "%0d last arrivals met the reset, %0d completed, %0d aborted",
                       close_rounds,
                       completed,
                       aborted
                       ));
    end
    env.drain();
  endtask

  // a waiter times out while swaps that write back its own value keep arriving on its word
  task timeout_under_recheck();
    int timeout = 600;
    start();
    for (int round = 0; round < 4; round++) begin
      bit [47:0] addr = {owned_line(7300 + round), 6'd0};
      tb_op probe = env.make(1, OP_ADD, SZ_D, addr, 0);
      tb_op waiter;
      tb_op writes[$];
      int close = 0;
      send_wait(probe);
      waiter = env.make(2, OP_WAITNE, SZ_D, addr, probe.rsp_data, 0, 0, 32'(timeout));
      env.issue(waiter);
      env.cycles(timeout - 100 + 20 * round);
      while (!waiter.responded && tb_report::cycle < waiter.issue_cycle + longint'(timeout) + 700) begin
        tb_op o = env.make(10 + writes.size() % 16, OP_SWAP, SZ_D, addr, probe.rsp_data);
        env.issue(o);
        writes.push_back(o);
        env.cycles(2);
      end
      wait_answer(waiter);
      wait_all(writes, 3000);
      foreach (writes[i])
      if (writes[i].rsp_cycle + 8 >= waiter.rsp_cycle && writes[i].rsp_cycle <= waiter.rsp_cycle)
        close++;
      if (waiter.rsp_status != ST_TIMEOUT)
        tb_report::error($sformatf("round %0d: waiter answered %0d", round, waiter.rsp_status));
      else if (waiter.rsp_cycle - waiter.send_cycle < longint'(timeout)
               || waiter.rsp_cycle - waiter.send_cycle > longint'(timeout) + 612) begin
        tb_report::error(
            $sformatf(
            "round %0d: time-out after %0d cycles", round, waiter.rsp_cycle - waiter.send_cycle));
      end
      if (close == 0)
        tb_report::error($sformatf("round %0d: no write close to the time-out", round));
      env.cycles(100);
    end
    env.drain();
  endtask

  function int count_of(ref int counts[line_t], input line_t line);
    return counts.exists(line) ? counts[line] : 0;
  endfunction

  function bit [127:0] mismatch(line_t line, int offset);
    bit [127:0] value = env.guess(line, offset, 8);
    return {64'd0, ~value[63:0]};
  endfunction

  // a CAS.D that fails owns the line without changing it
  task failing_cas(line_t line, int offset, int rid, output tb_op cas);
    cas =
        env.make(rid, OP_CAS, SZ_D, {line, 6'(offset)}, mismatch(line, offset), {64'd0, rand64()});
    send_wait(cas);
    if (cas.responded && cas.rsp_data == cas.flit.payload[127:0]) begin
      tb_report::error($sformatf("line %h: CAS compare matched, the line was changed", line));
    end
  endtask

  task clean_merge(line_t line, int rid, output tb_op add, output bit held_through);
    tb_op cas;
    int   outs;
    failing_cas(line, 0, rid, cas);
    wait_held(line);
    outs = count_of(env.home.line_out_count, line);

    // let the line's entry retire first, because an add to a line with an entry never merges
    env.cycles(20);
    add = env.make(rid, OP_ADD, SZ_D, {line, 6'd24}, {64'd0, rand64()} | 128'd1, 0, 1);
    send_wait(add);
    held_through = count_of(env.home.line_out_count, line) == outs;
  endtask

  // the first write-back after the last op must be dirty, or clean for the control line
  function int check_written_back(line_t line, int outs_at_last_op, bit changed);
    int outs = count_of(env.home.wb_count, line);
    if (outs == outs_at_last_op) return 0;
    if (outs > outs_at_last_op + 1 || count_of(env.home.snoop_hit_count, line) > 0) begin
      tb_report::error($sformatf("line %h left the unit more than once", line));
    end else if (env.home.wb_dirty_last[line] != changed) begin
      tb_report::error($sformatf(
                       "line %h written back with dirty %0d after %s",
                       line,
                       env.home.wb_dirty_last[line],
                       changed ? "a merged add" : "a failing CAS alone"
                       ));
    end
    return 1;
  endfunction

  // a control line with only a failing CAS is evicted first and must come back clean,
  // which shows that the merged lines were clean when their adds arrived
  task clean_merge_set(int set, bit fold);
    line_t control = set_line(set, 0);
    line_t merged[$];
    int outs_at_last[$];
    tb_op cas;
    int control_outs;
    int corners = 0;

    failing_cas(control, 0, 1, cas);
    wait_held(control);
    control_outs = count_of(env.home.wb_count, control);

    for (int k = 1; k < 64 && corners < 12; k++) begin
      line_t line = set_line(set, k);
      tb_op add;
      bit held_through;
      int outs;
      clean_merge(line, 2 + k % 8, add, held_through);
      outs = count_of(env.home.line_out_count, line);
      if (fold) failing_cas(line, 24, 2 + k % 8, cas);
      if (held_through && count_of(env.home.line_out_count, line) == outs) begin
        merged.push_back(line);
        outs_at_last.push_back(count_of(env.home.wb_count, line));
      end
      env.cycles(10);

      corners = 0;
      foreach (merged[i]) if (count_of(env.home.wb_count, merged[i]) > outs_at_last[i]) corners++;
    end

    corners = 0;
    foreach (merged[i]) corners += check_written_back(merged[i], outs_at_last[i], 1);
    tb_report::info($sformatf(
                    "set %0d: %0d of %0d lines with a merged add written back after it",
                    set,
                    corners,
                    merged.size()
                    ));
    if (check_written_back(control, control_outs, 0) == 0)
      tb_report::error("control line never evicted");
    if (corners < 12)
      tb_report::error($sformatf("set %0d: only %0d merged lines written back", set, corners));
  endtask

  task clean_merge_evict();
    cfg.snoop_permille = 0;
    start();
    clean_merge_set(13, 0);
    env.drain();
  endtask

  // the second failing CAS folds the partial into the line before it compares
  task clean_merge_fold();
    cfg.snoop_permille = 0;
    start();
    clean_merge_set(29, 1);
    env.drain();
  endtask

  task clean_merge_snoop();
    int corners = 0;
    cfg.snoop_permille = 0;
    start();
    for (int round = 0; round < 16; round++) begin
      line_t line = owned_line(7400 + round);
      tb_op add;
      bit held_through;
      int outs;
      int hits;
      clean_merge(line, 1 + round % 4, add, held_through);
      outs = count_of(env.home.line_out_count, line);
      hits = count_of(env.home.snoop_hit_count, line);
      env.cycles(round % 4 * 3);
      if (!held(line)) begin
        tb_report::error($sformatf("line %h not held after its merged add", line));
        continue;
      end
      env.home.force_queue.push_back(line);
      env.cycles(1);
      wait_snoop_idle();
      if (!held_through) tb_report::error($sformatf("line %h left the unit before its add", line));
      else if (count_of(
              env.home.snoop_hit_count, line
          ) != hits + 1 || count_of(
              env.home.line_out_count, line
          ) != outs + 1) begin
        tb_report::error($sformatf("line %h did not leave by one snoop hit after its add", line));
      end else begin
        corners++;
      end
    end
    tb_report::info($sformatf("%0d lines snooped right after a merged add", corners));
    env.drain();
  endtask

  // an operation of a made-up history on line 0
  function tb_op history_op(int id, fau_op_e opcode, fau_size_e size, int offset, bit [127:0] a,
                            bit [127:0] b, longint issued);
    tb_op o = env.make(id, opcode, size, 48'(offset), a, b);
    o.id = id;
    o.requester = id;
    o.line = 0;
    o.offset = offset;
    o.nbytes = size_bytes(size);
    o.expected = ST_OK;
    o.line_op = 1;
    o.issue_cycle = issued;
    return o;
  endfunction

  function void answer(line_model model, tb_op o, longint cycle, bit [127:0] data);
    o.responded  = 1;
    o.rsp_cycle  = cycle;
    o.rsp_status = ST_OK;
    o.rsp_data   = data;
    model.response(o);
  endfunction

  // Histories of one line, each fed to a line model of its own. In the legal ones an
  // operation is answered after a later one that it precedes.
  function bit history_accepted(int kind);
    line_model          model = new(0, cfg);
    line_data_t         fill = {8{rand64()}};
    bit         [127:0] low = read_operand(fill, 0, 8);
    bit         [127:0] word = read_operand(fill, 8, 8);
    bit         [127:0] other = ~word & size_mask(SZ_D);
    bit         [127:0] addend = {64'd0, rand64()} | 128'd1;
    bit         [127:0] sum = (word + addend) & size_mask(SZ_D);
    line_data_t         after = write_operand(fill, 8, 8, sum);
    tb_op               ops                                     [3];
    int                 replays = line_model::replays;
    string              search;

    model.silent = 1;
    model.line_in(fill);
    case (kind)
      // a waiter or a failing CAS that reads the word before an add
      0, 1: begin
        if (kind == 0) ops[0] = history_op(1, OP_WAITNE, SZ_D, 8, other, 0, 10);
        else ops[0] = history_op(1, OP_CAS, SZ_D, 8, other, addend, 10);
        ops[1] = history_op(2, OP_ADD, SZ_D, 8, addend, 0, 11);
        foreach (ops[i]) if (ops[i] != null) model.add_op(ops[i]);
        answer(model, ops[1], 20, word);
        answer(model, ops[0], 25, word);
      end
      // two adds that cancel out before a third, which only the exact search follows
      2: begin
        ops[0] = history_op(1, OP_ADD, SZ_D, 8, other, 0, 10);
        ops[1] = history_op(2, OP_ADD, SZ_D, 8, (~other + 128'd1) & size_mask(SZ_D), 0, 11);
        ops[2] = history_op(3, OP_ADD, SZ_D, 8, addend, 0, 12);
        foreach (ops[i]) model.add_op(ops[i]);
        answer(model, ops[2], 20, word);
        answer(model, ops[0], 25, word);
        answer(model, ops[1], 26, (word + other) & size_mask(SZ_D));
      end
      // a swap of the low word, a failing CAS.Q over both words, then an add
      3: begin
        ops[0] = history_op(1, OP_SWAP, SZ_D, 0, addend, 0, 10);
        ops[1] = history_op(2, OP_CAS, SZ_Q, 0, ~{word[63:0], addend[63:0]}, 0, 11);
        ops[2] = history_op(3, OP_ADD, SZ_D, 8, addend, 0, 12);
        foreach (ops[i]) model.add_op(ops[i]);
        answer(model, ops[2], 20, word);
        answer(model, ops[0], 21, low);
        answer(model, ops[1], 25, {word[63:0], addend[63:0]});
        after = write_operand(after, 0, 8, addend);
      end
      // a waiter issued after the add was answered reads the word from before it
      4: begin
        ops[1] = history_op(2, OP_ADD, SZ_D, 8, addend, 0, 10);
        model.add_op(ops[1]);
        answer(model, ops[1], 20, word);
        ops[0] = history_op(1, OP_WAITNE, SZ_D, 8, other, 0, 21);
        model.add_op(ops[0]);
        answer(model, ops[0], 25, word);
      end
      // two adds that both read the word before either
      5: begin
        ops[0] = history_op(1, OP_ADD, SZ_D, 8, addend, 0, 10);
        ops[1] = history_op(2, OP_ADD, SZ_D, 8, addend + 128'd1, 0, 11);
        foreach (ops[i]) if (ops[i] != null) model.add_op(ops[i]);
        answer(model, ops[1], 20, word);
        answer(model, ops[0], 25, word);
      end
      // legal answers, but the line comes back without the add
      default: begin
        ops[0] = history_op(1, OP_CAS, SZ_D, 8, other, addend, 10);
        ops[1] = history_op(2, OP_ADD, SZ_D, 8, addend, 0, 11);
        foreach (ops[i]) if (ops[i] != null) model.add_op(ops[i]);
        answer(model, ops[1], 20, word);
        answer(model, ops[0], 25, word);
        after = fill;
      end
    endcase
    model.line_out(after, 30, 31);
    void'(model.final_check());
    search = line_model::replays > replays ? "exact" : "fast";
    if (model.failed) begin
      tb_report::info($sformatf(
                      "history %0d rejected by the %s search: %s", kind, search, model.failure));
    end else begin
      tb_report::info($sformatf("history %0d accepted by the %s search", kind, search));
    end
    return !model.failed;
  endfunction

  // the reference model on made-up histories, legal and illegal
  function void check_reference_model();
    for (int kind = 0; kind < 7; kind++) begin
      bit legal = kind < 4;
      if (history_accepted(kind) != legal) begin
        tb_report::error(
            $sformatf(
            "reference model %s history %0d", legal ? "rejected legal" : "accepted illegal", kind));
      end
    end
  endfunction

  // A parked waiter woken by a swap reads the word before a later add and is answered
  // after it. The check of the reference model comes first.
  task late_no_effect_answer();
    int built = 0;
    int rounds = 0;
    check_reference_model();
    start();
    for (int gap = 6; gap < 14; gap++) begin
      for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
        bit [47:0] addr = {owned_line(7500 + rounds), 6'd8};
        bit [127:0] fresh = {64'd0, rand64()};
        bit [127:0] addend = {64'd0, rand64()} | 128'd1;
        bit [127:0] value;
        tb_op probe = env.make(1, OP_ADD, SZ_D, addr, 0);
        tb_op waiter;
        tb_op swap;
        tb_op add;
        rounds++;
        send_wait(probe);
        wait_held(addr[47:6]);
        value  = probe.rsp_data;
        waiter = env.make(2, OP_WAITNE, SZ_D, addr, value, 0, 0, 0);
        env.issue(waiter);
        env.cycles(100);
        if (waiter.responded) tb_report::error("WAITNE on an equal word answered at once");

        swap = env.make(3, OP_SWAP, SZ_D, addr, fresh);
        add  = env.make(4, OP_ADD, SZ_D, addr, addend);
        env.issue(swap);
        while (!swap.sent) env.cycles(1);
        env.cycles(gap);
        env.issue(add);
        wait_answer(swap);
        wait_answer(add);
        wait_answer(waiter);
        if (swap.rsp_data != value || add.rsp_data != fresh) begin
          tb_report::error(
              $sformatf("round %0d: swap read %h, add read %h", rounds, swap.rsp_data, add.rsp_data
              ));
        end
        if (waiter.rsp_status != ST_OK || (waiter.rsp_data != fresh
            && waiter.rsp_data != ((fresh + addend) & size_mask(
                SZ_D
            )))) begin
          tb_report::error(
              $sformatf(
              "round %0d: waiter answered %0d data %h", rounds, waiter.rsp_status, waiter.rsp_data
              ));
        end
        if (waiter.rsp_data == fresh && waiter.rsp_cycle > add.rsp_cycle) built++;
        tb_report::info($sformatf(
                        "gap %0d: swap sent %0d, add sent %0d answered %0d, waiter %0d %s",
                        gap,
                        swap.send_cycle,
                        add.send_cycle,
                        add.rsp_cycle,
                        waiter.rsp_cycle,
                        waiter.rsp_data == fresh ? "before" : "after"
                        ));
      end
    end
    tb_report::info(
        $sformatf("%0d of %0d waiters read before the add and were answered after it", built, rounds
        ));
    if (built < 3)
      tb_report::error("fewer than three waiters read before the add and was answered after it");
    env.drain();
  endtask

  // snoop of a victim while every tracker waits for a fill that the home holds
  task snoop_evicting_no_tracker();
    int     rounds = NUM_SETS - NUM_TRACKERS < 6 ? NUM_SETS - NUM_TRACKERS : 6;
    int     corner_rounds = 0;
    longint worst = 0;
    start();
    for (int round = 0; round < rounds; round++) begin
      int     set = NUM_SETS - 1 - round;
      tb_op   waiting                    [$];
      tb_op   miss;
      line_t  victim;
      bit     found = 0;
      bit     early;
      longint deadline;
      longint asked;
      longint misses;
      longint hits;
      longint latency;
      int     busy;

      for (int k = 0; k < NUM_WAYS; k++) touch(set_line(set, k));
      env.cycles(20);

      // every tracker waits for its fill
      env.home.fill_hold = 1;
      for (int i = 0; i < NUM_TRACKERS; i++) begin
        waiting.push_back(env.make(10 + i, OP_ADD, SZ_D, {set_line(i, 20 + round), 6'd0}, 1));
      end
      send_all(waiting);
      deadline = tb_report::cycle + 2000;
      while (env.home.trk_line.num() < NUM_TRACKERS && tb_report::cycle < deadline) env.cycles(1);
      busy = env.home.trk_line.num();
      if (busy != NUM_TRACKERS)
        tb_report::error($sformatf("round %0d: %0d trackers busy", round, busy));

      // a miss in the full set makes a victim, whose write-back the home holds
      env.home.wb_hold = 1;
      miss = env.make(1, OP_ADD, SZ_D, {set_line(set, NUM_WAYS), 6'd0}, 1);
      env.issue(miss);
      deadline = tb_report::cycle + 300;
      while (!found && tb_report::cycle < deadline) begin
        env.cycles(1);
        for (int k = 0; k < NUM_WAYS; k++) begin
          if (env.vif.fau_home_wb_valid && env.vif.fau_home_wb.line == set_line(set, k)) begin
            found  = 1;
            victim = set_line(set, k);
          end
        end
      end
      if (!found) begin
        tb_report::error($sformatf("round %0d: no victim while every tracker was busy", round));
        env.home.wb_hold   = 0;
        env.home.fill_hold = 0;
        continue;
      end

      // snoop the victim and let its write-back go a few cycles later
      misses = env.home.held_misses;
      hits   = env.home.hit_snoops;
      asked  = tb_report::cycle;
      env.home.force_queue.push_back(victim);
      env.cycles(1);
      if (env.home.snp_line != victim || env.home.snp_start < asked) begin
        tb_report::error($sformatf("round %0d: victim %h not snooped", round, victim));
      end
      deadline = env.home.snp_start + 2 * round + 7;
      while (tb_report::cycle < deadline) env.cycles(1);
      env.home.wb_hold = 0;
      deadline = env.home.snp_start + 40;
      while (!snoop_idle() && tb_report::cycle < deadline) env.cycles(1);
      busy    = env.home.trk_line.num();
      latency = env.home.last_snoop_latency;
      early   = env.home.held_misses == misses + 1;
      if (!snoop_idle()) begin
        tb_report::error($sformatf("round %0d: snoop of victim %h unanswered", round, victim));
      end else begin
        tb_report::info($sformatf(
                        "round %0d: victim %h answered %s%s in %0d cycles, %0d trackers busy",
                        round,
                        victim,
                        env.home.hit_snoops == hits ? "miss" : "hit",
                        early ? " before its write-back" : "",
                        latency,
                        busy
                        ));
        if (latency > worst) worst = latency;
        if (env.home.hit_snoops != hits) begin
          tb_report::error($sformatf("round %0d: snoop of victim %h answered hit", round, victim));
        end
        if (latency > 24) begin
          tb_report::error($sformatf("round %0d: snoop answered after %0d cycles", round, latency));
        end
        if (early && busy == NUM_TRACKERS && !miss.responded) corner_rounds++;
      end

      env.home.fill_hold = 0;
      waiting.push_back(miss);
      wait_all(waiting, 3000);
      wait_snoop_idle();
    end
    tb_report::info($sformatf(
                    "%0d of %0d victims answered miss with every tracker busy, worst %0d",
                    corner_rounds,
                    rounds,
                    worst
                    ));
    if (corner_rounds < rounds)
      tb_report::error("not every round met a victim with every tracker busy");
    env.drain();
  endtask

  // align with the testbench's cycle count, which advances at the falling edge
  task wait_cycle(longint cycle);
    #1;
    while (tb_report::cycle < cycle) begin
      @(negedge env.vif.clk);
      #1;
    end
  endtask

  function void issue_at(tb_op o, longint cycle);
    o.not_before = cycle;
    env.issue(o);
  endfunction

  function void expect_sent(tb_op o, longint cycle, string what);
    if (!o.sent || o.send_cycle != cycle)
      tb_report::error(
          $sformatf("%s: accepted in cycle %0d, wanted %0d", what, o.sent ? o.send_cycle : -1, cycle
          ));
  endfunction

  // The waiter parks, then two writes 1 to 10 cycles apart change its word and restore it. The
  // last kind gives the waiter a time-out, which must not win over the first write.
  task write_undo_round(int kind, int gap, inout int missed);
    string kinds[5] = '{"XOR.D", "ADD.D.NR", "SWAP.D", "XOR.W", "XOR.D with a time-out"};
    bit [47:0] addr = {owned_line(7600 + kind), kind == 3 ? 6'd20 : 6'd0};
    fau_size_e size = kind == 3 ? SZ_W : SZ_D;
    string what = $sformatf("%s, second write %0d cycles after the first", kinds[kind], gap + 1);
    int timeout = kind == 4 ? 150 : 0;
    int limit = kind == 4 ? 800 : 200;
    tb_op probe = env.make(1, OP_ADD, size, addr, 0);
    tb_op waiter;
    tb_op writes[2];
    bit [127:0] value;
    bit [127:0] away;
    longint at;
    longint deadline;

    send_wait(probe);
    wait_held(addr[47:6]);
    value  = probe.rsp_data;
    waiter = env.make(2, OP_WAITNE, size, addr, value, 0, 0, 32'(timeout));
    env.issue(waiter);
    while (!waiter.sent) env.cycles(1);
    env.cycles(30);
    if (waiter.responded)
      tb_report::error(
          $sformatf("%s: WAITNE on an equal word answered %0d at once", what, waiter.rsp_status));

    case (kind)
      0, 4: begin
        writes[0] = env.make(3, OP_XOR, SZ_D, addr, 1);
        writes[1] = env.make(4, OP_XOR, SZ_D, addr, 1);
      end
      1: begin
        writes[0] = env.make(3, OP_ADD, SZ_D, addr, 1, 0, 1);
        writes[1] = env.make(4, OP_ADD, SZ_D, addr, size_mask(SZ_D), 0, 1);
      end
      2: begin
        away = value ^ ({64'd0, rand64()} | 128'd1);
        writes[0] = env.make(3, OP_SWAP, SZ_D, addr, away);
        writes[1] = env.make(4, OP_SWAP, SZ_D, addr, value);
      end
      default: begin
        writes[0] = env.make(3, OP_XOR, SZ_W, addr, 1);
        writes[1] = env.make(4, OP_XOR, SZ_W, addr, 1);
      end
    endcase
    wait_cycle(tb_report::cycle);
    at = tb_report::cycle + 2;
    issue_at(writes[0], at);
    issue_at(writes[1], at + 1 + gap);
    wait_answer(writes[0]);
    wait_answer(writes[1]);
    expect_sent(writes[0], at, {what, ", first write"});
    expect_sent(writes[1], at + 1 + gap, {what, ", second write"});

    deadline = tb_report::cycle + longint'(limit);
    while (!waiter.responded && tb_report::cycle < deadline) env.cycles(1);
    if (!waiter.responded) begin
      missed++;
      tb_report::error($sformatf(
                       "%s: WAITNE unanswered %0d cycles after a write changed its word %h and another restored it",
                       what,
                       limit,
                       value
                       ));
      // a third write that leaves the word changed wakes it, so that the rounds go on
      send_wait(env.make(3, OP_XOR, size, addr, 2));
      wait_answer(waiter);
    end
    if (waiter.responded && (waiter.rsp_status != ST_OK || waiter.rsp_data == value)) begin
      missed++;
      tb_report::error($sformatf(
                       "%s: WAITNE answered %0d data %h, expected OK with a word other than %h",
                       what,
                       waiter.rsp_status,
                       waiter.rsp_data,
                       value
                       ));
    end
  endtask

  task waitne_write_undo();
    int missed = 0;
    start();
    for (int kind = 0; kind < 5; kind++) begin
      for (int gap = 0; gap < 10; gap++) write_undo_round(kind, gap, missed);
    end
    tb_report::info($sformatf("%0d of 50 waiters missed a change that a second write undid", missed
                    ));
    env.drain();
  endtask

  // A waiter is woken by two ADD.D.NR of 1 accepted back to back on its word, which the unit
  // may merge. In the first four rounds the waiter parks 100 cycles before the adds, in the
  // next eight the adds follow it by 1 to 4 cycles. In the last 48 rounds a snoop of the line
  // or the waiter's time-out falls close to the adds, so RECHECK or TIMEOUT can be a correct
  // answer, and the scoreboard decides from the answers of the adds whether it was.
  task waitne_nr_adds();
    int answers[string];
    cfg.snoop_permille   = 0;
    cfg.agent_modify_pct = 0;
    start();
    for (int round = 0; round < 60; round++) begin
      bit [47:0] addr = {owned_line(7800 + round), 6'd40};
      bit [63:0] word = home_word(addr[47:6], 40);
      bit [63:0] once = word + 64'd1;
      bit [63:0] twice = word + 64'd2;
      bit snoop = round >= 12 && round % 2 == 0;
      bit timed = round >= 12 && round % 2 == 1;
      int sweep = (round - 12) / 2;
      int timeout = timed ? 100 : 0;
      int gap = round < 4 ? 100 : snoop ? 30 : timed ? 1 + sweep * sweep : round % 4;
      string what = $sformatf("round %0d, adds %0d cycles after the waiter", round, gap + 1);
      tb_op probe = env.make(1, OP_ADD, SZ_D, addr, 0);
      tb_op waiter = env.make(2, OP_WAITNE, SZ_D, addr, 128'(word), 0, 0, 32'(timeout));
      tb_op adds[2];
      tb_op check;
      longint at;

      send_wait(probe);
      expect_answer(probe, ST_OK, 128'(word), {what, ", probe"});
      wait_held(addr[47:6]);

      foreach (adds[i]) adds[i] = env.make(3, OP_ADD, SZ_D, addr, 1, 0, 1);
      wait_cycle(tb_report::cycle);
      at = tb_report::cycle + 2;
      issue_at(waiter, at);
      foreach (adds[i]) issue_at(adds[i], at + 1 + gap);
      if (round < 4) begin
        wait_cycle(at + gap);
        if (waiter.responded)
          tb_report::error($sformatf(
                           "%s: WAITNE on an equal word answered %0d", what, waiter.rsp_status));
      end

      // the snoop is asked for 12 cycles before to 34 cycles after the first add
      if (snoop) begin
        wait_cycle(at + 1 + gap + 2 * sweep - 12);
        env.home.force_queue.push_back(addr[47:6]);
      end
      foreach (adds[i]) wait_answer(adds[i]);
      wait_answer(waiter);
      expect_sent(waiter, at, {what, ", waiter"});
      expect_sent(adds[0], at + 1 + gap, {what, ", first add"});
      expect_sent(adds[1], at + 2 + gap, {what, ", second add"});
      foreach (adds[i]) expect_answer(adds[i], ST_OK, 0, $sformatf("%s, add %0d", what, i));

      if (timed && waiter.rsp_status == ST_TIMEOUT) begin
        expect_timeout(waiter, timeout, what);
      end else if (waiter.responded && !(snoop && waiter.rsp_status == ST_RECHECK)
          && (waiter.rsp_status != ST_OK
          || (waiter.rsp_data != 128'(once) && waiter.rsp_data != 128'(twice)))) begin
        tb_report::error($sformatf(
                         "%s: WAITNE answered %0d data %h, expected OK %h or %h",
                         what,
                         waiter.rsp_status,
                         waiter.rsp_data,
                         once,
                         twice
                         ));
      end
      if (waiter.responded) begin
        string kind = snoop ? "snoop" : timed ? "time-out" : "plain";
        kind = $sformatf("%s %0d", kind, waiter.rsp_status);
        answers[kind] = answers.exists(kind) ? answers[kind] + 1 : 1;
      end
      check = env.make(1, OP_ADD, SZ_D, addr, 0);
      send_wait(check);
      expect_answer(check, ST_OK, 128'(twice), {what, ", read after the adds"});
      wait_snoop_idle();
    end

    foreach (answers[kind])
      tb_report::info($sformatf("%0d waiters of %s rounds", answers[kind], kind));
    if (!answers.exists("snoop 0") || !answers.exists("snoop 1"))
      tb_report::error("the snoop rounds did not give both OK and RECHECK");
    if (!answers.exists("time-out 0") || !answers.exists("time-out 2"))
      tb_report::error("the time-out rounds did not give both OK and TIMEOUT");
    env.drain();
  endtask

  function bit line_left(line_t line, int outs);
    return count_of(env.home.line_out_count, line) != outs;
  endfunction

  // A request to region 2 is accepted 1 to 4 cycles before the APPLY write that disables the
  // region or changes its mode, then random traffic meets applies.
  task accepted_before_apply();
    string kinds[3] = '{"disable", "OWNED to PASSTHRU", "PASSTHRU to OWNED"};
    bit [47:0] base = 48'h0000_9500_0000;
    bit [47:0] limit = base + 48'hffff;
    fau_mode_e first_mode[3] = '{MODE_OWNED, MODE_OWNED, MODE_PASSTHRU};
    traffic_profile p = new();
    start();
    for (int kind = 0; kind < 3; kind++) begin
      for (int offset = 1; offset <= 4; offset++) begin
        line_t line = line_t'(base >> 6) + line_t'(8 * kind + offset);
        string what = $sformatf("%s, APPLY %0d cycles after acceptance", kinds[kind], offset);
        tb_op add = env.make(1, OP_ADD, SZ_D, {line, 6'd8}, {64'd0, rand64()});
        longint at;
        int outs = count_of(env.home.line_out_count, line);
        longint deadline;

        env.set_region(2, base, limit, first_mode[kind]);
        env.apply(16'h0004);
        case (kind)
          0: env.set_region(2, base, limit, MODE_OWNED, 0);
          1: env.set_region(2, base, limit, MODE_PASSTHRU);
          default: env.set_region(2, base, limit, MODE_OWNED);
        endcase

        wait_cycle(tb_report::cycle);
        at = tb_report::cycle + 4;
        issue_at(add, at);
        wait_cycle(at + offset - 2);
        env.write_reg(12'h008, 32'h4);
        expect_sent(add, at, what);
        if (env.apply_write_cycle != at + offset)
          tb_report::error(
              $sformatf(
              "%s: APPLY written in cycle %0d, wanted %0d", what, env.apply_write_cycle, at + offset
              ));
        env.wait_apply();
        wait_answer(add);
        if (add.rsp_status != ST_OK)
          tb_report::error(
              $sformatf(
              "%s: answered %0d under the table it was accepted with", what, add.rsp_status));

        // the line stays in OWNED and leaves in PASSTHRU
        if (kind == 1) begin
          env.cycles(200);
          if (line_left(line, outs) || !held(line))
            tb_report::error($sformatf("%s: OWNED line %h left the unit", what, line));
        end else if (kind == 2) begin
          deadline = tb_report::cycle + 1000;
          while (!line_left(line, outs) && tb_report::cycle < deadline) env.cycles(1);
          if (!line_left(line, outs))
            tb_report::error($sformatf("%s: PASSTHRU line %h never released", what, line));
        end
      end
    end
    read_reg_expect(12'h018, 32'h0, "LOG_COUNT after the directed rounds");

    for (int i = 0; i < 16; i++) p.lines.push_back(line_t'(base >> 6) + line_t'(64 + 3 * i));
    p.opcodes = 16'h03ff;
    p.nr_pct  = 20;
    env.set_region(2, base, limit, MODE_OWNED);
    env.apply(16'h0004);
    env.add_requesters(8, 150, 4, p, 20);
    for (int k = 0; k < 6; k++) begin
      env.cycles(150 + $urandom_range(100));
      case (k % 3)
        0: env.set_region(2, base, limit, MODE_OWNED, 0);
        1: env.set_region(2, base, limit, MODE_PASSTHRU);
        default: env.set_region(2, base, limit, MODE_OWNED);
      endcase
      env.apply(16'h0004);
    end
    env.wait_traffic();
    env.drain();
  endtask

  // fill beats that belong to no ReadOwn, logged with the tracker in tag bits 5:0 and the
  // beat in tag bit 6
  task log_fill_tracker_tag();
    fau_fill_t beats[2];
    longint deadline;
    start();
    env.cycles(100);
    read_reg_expect(12'h018, 32'h0, "LOG_COUNT before the stray beats");
    beats[0].trk  = TRK_W'(NUM_TRACKERS - 1);
    beats[0].beat = 1'b1;
    beats[0].data = {rand64(), rand64(), rand64(), rand64()};
    beats[1].trk  = TRK_W'(NUM_TRACKERS - 2);
    beats[1].beat = 1'b0;
    beats[1].data = {rand64(), rand64(), rand64(), rand64()};
    foreach (beats[i]) begin
      if (env.home.trk_line.exists(int'(beats[i].trk)))
        tb_report::error($sformatf("tracker %0d has a ReadOwn outstanding", beats[i].trk));
      env.home.stray_beats.push_back(beats[i]);
    end
    deadline = tb_report::cycle + 200;
    while (env.home.stray_taken < 2 && tb_report::cycle < deadline) env.cycles(1);
    if (env.home.stray_taken < 2)
      tb_report::error($sformatf("only %0d stray fill beats taken", env.home.stray_taken));
    env.cycles(20);

    read_reg_expect(12'h018, 32'h2, "LOG_COUNT after two stray fill beats");
    foreach (beats[i]) begin
      bit [7:0] tag = {1'b0, beats[i].beat, 6'(beats[i].trk)};
      bit [31:0] info = {tag, 8'd0, 6'd0, 2'd0, 4'd0, 4'(ST_LOG_FILL)};
      string what = $sformatf("tracker %0d beat %0d", beats[i].trk, beats[i].beat);
      read_reg_expect(12'h020, info, {"LOG_INFO of ", what});
      read_reg_expect(12'h024, 32'h0, {"LOG_ADDR_LO of ", what});
      read_reg_expect(12'h028, 32'h0, {"LOG_ADDR_HI of ", what});
      env.write_reg(12'h01c, 32'h1);
    end
    read_reg_expect(12'h018, 32'h0, "LOG_COUNT after popping");

    // the unit goes on
    for (int i = 0; i < 4; i++)
      send_wait(env.make(i, OP_ADD, SZ_D, {owned_line(7700 + i), 6'd0}, 1));
    env.drain();
  endtask

  // Every tracker waits for its fill. A few of them get a beat 1 ahead of their fill, in the
  // first round ahead of every fill and in the second just ahead of their own, and a second
  // beat 0 between the beats of their fill.
  task stray_fill_outstanding();
    start();
    for (int round = 0; round < 2; round++) begin
      int            picks    [$];
      int            targets  [$];
      bit            chosen   [int];
      tb_op          ops      [$];
      int            first;
      int            strays;
      longint        deadline;
      bit     [31:0] count;

      if (round == 0) picks = '{0, NUM_TRACKERS / 3, 2 * NUM_TRACKERS / 3, NUM_TRACKERS - 1};
      else picks = '{1, $urandom_range(NUM_TRACKERS - 1), NUM_TRACKERS - 2, NUM_TRACKERS - 1};
      foreach (picks[k]) begin
        if (!chosen.exists(picks[k])) targets.push_back(picks[k]);
        chosen[picks[k]] = 1;
      end
      read_reg_expect(12'h018, 32'h0, $sformatf("round %0d: LOG_COUNT before the strays", round));

      // two operations on each line, one in each half
      env.home.fill_hold = 1;
      for (int i = 0; i < NUM_TRACKERS; i++) begin
        bit [47:0] addr = {owned_line(9000 + 64 * round + i), 6'd0};
        ops.push_back(env.make(i, OP_ADD, SZ_D, addr + 48'd8, {64'd0, rand64()}));
        ops.push_back(env.make(i, OP_XOR, SZ_D, addr + 48'd40, {64'd0, rand64()}));
      end
      send_all(ops);
      deadline = tb_report::cycle + 2000;
      while (env.home.trk_line.num() < NUM_TRACKERS && tb_report::cycle < deadline) env.cycles(1);
      if (env.home.trk_line.num() != NUM_TRACKERS)
        tb_report::error($sformatf("round %0d: %0d trackers busy", round, env.home.trk_line.num()));

      first = env.home.stray_takes.size();
      foreach (targets[k]) begin
        fau_fill_t ahead;
        fau_fill_t between;
        if (!env.home.trk_line.exists(targets[k]))
          tb_report::error($sformatf("round %0d: tracker %0d has no ReadOwn", round, targets[k]));
        ahead.trk = TRK_W'(targets[k]);
        ahead.beat = 1'b1;
        ahead.data = {rand64(), rand64(), rand64(), rand64()};
        between.trk = TRK_W'(targets[k]);
        between.beat = 1'b0;
        between.data = {rand64(), rand64(), rand64(), rand64()};
        if (round == 0) env.home.stray_beats.push_back(ahead);
        else env.home.strays_ahead.push_back(ahead);
        env.home.strays_between.push_back(between);
      end
      strays = 2 * targets.size();
      env.home.fill_hold = 0;
      wait_all(ops, 5000);
      deadline = tb_report::cycle + 200;
      while (env.home.stray_takes.size() < first + strays && tb_report::cycle < deadline) begin
        env.cycles(1);
      end
      if (env.home.stray_takes.size() != first + strays) begin
        tb_report::error($sformatf(
                         "round %0d: %0d of %0d stray fill beats taken",
                         round,
                         env.home.stray_takes.size() - first,
                         strays
                         ));
      end
      env.cycles(20);

      // the log in the order the beats were taken
      env.read_reg(12'h018, count);
      if (count != 32'(strays)) begin
        tb_report::error(
            $sformatf(
            "round %0d: LOG_COUNT read %h after %0d stray fill beats", round, count, strays));
      end
      for (int i = first; i < env.home.stray_takes.size(); i++) begin
        stray_take_t take = env.home.stray_takes[i];
        bit [7:0] tag = {1'b0, take.beat.beat, 6'(take.beat.trk)};
        bit [31:0] info = {tag, 8'd0, 6'd0, 2'd0, 4'd0, 4'(ST_LOG_FILL)};
        bit [47:0] addr = {take.line, 6'd0};
        string what = $sformatf(
            "round %0d, tracker %0d beat %0d", round, take.beat.trk, take.beat.beat
        );
        if (!take.outstanding) tb_report::error({what, ": taken with no ReadOwn outstanding"});
        read_reg_expect(12'h020, info, {"LOG_INFO of ", what});
        read_reg_expect(12'h024, addr[31:0], {"LOG_ADDR_LO of ", what});
        read_reg_expect(12'h028, {16'd0, addr[47:32]}, {"LOG_ADDR_HI of ", what});
        env.write_reg(12'h01c, 32'h1);
      end
      read_reg_expect(12'h018, 32'h0, $sformatf("round %0d: LOG_COUNT after popping", round));
    end
    env.drain();
  endtask

  // waited words of snoop_no_credit_waiters: D at byte 0, D at byte 8 and W at byte 20
  function int waited_offset(int word);
    return word == 0 ? 0 : word == 1 ? 8 : 20;
  endfunction

  function fau_size_e waited_size(int word);
    return word == 2 ? SZ_W : SZ_D;
  endfunction

  function bit [47:0] waited_addr(line_t line, int word);
    return {line, 6'(waited_offset(word))};
  endfunction

  function bit [127:0] waited_word(line_data_t data, int word);
    return read_operand(data, waited_offset(word), size_bytes(waited_size(word)));
  endfunction

  function int waiters_on(int word);
    return word == 0 ? 2 : 1;
  endfunction

  // SWAP.D, XOR.D or ADD.W.NR, each of which moves the word away from its value
  function tb_op waited_write(int rid, line_t line, int word, bit [127:0] value,
                              output bit [127:0] changed);
    bit [127:0] flip = {64'd0, rand64() | 64'd1};
    bit [ 47:0] addr = waited_addr(line, word);
    case (word)
      0: begin
        changed = value ^ flip;
        return env.make(rid, OP_SWAP, SZ_D, addr, changed);
      end
      1: begin
        changed = value ^ flip;
        return env.make(rid, OP_XOR, SZ_D, addr, flip);
      end
      default: begin
        changed = (value + 128'd1) & size_mask(SZ_W);
        return env.make(rid, OP_ADD, SZ_W, addr, 128'd1, 0, 1);
      end
    endcase
  endfunction

  task wait_sent(tb_op ops[$], int limit);
    longint deadline = tb_report::cycle + longint'(limit);
    foreach (ops[i]) begin
      while (!ops[i].sent && tb_report::cycle < deadline) env.cycles(1);
      if (!ops[i].sent) begin
        tb_report::error($sformatf("%s: never sent", ops[i].describe()));
        return;
      end
    end
  endtask

  // snoop a held line and wait up to 200 cycles for its last answer beat
  task snoop_in_budget(line_t line, inout longint worst, output bit stuck);
    longint asked = tb_report::cycle;
    longint deadline;
    longint latency;
    stuck = 0;
    if (!held(line)) begin
      tb_report::error($sformatf("line %h not held for its snoop", line));
      return;
    end
    env.home.force_queue.push_back(line);
    while (env.home.force_queue.size() > 0 && tb_report::cycle < asked + 10) env.cycles(1);
    if (env.home.snp_line != line || env.home.snp_start <= asked) begin
      tb_report::error($sformatf("line %h not snooped", line));
      return;
    end

    deadline = env.home.snp_start + 200;
    while (!snoop_idle() && tb_report::cycle < deadline) env.cycles(1);
    if (!snoop_idle()) begin
      tb_report::error($sformatf(
                       "snoop of line %h unanswered 200 cycles after it was offered, with no response credit",
                       line
                       ));
      stuck = 1;
      return;
    end
    latency = env.home.last_snoop_latency;
    tb_report::info($sformatf("snoop of line %h answered in %0d cycles", line, latency));
    if (latency > worst) worst = latency;
    if (latency > 24)
      tb_report::error($sformatf(
                       "snoop of line %h answered after %0d cycles with no response credit, limit 24",
                       line,
                       latency
                       ));
  endtask

  // Response credits are withheld while writes wake waiters parked on six lines, so that the
  // wake buffers fill and later writes of those lines wait in the event queue. Snoops of the
  // six lines, an eviction of a watched line and snoops of two more watched lines must still be
  // answered. Once the credits return, a waiter must be answered OK with the word its write
  // left if its line left after that write, else RECHECK.
  task snoop_no_credit_waiters();
    int                 evict_set = 40;
    line_t              line            [WAITED_LINES];
    bit         [127:0] value           [WAITED_LINES] [3];
    bit         [127:0] changed         [WAITED_LINES] [3];
    bit                 left            [WAITED_LINES];
    line_data_t         left_data       [WAITED_LINES];
    line_t              set_lines       [    NUM_WAYS];
    bit         [127:0] set_value       [    NUM_WAYS];
    bit                 set_left        [    NUM_WAYS];
    int                 set_outs        [    NUM_WAYS];
    tb_op               probes          [           $];
    tb_op               filler          [           $];
    tb_op               waiters         [           $];
    int                 waiter_line     [           $];
    int                 waiter_word     [           $];
    tb_op               writes          [           $];
    tb_op               late            [           $];
    int                 order           [           $];
    tb_op               miss;
    int                 victim = -1;
    int                 changed_out = 0;
    longint             worst = 0;
    longint             responses_at;
    longint             deadline;
    bit                 stuck = 0;

    cfg.agent_modify_pct = 0;
    start();
    foreach (line[i]) line[i] = owned_line(8000 + i);
    foreach (set_lines[k]) set_lines[k] = set_line(evict_set, k);

    // credits withheld, the probes then a filler spend those the unit holds
    cfg.rsp_credit_pct = 0;
    env.cycles(2);
    foreach (line[i]) begin
      for (int word = 0; word < 3; word++) begin
        probes.push_back(env.make(1, OP_ADD, waited_size(word), waited_addr(line[i], word), 0));
      end
    end
    foreach (set_lines[k]) probes.push_back(env.make(1, OP_ADD, SZ_D, {set_lines[k], 6'd0}, 0));
    if (env.rsp_grants < probes.size())
      tb_report::error($sformatf(
                       "only %0d response credits for %0d probes", env.rsp_grants, probes.size()));
    send_all(probes);
    wait_all(probes, 5000);
    foreach (line[i]) begin
      for (int word = 0; word < 3; word++) value[i][word] = probes[3*i+word].rsp_data;
    end
    foreach (set_lines[k]) set_value[k] = probes[3*WAITED_LINES+k].rsp_data;

    deadline = tb_report::cycle + 20000;
    while (env.rsp_grants > 0 && tb_report::cycle < deadline) begin
      int batch = env.rsp_grants < 16 ? env.rsp_grants : 16;
      filler.delete();
      for (int n = 0; n < batch; n++) begin
        filler.push_back(env.make(2, OP_ADD, SZ_D, {owned_line(8030), 6'(8 * (n % 8))}, 1));
      end
      send_all(filler);
      wait_all(filler, 5000);
    end
    if (env.rsp_grants > 0) tb_report::error("response credits never ran out");
    responses_at = env.responses;

    // waiters on every word, then on each line of the set
    foreach (line[i]) begin
      for (int word = 0; word < 3; word++) begin
        for (int n = 0; n < waiters_on(word); n++) begin
          int rid = 20 + waiters.size();
          bit [47:0] addr = waited_addr(line[i], word);
          waiters.push_back(env.make(rid, OP_WAITNE, waited_size(word), addr, value[i][word]));
          waiter_line.push_back(i);
          waiter_word.push_back(word);
        end
      end
    end
    foreach (set_lines[k]) begin
      int rid = 20 + waiters.size();
      waiters.push_back(env.make(rid, OP_WAITNE, SZ_D, {set_lines[k], 6'd0}, set_value[k]));
      waiter_line.push_back(WAITED_LINES + k);
      waiter_word.push_back(0);
    end
    send_all(waiters);
    wait_sent(waiters, 2000);
    env.cycles(100);

    // four writes take the wake buffers
    for (int i = 0; i < 4; i++)
      writes.push_back(waited_write(60 + 3 * i, line[i], 0, value[i][0], changed[i][0]));
    send_all(writes);
    wait_sent(writes, 2000);
    env.cycles(60);

    // the others wait behind them, the first words of the last two lines first
    for (int i = 4; i < WAITED_LINES; i++)
      late.push_back(waited_write(60 + 3 * i, line[i], 0, value[i][0], changed[i][0]));
    send_all(late);
    wait_sent(late, 2000);
    foreach (late[n]) writes.push_back(late[n]);
    late.delete();
    foreach (line[i]) begin
      for (int word = 1; word < 3; word++) begin
        int rid = 60 + 3 * i + word;
        late.push_back(waited_write(rid, line[i], word, value[i][word], changed[i][word]));
      end
    end
    send_all(late);
    wait_sent(late, 2000);
    foreach (late[n]) writes.push_back(late[n]);
    env.cycles(200);

    // snoops, the last two lines first
    for (int i = 4; i < WAITED_LINES; i++) order.push_back(i);
    for (int i = 0; i < 4; i++) order.push_back(i);
    foreach (order[n]) begin
      int i = order[n];
      int outs = count_of(env.home.line_out_count, line[i]);
      snoop_in_budget(line[i], worst, stuck);
      if (stuck) break;
      left[i] = count_of(env.home.line_out_count, line[i]) != outs;
      if (left[i]) left_data[i] = env.home.memory(line[i]);
    end

    // a miss in a set whose every way is watched evicts a watched line
    foreach (set_lines[k]) set_outs[k] = count_of(env.home.line_out_count, set_lines[k]);
    if (!stuck) begin
      miss = env.make(9, OP_ADD, SZ_D, {set_line(evict_set, NUM_WAYS), 6'd0}, 1);
      env.issue(miss);
      deadline = tb_report::cycle + 1000;
      while (victim < 0 && tb_report::cycle < deadline) begin
        env.cycles(1);
        foreach (set_lines[k])
        if (count_of(env.home.line_out_count, set_lines[k]) != set_outs[k]) victim = k;
      end
      if (victim < 0) begin
        tb_report::error($sformatf(
                         "no watched line of set %0d written back within 1000 cycles with no response credit",
                         evict_set
                         ));
      end else begin
        int snooped = 0;
        tb_report::info($sformatf("watched line %h evicted", set_lines[victim]));
        foreach (set_lines[k]) begin
          if (k == victim || snooped == 2 || stuck || !held(set_lines[k])) continue;
          snoop_in_budget(set_lines[k], worst, stuck);
          snooped++;
        end
        if (snooped < 2) tb_report::error("fewer than two watched lines of the set snooped");
      end
    end
    foreach (set_lines[k]) begin
      set_left[k] = count_of(env.home.line_out_count, set_lines[k]) != set_outs[k];
    end
    if (env.responses != responses_at) tb_report::error("responses sent without credits");

    // with fewer than five changed words out, the four wake buffers were never all taken
    foreach (line[i]) begin
      for (int word = 0; word < 3; word++) begin
        if (left[i] && waited_word(left_data[i], word) == changed[i][word]) changed_out++;
      end
    end
    tb_report::info($sformatf(
                    "%0d changed words left the unit with no response credit, worst snoop %0d cycles",
                    changed_out,
                    worst
                    ));
    if (!stuck && changed_out < 5)
      tb_report::error(
          $sformatf(
          "only %0d changed words left the unit, so no loss met a blocked queue", changed_out));

    // Credits back, then a write wakes each waiter of the set still parked. Lines that left
    // take no write, because bringing one back would evict another with its waiter.
    cfg.rsp_credit_pct = 100;
    foreach (set_lines[k]) begin
      tb_op o;
      if (set_left[k]) continue;
      o = env.make(80 + k, OP_XOR, SZ_D, {set_lines[k], 6'd0}, 1);
      env.issue(o);
      writes.push_back(o);
    end
    if (miss != null) writes.push_back(miss);
    wait_all(waiters, 20000);
    wait_all(writes, 20000);

    foreach (waiters[w]) begin
      tb_op          o = waiters[w];
      int            i = waiter_line[w];
      int            word = waiter_word[w];
      bit    [127:0] found;
      string         what;
      if (i >= WAITED_LINES) begin
        what = $sformatf("waiter on set line %h", set_lines[i-WAITED_LINES]);
        if (set_left[i-WAITED_LINES]) expect_answer(o, ST_RECHECK, 0, what);
        else expect_answer(o, ST_OK, set_value[i-WAITED_LINES] ^ 128'd1, what);
        continue;
      end
      what = $sformatf("waiter on line %h byte %0d", line[i], waited_offset(word));
      if (!left[i]) begin
        // not snooped, so either answer can be right
        if (o.rsp_status != ST_RECHECK) expect_answer(o, ST_OK, changed[i][word], what);
        continue;
      end
      found = waited_word(left_data[i], word);
      if (found == changed[i][word]) expect_answer(o, ST_OK, changed[i][word], what);
      else if (found == value[i][word]) expect_answer(o, ST_RECHECK, 0, what);
      else
        tb_report::error($sformatf(
                         "%s: line left with the word %h, neither %h nor %h",
                         what,
                         found,
                         value[i][word],
                         changed[i][word]
                         ));
    end
    env.drain();
  endtask

  function bit all_sent(tb_op ops[$]);
    foreach (ops[i]) if (!ops[i].sent) return 0;
    return 1;
  endfunction

  function bit [31:0] half_of(bit [63:0] value, int word);
    return value[32*(word%2)+:32];
  endfunction

  // A waiter parked on states[0], and states[1] to states[last] are the writes of its 8-byte
  // word that took effect before its line left, or so far if the line stayed.
  function int first_change(tb_op o, bit [63:0] states[$], int last);
    int word = o.offset / 4;
    for (int h = 1; h <= last; h++) begin
      if (half_of(states[h], word) != half_of(states[0], word)) return h;
    end
    return -1;
  endfunction

  function void check_waiter(tb_op o, bit [63:0] states[$], int last, bit line_left, string what);
    int word = o.offset / 4;
    int first = first_change(o, states, last);
    bit found = 0;
    if (first < 0) begin
      if (line_left ? (!o.responded || o.rsp_status != ST_RECHECK) : o.responded)
        tb_report::error($sformatf(
                         "%s: %s answered %0d with %h, but no write changed its word",
                         what,
                         o.describe(),
                         o.responded ? o.rsp_status : -1,
                         o.rsp_data
                         ));
      return;
    end
    for (int h = first; h <= last; h++) found |= o.rsp_data == {96'd0, half_of(states[h], word)};
    if (!o.responded || o.rsp_status != ST_OK || !found) begin
      bit [31:0] changed = half_of(states[first], word);
      tb_report::error($sformatf(
                       "%s: %s answered %0d with %h, but write %0d of its 8-byte word changed it to %h before the line left",
                       what,
                       o.describe(),
                       o.responded ? o.rsp_status : -1,
                       o.rsp_data,
                       first,
                       changed
                       ));
    end
  endfunction

  // The snooped line, index 0 of the set, has per_word waiters on each of its 4-byte words
  // and the other seven lines one on each. A burst of writes, two in three to the snooped
  // line, is accepted one per cycle from cycle at, and the snoop is offered in cycle
  // at + delay. The testbench knows every word after every write, so the line's data at the
  // snoop tells how many of its writes took effect before it left.
  task snoop_waiters_round(int set, int delay, int per_word, int hold, output longint latency);
    localparam int BURST = 24;
    line_t lines[8];
    bit [63:0] history[8][8][$];
    int outs[8];
    tb_op setup[$];
    tb_op waiters[$];
    tb_op burst[$];
    int burst_line[$];
    int burst_word[$];
    int burst_step[$];
    int order[$];
    int taken = -1;
    line_data_t left;
    longint at;
    longint deadline;
    int woken = 0;
    int unsigned credit_pct = cfg.rsp_credit_pct;
    tb_op probe;
    string what = $sformatf("set %0d, %0d per word", set, per_word);

    if (hold > 0) what = {what, ", no response credit"};
    what = $sformatf("%s, snoop %0d cycles after the first write", what, delay);
    latency = -1;
    foreach (lines[k]) lines[k] = set_line(set, k);

    // known words, then the waiters behind them
    foreach (lines[k]) begin
      for (int j = 0; j < 8; j++) begin
        bit [47:0] addr = {lines[k], 6'(8 * j)};
        history[k][j].push_back(rand64());
        setup.push_back(env.make(k, OP_SWAP, SZ_D, addr, {64'd0, history[k][j][0]}));
      end
    end
    send_all(setup);
    wait_all(setup, 5000);
    foreach (lines[k]) begin
      for (int w = 0; w < 16; w++) begin
        bit [ 47:0] addr = {lines[k], 6'(4 * w)};
        bit [127:0] value = {96'd0, half_of(history[k][w/2][0], w)};
        repeat (k == 0 ? per_word : 1) begin
          waiters.push_back(env.make(16 + waiters.size() % 128, OP_WAITNE, SZ_W, addr, value));
        end
      end
    end
    send_all(waiters);
    deadline = tb_report::cycle + 2000;
    while (!all_sent(waiters) && tb_report::cycle < deadline) env.cycles(1);
    // every waiter of the line has read its word once the probe behind them is answered
    probe = env.make(15, OP_ADD, SZ_D, {lines[0], 6'd0}, 0);
    env.issue(probe);
    wait_answer(probe);
    if (probe.rsp_data != {64'd0, history[0][0][0]})
      tb_report::error(
          $sformatf("%s: probe answered %h, expected %h", what, probe.rsp_data, history[0][0][0]));
    foreach (waiters[i]) begin
      if (waiters[i].responded)
        tb_report::error($sformatf(
                         "%s: %s answered %0d before any write",
                         what,
                         waiters[i].describe(),
                         waiters[i].rsp_status
                         ));
    end
    foreach (lines[k]) begin
      wait_held(lines[k]);
      outs[k] = count_of(env.home.line_out_count, lines[k]);
    end

    // SWAP, XOR and ADD change both halves of their 8-byte word, XOR.W one
    for (int i = 0; i < BURST; i++) begin
      int k = (i % 3 == 2) ? 1 + (i / 3) % 7 : 0;
      int j = (i % 3 == 2) ? (set + i / 3) % 8 : (i - i / 3) % 8;
      bit [47:0] addr = {lines[k], 6'(8 * j)};
      bit [63:0] a = {32'($urandom_range(1000, 1)), $urandom() | 32'd1};
      bit [63:0] previous = history[k][j][$];
      case (i % 5)
        0: begin
          burst.push_back(env.make(250, OP_SWAP, SZ_D, addr, {64'd0, previous ^ a}));
          history[k][j].push_back(previous ^ a);
        end
        1: begin
          burst.push_back(env.make(250, OP_XOR, SZ_D, addr, {64'd0, a}, 0, 1));
          history[k][j].push_back(previous ^ a);
        end
        2, 3: begin
          burst.push_back(env.make(250, OP_ADD, SZ_D, addr, {64'd0, a}, 0, i % 5 == 3));
          history[k][j].push_back(previous + a);
        end
        default: begin
          int lane = 4 * (i % 2);
          burst.push_back(env.make(250, OP_XOR, SZ_W, addr + 48'(lane), {96'd0, a[31:0]}));
          history[k][j].push_back(previous ^ (64'(a[31:0]) << (32 * (i % 2))));
        end
      endcase
      burst_line.push_back(k);
      burst_word.push_back(j);
      burst_step.push_back(history[k][j].size() - 2);
      if (k == 0) order.push_back(j);
    end

    // the unit spends its response credits on a line of another set, and the burst finds
    // none for hold cycles
    if (hold > 0) begin
      line_t spare = owned_line(8000 + (set + 32) % NUM_SETS);
      tb_op spend[$];
      int held_credits;
      cfg.rsp_credit_pct = 0;
      env.cycles(2);
      held_credits = env.rsp_grants;
      for (int i = 0; i < held_credits; i++) begin
        spend.push_back(env.make(200 + i % 32, OP_ADD, SZ_D, {spare, 6'd8}, 0));
      end
      send_all(spend);
      wait_all(spend, 3000);
    end

    deadline = tb_report::cycle + 2000;
    while (env.req_credits < NUM_ENTRIES && tb_report::cycle < deadline) env.cycles(1);
    wait_cycle(tb_report::cycle);
    at = tb_report::cycle + 3;
    foreach (burst[i]) issue_at(burst[i], 64'(at + i));
    if (hold > 0) begin
      fork
        begin
          wait_cycle(at + 64'(hold));
          cfg.rsp_credit_pct = credit_pct;
        end
      join_none
    end
    wait_cycle(at + 64'(delay) - 1);
    env.home.force_queue.push_back(lines[0]);
    wait_cycle(at + 64'(delay));
    if (env.home.snp_line != lines[0] || env.home.snp_start != at + 64'(delay)) begin
      tb_report::error($sformatf(
                       "%s: snoop of line %h offered in cycle %0d, wanted %0d",
                       what,
                       lines[0],
                       env.home.snp_start,
                       at + 64'(delay)
                       ));
    end
    wait_snoop_idle();
    latency = env.home.snp_start + env.home.last_snoop_latency - env.home.snp_accept;
    if (count_of(env.home.line_out_count, lines[0]) != outs[0] + 1)
      tb_report::error($sformatf("%s: snoop of line %h was no hit", what, lines[0]));
    if (latency > 24)
      tb_report::error($sformatf(
                       "%s: snoop answered %0d cycles after acceptance, limit 24", what, latency));

    // the prefix of the line's writes that its data shows
    left = env.home.memory(lines[0]);
    for (int n = 0; n <= order.size() && taken < 0; n++) begin
      int steps[8] = '{default: 0};
      line_data_t words;
      for (int m = 0; m < n; m++) steps[order[m]]++;
      foreach (steps[j]) words[64*j+:64] = history[0][j][steps[j]];
      if (words == left) taken = n;
    end
    if (taken < 0)
      tb_report::error(
          $sformatf(
          "%s: line %h left with %h, which no prefix of its writes gives", what, lines[0], left));

    wait_all(burst, 5000);
    foreach (burst[i]) begin
      bit [ 63:0] old = history[burst_line[i]][burst_word[i]][burst_step[i]];
      bit [127:0] expected = {64'd0, old};
      if (burst[i].flit.hdr.size == SZ_W) expected = {96'd0, half_of(old, burst[i].offset / 4)};
      if (burst[i].flit.hdr.nr) expected = '0;
      expect_sent(burst[i], at + 64'(i), $sformatf("%s, write %0d", what, i));
      if (burst[i].responded && (burst[i].rsp_status != ST_OK || burst[i].rsp_data != expected))
        tb_report::error($sformatf(
                         "%s: %s answered %0d with %h, expected OK with %h",
                         what,
                         burst[i].describe(),
                         burst[i].rsp_status,
                         burst[i].rsp_data,
                         expected
                         ));
    end

    // waiters of the snooped line, then those of the lines that stayed
    foreach (waiters[i]) begin
      int j = waiters[i].offset / 8;
      int done = 0;
      if (waiters[i].line != lines[0] || taken < 0) continue;
      for (int m = 0; m < taken; m++) if (order[m] == j) done++;
      wait_answer(waiters[i]);
      if (waiters[i].rsp_status == ST_OK) woken++;
      check_waiter(waiters[i], history[0][j], done, 1, what);
    end
    foreach (waiters[i]) begin
      int k = int'(waiters[i].line - lines[0]) / NUM_SETS;
      int j = waiters[i].offset / 8;
      if (k == 0) continue;
      if (count_of(env.home.line_out_count, lines[k]) != outs[k]) begin
        tb_report::error($sformatf("%s: line %h left the unit before its snoop", what, lines[k]));
        continue;
      end
      if (first_change(waiters[i], history[k][j], history[k][j].size() - 1) >= 0)
        wait_answer(waiters[i]);
      check_waiter(waiters[i], history[k][j], history[k][j].size() - 1, 0, what);
    end
    tb_report::info($sformatf(
                    "%s: answered in %0d cycles, %0d of %0d writes of the line took effect before it left, %0d of %0d waiters of the line woken",
                    what,
                    latency,
                    taken,
                    order.size(),
                    woken,
                    16 * per_word
                    ));

    // the rest of the set goes home, answering its waiters RECHECK
    foreach (lines[k]) env.home.force_queue.push_back(lines[k]);
    wait_all(waiters, 5000);
    wait_snoop_idle();
    foreach (waiters[i]) begin
      int k = int'(waiters[i].line - lines[0]) / NUM_SETS;
      int j = waiters[i].offset / 8;
      if (k != 0) check_waiter(waiters[i], history[k][j], history[k][j].size() - 1, 1, what);
    end
  endtask

  // Snoops of a line with parked waiters while writes of the line are queued for the
  // synchronization unit, offered 0 to 31 cycles after the first write. Every other round has
  // two waiters per word and no response credit for the first 100 cycles of the burst.
  task perf_snoop_waiters();
    localparam int DELAYS = 32;
    longint worst[2] = '{0, 0};
    // the home leaves the lines as the unit wrote them, so that the testbench knows every word
    cfg.agent_modify_pct = 0;
    start();
    for (int round = 0; round < 2 * DELAYS; round++) begin
      int starved = round % 2;
      longint latency;
      snoop_waiters_round(round % NUM_SETS, round / 2, 1 + starved, 100 * starved, latency);
      if (latency > worst[starved]) worst[starved] = latency;
    end
    tb_report::info(
        $sformatf(
        "worst snoop %0d cycles with response credits and %0d with none", worst[0], worst[1]));
    $display("PERF perf_snoop_waiters %0d", worst[0] > worst[1] ? worst[0] : worst[1]);
    env.drain();
  endtask

  task run(string name);
    case (name)
      "directed_amoadd":           directed_amoadd();
      "rand_amoadd_few_lines":     rand_amoadd_few_lines();
      "rand_amoadd_many_lines":    rand_amoadd_many_lines();
      "rand_all_ops":              rand_all_ops();
      "rand_init":                 rand_init();
      "rand_set_conflict":         rand_set_conflict();
      "cas_q_upper_fail":          cas_q_upper_fail();
      "errors":                    errors();
      "backpressure":              backpressure();
      "reset_mid_traffic":         reset_mid_traffic();
      "reset_async":               reset_mid_traffic(1);
      "snoop_random":              snoop_random();
      "snoop_during_rerequest":    snoop_during_rerequest();
      "passthru":                  passthru();
      "perf_hot_counter":          perf_hot_counter();
      "perf_random_lines":         perf_random_lines();
      "perf_snoop_latency":        perf_snoop_latency();
      "ticket_lock":               ticket_lock();
      "producer_consumer":         producer_consumer();
      "barrier":                   barrier();
      "barrier_quad":              barrier_quad();
      "waitne_write":              waitne_write();
      "waitne_timeout":            waitne_timeout();
      "waitne_word":               waitne_word();
      "waitne_snoop":              waitne_snoop();
      "wait_table_full":           wait_table_full();
      "region_change_in_flight":   region_change_in_flight();
      "partial_eviction":          partial_eviction();
      "evict_merged":              evict_merged();
      "evict_last_op":             evict_last_op();
      "snoop_in_release":          snoop_in_release();
      "snoop_evicting_blocked":    snoop_evicting_blocked();
      "compack_blocked_readown":   compack_blocked_readown();
      "reserved_entry_fill":       reserved_entry_fill();
      "snoop_then_request":        snoop_then_request();
      "snoop_crossing_writeback":  snoop_crossing_writeback();
      "hot_row_bank":              hot_row_bank();
      "wait_way_all_pinned":       wait_way_all_pinned();
      "egress_no_credit":          egress_no_credit();
      "every_error_status":        every_error_status();
      "waitne_evict":              waitne_evict();
      "merge_watched":             merge_watched();
      "merge_in_alu":              merge_in_alu();
      "apply_during_release":      apply_during_release();
      "barrier_reset_release":     barrier_reset_release();
      "timeout_under_recheck":     timeout_under_recheck();
      "clean_merge_evict":         clean_merge_evict();
      "clean_merge_fold":          clean_merge_fold();
      "clean_merge_snoop":         clean_merge_snoop();
      "late_no_effect_answer":     late_no_effect_answer();
      "snoop_evicting_no_tracker": snoop_evicting_no_tracker();
      "waitne_write_undo":         waitne_write_undo();
      "accepted_before_apply":     accepted_before_apply();
      "log_fill_tracker_tag":      log_fill_tracker_tag();
      "stray_fill_outstanding":    stray_fill_outstanding();
      "waitne_nr_adds":            waitne_nr_adds();
      "snoop_no_credit_waiters":   snoop_no_credit_waiters();
      "perf_snoop_waiters":        perf_snoop_waiters();
      default:                     tb_report::error($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
