class fau_env;
  localparam int QUARTER = 625;
  // lead of an early reset assertion ahead of a rising edge of clk
  localparam realtime EARLY = 4ps;
  // rising edges of clk from the fall of rst_n to the unit's reset, and fau_ready with it
  localparam int ENTRY_EDGES = 2;

  virtual fau_tb_if vif;
  tb_config         cfg;
  fau_scoreboard    scoreboard;
  home_model        home;

  tb_op             outstanding[int];
  tb_op             fabric_queue[int]                 [$];
  requester         requesters          [          $];
  int               next_id;
  int               req_credits;
  int               rsp_grants;
  bit               tag_epoch;
  longint           responses;
  bit               record_times;
  longint           rsp_times           [          $];
  longint           sends;

  bit               prev_ready;
  longint           ready_rise;
  longint           first_credit;
  longint           first_send;
  int               credits_since_ready;
  int               checked_lines;
  bit               paused;
  bit               released;
  bit               powered;
  bit               hung;
  tb_op             accepted_now;
  line_t            snooped[int];
  longint           apply_write_cycle                      = -1;

  fau_region_t      shadow              [NUM_REGIONS];

  function new(virtual fau_tb_if vif, tb_config cfg);
    this.vif = vif;
    this.cfg = cfg;
    scoreboard = new(cfg);
    home = new(vif, cfg, scoreboard);
  endfunction

  // operation builder
  function tb_op make(int rid, fau_op_e opcode, fau_size_e size, bit [47:0] addr,
                      bit [127:0] a = '0, bit [127:0] b = '0, bit nr = 0, bit [31:0] aux = '0);
    tb_op o = new();
    o.flit = '0;
    o.flit.hdr.opcode = opcode;
    o.flit.hdr.size = size;
    o.flit.hdr.nr = nr;
    o.flit.hdr.rid = RID_W'(rid);
    o.flit.hdr.addr = addr;
    o.flit.hdr.aux = aux;
    o.flit.payload = {b, a};
    return o;
  endfunction

  function bit [6:0] free_tag(int rid, bit [6:0] start);
    bit [6:0] t = start;
    repeat (128) begin
      if (!outstanding.exists({16'd0, RID_W'(rid), tag_epoch, t})) return t;
      t++;
    end
    return start;
  endfunction

  // the scoreboard sees the requester and issue time, never the merge order
  function void issue(tb_op o, requester r = null);
    int key;
    bit [6:0] t = free_tag(int'(o.flit.hdr.rid), r != null ? r.tag_count : 7'($urandom()));
    if (o.issued) tb_report::error($sformatf("testbench issued %s twice", o.describe()));
    o.issued = 1;
    o.flit.hdr.tag = {tag_epoch, t};
    if (r != null) r.tag_count = t + 7'd1;
    key = {16'd0, o.flit.hdr.rid, o.flit.hdr.tag};
    if (outstanding.exists(key))
      tb_report::error($sformatf("testbench reused rid %0d tag %0d", o.flit.hdr.rid, o.flit.hdr.tag
                       ));
    o.id = next_id++;
    o.requester = int'(o.flit.hdr.rid);
    o.issue_cycle = tb_report::cycle;
    o.line = o.flit.hdr.addr[47:6];
    o.offset = int'(o.flit.hdr.addr[5:0]);
    o.nbytes = size_bytes(o.flit.hdr.size);
    outstanding[key] = o;
    fabric_queue[o.requester].push_back(o);
    if (r != null) r.outstanding++;
  endfunction

  function int queued();
    int n = 0;
    foreach (fabric_queue[i]) n += fabric_queue[i].size();
    return n;
  endfunction

  // value the line probably holds, used only to make CAS hit
  function bit [127:0] guess(line_t line, int offset, int nbytes);
    if (scoreboard.lines.exists(line)) begin
      line_model model = scoreboard.lines[line];
      line_cand  latest = model.latest();
      if (latest != null && latest.epoch < model.fill_data.size())
        return read_operand(latest.data, offset, nbytes);
    end
    return read_operand(home.memory(line), offset, nbytes);
  endfunction

  function tb_op random_op(requester r);
    traffic_profile p = r.profile;
    fau_op_e opcode;
    fau_size_e size;
    line_t line = p.lines[$urandom_range(p.lines.size()-1)];
    int slot = $urandom_range(p.words - 1) * 16;
    int offset;
    bit [127:0] a = {rand64(), rand64()};
    bit [127:0] b = {rand64(), rand64()};
    bit nr = 0;
    tb_op o;

    do opcode = fau_op_e'($urandom_range(9)); while (!p.opcodes[opcode]);
    if (opcode == OP_CAS) size = ($urandom_range(99) < p.quad_pct) ? SZ_Q : SZ_D;
    else size = ($urandom_range(99) < p.word_pct) ? SZ_W : SZ_D;
    offset = slot +
        (size == SZ_W ? 4 * $urandom_range(3) : size == SZ_D ? 8 * $urandom_range(1) : 0);
    if (p.offset >= 0) offset = p.offset;
    if (opcode == OP_CAS && $urandom_range(99) < p.cas_hit_pct)
      a = guess(line, offset, size_bytes(size));
    if (opcode <= OP_MAXU && $urandom_range(99) < p.nr_pct) nr = 1;
    o = make(r.rid, opcode, size, {line, 6'(offset)}, a, b, nr);

    if ($urandom_range(99) < p.error_pct) begin
      case ($urandom_range(
          3
      ))
        0: o.flit.hdr.opcode = fau_op_e'(12 + $urandom_range(3));
        1: o.flit.hdr.size = fau_size_e'(2'd3);
        2: o.flit.hdr.addr[1:0] = 2'(1 + $urandom_range(2));
        default: o.flit.hdr.addr[47:40] = 8'hf0;
      endcase
    end
    return o;
  endfunction

  function void add_requesters(int count, int ops_each, int max_outstanding, traffic_profile p,
                               int first_rid = 0);
    for (int i = 0; i < count; i++) begin
      requester r = new();
      r.rid = first_rid + i;
      r.remaining = ops_each;
      r.max_outstanding = max_outstanding;
      r.profile = p;
      requesters.push_back(r);
    end
  endfunction

  function requester find_requester(int rid);
    foreach (requesters[i]) if (requesters[i].rid == rid) return requesters[i];
    return null;
  endfunction

  function bit traffic_done();
    foreach (requesters[i]) if (requesters[i].remaining > 0) return 0;
    return outstanding.num() == 0 && queued() == 0;
  endfunction

  function void step_requesters();
    if (paused) return;
    foreach (requesters[i]) begin
      requester r = requesters[i];
      if (r.remaining > 0 && r.outstanding < r.max_outstanding && fabric_queue[r.rid].size() < 2) begin
        issue(random_op(r), r);
        r.remaining--;
      end
    end
  endfunction

  function void on_response(fau_rsp_t rsp);
    int key = {16'd0, rsp.rid, rsp.tag};
    tb_op o;
    requester r;

    if (!outstanding.exists(key)) begin
      tb_report::error(
          $sformatf(
          "response rid=%0d tag=%0d status=%0d without a request", rsp.rid, rsp.tag, rsp.status));
      return;
    end
    o = outstanding[key];
    outstanding.delete(key);
    if (!o.sent)
      tb_report::error($sformatf("response before the request was sent: %s", o.describe()));
    o.responded  = 1;
    o.rsp_cycle  = tb_report::cycle;
    o.rsp_status = rsp.status;
    o.rsp_data   = rsp.data;
    responses++;
    if (cfg.trace)
      $display(
          "TRACE @%0d response %s status %0d data %h",
          tb_report::cycle,
          o.describe(),
          rsp.status,
          rsp.data
      );
    if (record_times) rsp_times.push_back(tb_report::cycle);
    r = find_requester(o.requester);
    if (r != null) r.outstanding--;

    scoreboard.response(o);
  endfunction

  function void watchdog();
    foreach (outstanding[k]) begin
      tb_op   o = outstanding[k];
      longint since = o.sent ? o.send_cycle : o.issue_cycle;
      if (!o.overdue && tb_report::cycle - since >= longint'(cfg.watchdog)) begin
        o.overdue = 1;
        tb_report::error($sformatf(
                         "%s: no response after %0d cycles (sent=%0d, home: %s)",
                         o.describe(),
                         cfg.watchdog,
                         o.sent,
                         home.describe(
                             o.line
                         )
                         ));
        hung = 1;
      end
    end
  endfunction

  function void drive();
    int candidates[$];
    bit was_ready = vif.fau_ready;

    vif.fab_fau_req_valid  = 0;
    vif.fab_fau_rsp_credit = 0;
    if (!was_ready) begin
      home.drive();
      return;
    end

    foreach (fabric_queue[i]) begin
      if (fabric_queue[i].size() > 0 && fabric_queue[i][0].not_before <= tb_report::cycle)
        candidates.push_back(i);
    end
    if (req_credits > 0 && candidates.size() > 0 && $urandom_range(99) < cfg.req_rate_pct) begin
      tb_op o = fabric_queue[candidates[$urandom_range(candidates.size()-1)]].pop_front();
      vif.fab_fau_req_flit = o.flit;
      vif.fab_fau_req_valid = 1;
      o.sent = 1;
      o.send_cycle = tb_report::cycle;
      accepted_now = o;
      req_credits--;
      sends++;
      if (first_send < 0) first_send = tb_report::cycle;
    end

    if (rsp_grants < 255 && $urandom_range(
            99
        ) < cfg.rsp_credit_pct &&
            !(cfg.rsp_starve_period > 0 && (tb_report::cycle % longint'(cfg.rsp_starve_period)) <
              longint'(cfg.rsp_starve_length))) begin
      vif.fab_fau_rsp_credit = 1;
    end
    home.drive();
  endfunction

  function void check_quiet_in_reset();
    if (tb_report::cycle < 3) return;
    if (vif.fau_fab_req_credit || vif.fau_fab_rsp_valid || vif.fau_home_req_valid
        || vif.fau_home_ack_valid || vif.fau_home_wb_valid || vif.fau_home_snprsp_valid
        || vif.fau_home_fill_ready || vif.fau_home_snp_ready) begin
      tb_report::error("unit output active while fau_ready is low");
    end
  endfunction

  // completed APB accesses, before the requests accepted in the same cycle
  function void monitor_apb();
    if (!(vif.apb_fau_psel && vif.apb_fau_penable && vif.fau_apb_pready) || vif.fau_apb_pslverr)
      return;
    if (vif.apb_fau_pwrite) begin
      if (vif.apb_fau_paddr == 12'h008) apply_write_cycle = tb_report::cycle;
      scoreboard.register_write(vif.apb_fau_paddr, vif.apb_fau_pwdata);
    end else begin
      scoreboard.register_read(vif.apb_fau_paddr, vif.fau_apb_prdata);
    end
  endfunction

  function void monitor_lines();
    fau_snp_t    snoop = vif.home_fau_snp;
    fau_snprsp_t answer = vif.fau_home_snprsp;
    if (vif.home_fau_snp_valid && vif.fau_home_snp_ready) snooped[int'(snoop.id)] = snoop.line;
    if (vif.fau_home_wb_valid) scoreboard.leaving(vif.fau_home_wb.line);
    if (vif.fau_home_snprsp_valid && answer.hit && snooped.exists(int'(answer.id)))
      scoreboard.leaving(snooped[int'(answer.id)]);
  endfunction

  function void sample ();
    tb_op accepted = accepted_now;
    accepted_now = null;
    if (!vif.fau_ready) begin
      check_quiet_in_reset();
      req_credits = 0;
      rsp_grants  = 0;
      prev_ready  = 0;
      home.sample();
      return;
    end

    monitor_apb();
    if (accepted != null) scoreboard.accept(accepted);
    monitor_lines();

    if (!prev_ready) begin
      ready_rise = tb_report::cycle;
      credits_since_ready = 0;
      first_send = -1;
      first_credit = -1;
      if (!vif.fau_fab_req_credit)
        tb_report::error("no request credit in the cycle fau_ready rises");
    end
    prev_ready = 1;

    if (vif.fau_fab_req_credit) begin
      req_credits++;
      credits_since_ready++;
      if (first_credit < 0) first_credit = tb_report::cycle;
      if (req_credits > NUM_ENTRIES)
        tb_report::error($sformatf("%0d request credits held by the fabric", req_credits));
    end

    if (vif.fau_fab_rsp_valid) begin
      if (rsp_grants == 0) tb_report::error("response sent without a response credit");
      else rsp_grants--;
      on_response(vif.fau_fab_rsp);
    end
    if (vif.fab_fau_rsp_credit) rsp_grants++;

    home.sample();
    if (tb_report::cycle % 16 == 0) begin
      watchdog();
      scoreboard.check_releases();
    end
    step_requesters();
  endfunction

  // the unit's outputs are unknown until it enters its first reset
  task power_up();
    wait (vif.rst_n === 1'b0);
    repeat (ENTRY_EDGES) @(posedge vif.clk);
    powered = 1;
  endtask

  task run();
    fork
      power_up();
    join_none
    forever begin
      @(negedge vif.clk);
      tb_report::cycle++;
      drive();
      #QUARTER;
      if (powered) sample ();
      if (hung) finish();
      if (tb_report::cycle >= longint'(cfg.test_cycles)) begin
        tb_report::error($sformatf("test did not finish within %0d cycles", cfg.test_cycles));
        finish();
      end
    end
  endtask

  task cycles(int n);
    repeat (n) @(negedge vif.clk);
  endtask

  // Requesters pause until the regions are set up again, so that random traffic starts in an
  // enabled region. The unit works on until fau_ready falls, and the models forget it then, save
  // on the first reset, which starts from an unknown state. With early set rst_n falls just
  // ahead of a rising edge. The probe waits for the first credit.
  task reset_unit(int length = 20, bit with_probe = 0, bit early = 0);
    tb_op probe;
    @(negedge vif.clk);
    if (early) #(2 * QUARTER - EARLY);
    vif.rst_n = 0;
    paused = 1;
    if (released) entry_delay();
    outstanding.delete();
    foreach (fabric_queue[i]) fabric_queue[i].delete();
    foreach (requesters[i]) requesters[i].outstanding = 0;
    scoreboard.reset();
    foreach (shadow[i]) shadow[i] = '0;
    tag_epoch = !tag_epoch;
    cycles(length);
    if (with_probe) begin
      probe = make(255, OP_ADD, SZ_D, 48'h0000_8000_0000);
      issue(probe);
    end
    vif.rst_n = 1;
    released = 1;
    ready_delay();
    wait_ready();
  endtask

  task entry_delay();
    int n = 0;
    while (vif.fau_ready && n <= 2 * ENTRY_EDGES) begin
      @(negedge vif.clk);
      n++;
    end
    if (n != ENTRY_EDGES)
      tb_report::error($sformatf("fau_ready fell %0d rising edges after rst_n, expected %0d", n,
                                 ENTRY_EDGES));
  endtask

  // two cycles in the reset synchronizer and 16 more
  task ready_delay();
    int n = 0;
    while (!vif.fau_ready && n <= 40) begin
      @(negedge vif.clk);
      n++;
    end
    if (n != 18)
      tb_report::error($sformatf("fau_ready rose %0d cycles after the reset release, expected 18", n
                       ));
  endtask

  task wait_ready();
    int n = 0;
    while (!(vif.fau_ready && prev_ready)) begin
      @(negedge vif.clk);
      if (++n > 1000) begin
        tb_report::error("fau_ready never rose");
        finish();
      end
    end
  endtask

  // APB
  task apb(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata, output bit slverr,
           input bit [3:0] strb = 4'hf);
    int waits = 0;
    @(negedge vif.clk);
    vif.apb_fau_psel = 1;
    vif.apb_fau_penable = 0;
    vif.apb_fau_pwrite = write;
    vif.apb_fau_paddr = addr;
    vif.apb_fau_pwdata = wdata;
    vif.apb_fau_pstrb = write ? strb : 4'h0;
    vif.apb_fau_pprot = 3'($urandom());
    @(negedge vif.clk);
    vif.apb_fau_penable = 1;
    forever begin
      #QUARTER;
      if (vif.fau_apb_pready) break;
      waits++;
      if (waits > 100) begin
        tb_report::error($sformatf("APB access to %h never completed", addr));
        break;
      end
      @(negedge vif.clk);
    end
    if (waits > 0)
      tb_report::error($sformatf("APB access to %h took %0d wait states", addr, waits));
    rdata  = vif.fau_apb_prdata;
    slverr = vif.fau_apb_pslverr;
    @(negedge vif.clk);
    vif.apb_fau_psel = 0;
    vif.apb_fau_penable = 0;
  endtask

  task write_reg(bit [11:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit slverr;
    apb(1, addr, data, rdata, slverr);
    if (slverr) tb_report::error($sformatf("APB write %h flagged PSLVERR", addr));
  endtask

  task read_reg(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    apb(0, addr, 0, data, slverr);
    if (slverr) tb_report::error($sformatf("APB read %h flagged PSLVERR", addr));
  endtask

  task set_region(int n, bit [47:0] base, bit [47:0] limit, fau_mode_e mode, bit en = 1);
    bit [11:0] r = 12'h100 + 12'(32 * n);
    write_reg(r + 12'h000, {base[31:12], 12'd0});
    write_reg(r + 12'h004, {16'd0, base[47:32]});
    write_reg(r + 12'h008, {limit[31:12], 12'd0});
    write_reg(r + 12'h00c, {16'd0, limit[47:32]});
    write_reg(r + 12'h010, {30'd0, mode, en});
    shadow[n].en = en;
    shadow[n].mode = mode;
    shadow[n].base = base[47:12];
    shadow[n].limit = limit[47:12];
  endtask

  task apply(bit [15:0] mask);
    write_reg(12'h008, {16'd0, mask});
    wait_apply();
  endtask

  task wait_apply();
    bit [31:0] pending;
    int polls = 0;
    do begin
      read_reg(12'h008, pending);
      if (++polls > 2000) begin
        tb_report::error("APPLY never cleared");
        break;
      end
    end while (pending[15:0] != 0);
  endtask

  task setup_default();
    set_region(0, 48'h0000_8000_0000, 48'h0000_8fff_ffff, MODE_OWNED);
    apply(16'h0001);
    paused = 0;
  endtask

  task wait_traffic(int limit = 0);
    longint deadline = tb_report::cycle + (limit > 0 ? longint'(limit) : longint'(cfg.test_cycles));
    while (!traffic_done()) begin
      @(negedge vif.clk);
      if (tb_report::cycle > deadline) begin
        tb_report::error(
            $sformatf("traffic unfinished: %0d outstanding, %0d queued", outstanding.num(), queued()
            ));
        break;
      end
    end
  endtask

  // answers first, then every held line is snooped home and checked
  task drain();
    longint deadline;
    wait_traffic();
    cycles(300);
    home.agent_on = 0;
    deadline = tb_report::cycle + 20000;
    while ((home.busy() || home.held_count() > 0) && tb_report::cycle < deadline) begin
      if (!home.snp_pending && !home.snp_out && home.force_queue.size() == 0) begin
        foreach (home.held_set[l]) home.force_queue.push_back(l);
      end
      @(negedge vif.clk);
    end
    if (home.busy() || home.held_count() > 0)
      tb_report::error($sformatf("%0d lines still held after the drain", home.held_count()));
    cycles(20);
    void'(scoreboard.final_check());
    checked_lines += scoreboard.lines.num();
  endtask

  function void finish();
    $display("INFO  %0d requests, %0d responses, %0d lines checked, %0d snoops, %0d line-outs",
             next_id, responses, checked_lines, home.snoops_done, home.line_outs);
    $display("INFO  at most %0d candidates, %0d exact replays", line_model::peak_candidates,
             line_model::replays);
    if (responses == 0) tb_report::error("no response was checked");
    if (tb_report::errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", tb_report::errors);
    $finish;
  endfunction
endclass
