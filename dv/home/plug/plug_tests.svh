class plug_tests;
  fau_env   env;
  plug_home home;
  tb_config cfg;
  longint   memory_lines;

  localparam int READERS = 2;
  localparam int WRITERS = 3;
  localparam int DRAIN_AGENT = 63;
  localparam bit [47:0] MODEL_BASE = 48'h0000_9000_0000;
  localparam bit [47:0] PASSTHRU_BASE = 48'h0000_a000_0000;

  function new(fau_env env);
    this.env = env;
    this.home = env.home;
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

  // readers on the FAU's lines, so that it is snooped, and writers on lines of their own
  function void add_models(traffic_profile fau_lines, int unsigned read_pct, int unsigned write_pct);
    for (int i = 0; i < READERS; i++) begin
      plug_agent a = home.add_agent(1 + i, ROLE_READER, read_pct);
      a.lines = fau_lines.lines;
    end
    for (int i = 0; i < WRITERS; i++) begin
      plug_agent a = home.add_agent(1 + READERS + i, ROLE_WRITER, write_pct);
      for (int l = 0; l < 48; l++) a.lines.push_back(line_t'(MODEL_BASE >> 6) + line_t'(l * 5));
    end
    home.start_agents(1);
  endfunction

  task home_reset();
    int waited = 0;
    @(negedge env.vif.clk);
    home.port.rst_n = 0;
    env.cycles(20);
    home.port.rst_n = 1;
    while (!home.port.home_ready) begin
      env.cycles(1);
      if (++waited > 1000) begin
        tb_report::error("home_ready never rose after the home reset");
        return;
      end
    end
  endtask

  task set_passthru();
    env.set_region(1, PASSTHRU_BASE, PASSTHRU_BASE + 48'hffff, MODE_PASSTHRU);
    env.apply(16'h0002);
  endtask

  task start();
    fork
      env.reset_unit();
      home_reset();
    join
    env.cycles(200);
    if (env.req_credits != NUM_ENTRIES) begin
      tb_report::error(
          $sformatf("%0d request credits after reset, expected %0d", env.req_credits, NUM_ENTRIES));
    end
    env.setup_default();
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data);
    int waits = 0;
    @(negedge env.vif.clk);
    home.port.apb_home_psel = 1;
    home.port.apb_home_penable = 0;
    home.port.apb_home_pwrite = 0;
    home.port.apb_home_paddr = addr;
    @(negedge env.vif.clk);
    home.port.apb_home_penable = 1;
    forever begin
      #(fau_env::QUARTER);
      if (home.port.home_apb_pready) break;
      if (++waits > 100) begin
        tb_report::error($sformatf("home APB read of %h never completed", addr));
        break;
      end
      @(negedge env.vif.clk);
    end
    data = home.port.home_apb_prdata;
    if (home.port.home_apb_pslverr) tb_report::error($sformatf("home APB read of %h flagged PSLVERR", addr));
    @(negedge env.vif.clk);
    home.port.apb_home_psel = 0;
    home.port.apb_home_penable = 0;
  endtask

  // owned lines go home, then memory must hold the last value of every line
  task settle_and_check_memory();
    int waited = 0;
    bit [31:0] count;
    bit [31:0] info;
    bit [31:0] line_lo;
    home.start_agents(0);
    home.flushing = 1;
    while ((home.agents_busy() || home.busy()) && waited < 20000) begin
      env.cycles(1);
      waited++;
    end
    if (home.agents_busy() || home.busy())
      tb_report::error("model agents or the FAU still busy at the end");
    env.cycles(200);
    waited = 0;
    while (home.backdoor.outstanding_writes() != 0 && waited < 5000) begin
      env.cycles(1);
      waited++;
    end
    env.cycles(200);
    foreach (home.golden[l]) begin
      line_data_t stored = home.backdoor.peek(l);
      memory_lines++;
      if (stored != home.golden[l])
        tb_report::error($sformatf("memory line %h holds %h, last value seen %h", l, stored,
                                   home.golden[l]));
    end
    apb_read(12'h018, count);
    if (count[3:0] != 0 || count[15:8] != 0) begin
      apb_read(12'h020, info);
      apb_read(12'h024, line_lo);
      tb_report::error($sformatf("home error log holds %0d entries, lost %0d, first code %0d agent %0d line %h",
                                 count[3:0], count[15:8], info[3:0], info[9:4], line_lo));
    end
    $display("INFO  %0d lines of memory checked, %0d fill beats checked, %0d FAU snoops, %0d model fills",
             memory_lines, home.fills_checked, home.fau_snoops, home.model_fills);
    $display("INFO  %0d write-backs overtook their CompAck, %0d of them dropped by a reset",
             home.overtakes, home.overtakes_dropped);
    foreach (home.agents[i]) begin
      plug_agent a = home.agents[i];
      $display("INFO  agent %0d: %0d requests, %0d fills, %0d snoops, %0d hits, %0d write-backs", i,
               a.requests, a.fills, a.snoops, a.snoop_hits, a.writebacks);
    end
    if (home.fills_checked == 0) tb_report::error("no fill was checked");
  endtask

  task finish();
    env.drain();
    settle_and_check_memory();
  endtask

  task directed_amoadd(bit timed = 0);
    bit [47:0] addr[4] = '{48'h8000_1040, 48'h8000_1048, 48'h8000_2004, 48'h8000_2fc0};
    int latency = 40;
    start();
    foreach (addr[i]) begin
      fau_size_e size = addr[i][2] ? SZ_W : SZ_D;
      bit [127:0] expected = read_operand(
          home.backdoor.initial_line(addr[i][47:6]), int'(addr[i][5:0]), size_bytes(size)
      );
      for (int k = 0; k < 6; k++) begin
        bit [127:0] addend = k == 0 ? 128'd1 : {64'd0, rand64()} & size_mask(size);
        tb_op o = env.make(1 + k % 3, OP_ADD, size, addr[i], addend);
        longint deadline = tb_report::cycle + longint'(cfg.watchdog);
        env.issue(o);
        while (!o.responded && tb_report::cycle < deadline) env.cycles(1);
        if (!o.responded) tb_report::error($sformatf("%s: never answered", o.describe()));
        else if (o.rsp_status != ST_OK || o.rsp_data != expected)
          tb_report::error($sformatf("%s: returned %h, expected %h", o.describe(), o.rsp_data,
                                     expected));
        expected = (expected + addend) & size_mask(size);
      end
    end

    // every miss here meets an idle home
    if (timed) begin
      void'($value$plusargs("MEM_READ_LATENCY=%d", latency));
      $display("INFO  %s", home.waits());
      $display("PERF plug_idle_fill_latency=%0d", home.fill_wait_max);
      if (home.fill_wait_max > longint'(latency + 12))
        tb_report::error($sformatf("first fill beat %0d cycles after the ReadOwn on an idle home, limit %0d",
                                   home.fill_wait_max, latency + 12));
    end
    finish();
  endtask

  task rand_atomics();
    traffic_profile p = lines_profile(1024, 7);
    p.opcodes = 16'h03ff;
    p.nr_pct  = 20;
    p.words   = 4;
    start();
    env.add_requesters(16, 400, 4, p);
    finish();
  endtask

  // Hot lines are snooped while held, lines of one FAU set while they are evicted, and PASSTHRU
  // lines while they are released, so snoops meet the FAU's write-backs.
  task shared_readers();
    traffic_profile p = lines_profile(24);
    for (int k = 0; k < 24; k++) p.lines.push_back(owned_line(40 + k * NUM_SETS));
    for (int i = 0; i < 16; i++) p.lines.push_back(line_t'(PASSTHRU_BASE >> 6) + line_t'(i * 3));
    p.opcodes = 16'h03ff;
    p.nr_pct  = 20;
    p.words   = 4;
    start();
    set_passthru();
    add_models(p, 3, 8);
    env.add_requesters(16, 300, 4, p);
    finish();
    $display("INFO  %0d FAU snoops met a write-back", home.fau_snoop_misses);
    if (home.fau_snoops < 50) tb_report::error($sformatf("only %0d snoops reached the FAU", home.fau_snoops));
    if (home.fau_snoop_misses < 5)
      tb_report::error($sformatf("only %0d snoops met a write-back of the FAU", home.fau_snoop_misses));
    if (home.model_fills < 50) tb_report::error($sformatf("only %0d fills reached the model agents", home.model_fills));
  endtask

  task perf_random_lines();
    localparam int WINDOW_FIRST = 2000;
    localparam int WINDOW_OPS = 10000;
    localparam real MISS_FLOOR = 0.90;
    traffic_profile p = lines_profile(8192);
    int total = WINDOW_FIRST + WINDOW_OPS;
    longint readowns_open;
    longint readowns_close;
    longint window_cycles;
    bit window_closed;
    real misses;
    real value;
    p.words = 4;
    start();
    env.record_times = 1;
    env.add_requesters(32, total / 32, 8, p);
    fork
      begin
        while (env.rsp_times.size() < WINDOW_FIRST) env.cycles(1);
        home.port.perf_window = 1'b1;
        readowns_open = home.readowns;
        while (env.rsp_times.size() < total) env.cycles(1);
        home.port.perf_window = 1'b0;
        readowns_close = home.readowns;
        window_closed = 1;
      end
    join_none
    env.wait_traffic();
    env.cycles(2);
    $display("INFO  %0d ReadOwns, %0.1f trackers busy on average", home.readowns,
             real'(home.tracker_cycles) / real'(home.busy_cycles));
    $display("INFO  %s", home.waits());
    if (env.rsp_times.size() < total || !window_closed) begin
      tb_report::error("too few responses for the measurement");
    end else begin
      // the window and its misses are judged before the figure is
      window_cycles = env.rsp_times[total-1] - env.rsp_times[WINDOW_FIRST-1];
      misses = real'(readowns_close - readowns_open) / real'(total - WINDOW_FIRST);
      $display("PERF plug_perf_random_lines_window=%0d ops in %0d cycles", total - WINDOW_FIRST,
               window_cycles);
      $display("PERF plug_perf_random_lines_misses=%0.3f", misses);
      if (window_cycles <= 0) begin
        tb_report::error($sformatf(
                         "measuring window of %0d operations in %0d cycles, at least %0d operations needed",
                         total - WINDOW_FIRST,
                         window_cycles,
                         WINDOW_OPS
                         ));
      end else if (misses < MISS_FLOOR) begin
        tb_report::error($sformatf(
                         "%0.3f ReadOwns per operation in the window, below the floor of %0.2f",
                         misses,
                         MISS_FLOOR
                         ));
      end else begin
        value = real'(total - WINDOW_FIRST) / real'(window_cycles);
        $display("PERF plug_perf_random_lines=%0.3f", value);
        if (value < 0.45)
          tb_report::error($sformatf("%0.3f operations per cycle, below the target of 0.45", value));
      end
    end
    finish();
  endtask

  // PASSTHRU lines give write-backs that overtake their CompAck when the reset comes. With early
  // set rst_n falls a few picoseconds before a rising edge of clk.
  task fau_reset(bit early = 0);
    traffic_profile p = lines_profile(128, 3);
    for (int i = 0; i < 16; i++) p.lines.push_back(line_t'(PASSTHRU_BASE >> 6) + line_t'(i * 3));
    p.opcodes = 16'h03ff;
    start();
    set_passthru();
    add_models(p, 2, 8);
    env.add_requesters(16, 300, 8, p);
    repeat (2) begin
      env.cycles(1500 + $urandom_range(500));
      env.reset_unit(5 + $urandom_range(30), 1, early);
      set_passthru();
      env.setup_default();
      if (env.first_send != env.first_credit + 1) begin
        tb_report::error($sformatf("first flit after reset in cycle %0d, first credit in %0d",
                                   env.first_send, env.first_credit));
      end
    end
    env.cycles(500);
    if (env.credits_since_ready < NUM_ENTRIES)
      tb_report::error($sformatf("only %0d credits returned after the reset", env.credits_since_ready));
    finish();
  endtask

  // a model agent that stops answering leaves the test to the cycle limit, so end it here
  task watch();
    forever begin
      env.cycles(64);
      if (home.hung) env.finish();
    end
  endtask

  task run(string name);
    void'(home.add_agent(DRAIN_AGENT, ROLE_DRAIN, 0));
    fork
      watch();
    join_none
    case (name)
      "plug_directed_amoadd":   directed_amoadd();
      "plug_idle_fill_latency": directed_amoadd(1);
      "plug_rand_atomics":      rand_atomics();
      "plug_shared_readers":    shared_readers();
      "plug_perf_random_lines": perf_random_lines();
      "plug_fau_reset":         fau_reset();
      "plug_fau_reset_async":   fau_reset(1);
      default:                  tb_report::error($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
