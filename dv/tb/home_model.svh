typedef struct {
  int     trk;
  line_t  line;
  longint due;
} fill_job_t;

// a stray beat as the unit took it, with the tracker's ReadOwn if one was outstanding
typedef struct {
  fau_fill_t beat;
  bit        outstanding;
  line_t     line;
} stray_take_t;

class home_model;
  localparam int HOME = 0;
  localparam int GRANTED = 1;
  localparam int HELD = 2;

  virtual fau_tb_if         vif;
  tb_config                 cfg;
  fau_scoreboard            scoreboard;

  line_data_t               mem                    [line_t];
  home_line                 lines                  [line_t];
  bit                       held_set               [line_t];
  line_t                    trk_line[int];
  fill_job_t                fills                  [     $];

  bit                       fill_active;
  fill_job_t                fill_job;
  bit                       fill_beat;
  line_data_t               fill_line_data;

  // beats that belong to no fill, sent between fills by directed tests
  fau_fill_t                stray_beats            [     $];
  bit                       stray_active;
  longint                   stray_taken;
  stray_take_t              stray_takes            [     $];

  // beats of a tracker sent just ahead of its fill or between the fill's two beats
  fau_fill_t                strays_ahead           [     $];
  fau_fill_t                strays_between         [     $];
  bit                       fill_stray;
  int                       fill_stray_index;

  bit                       wb_active;
  line_t                    wb_line;
  bit                       wb_dirty;
  bit               [255:0] wb_beat0;
  longint                   wb_first;

  bit                       snp_pending;
  bit                       snp_out;
  bit                       snp_expect_miss;
  line_t                    snp_line;
  bit               [  7:0] snp_id;
  longint                   snp_start;
  longint                   snp_accept;
  bit                       snp_hit_beat0;
  bit               [255:0] snp_beat0;
  longint                   snp_first;
  line_t                    force_queue            [     $];
  bit                       agent_on                         = 1;

  int                       ack_stall;
  int                       wb_stall;
  int                       snprsp_stall;

  // channel holds set by directed tests
  bit                       req_hold;
  bit                       wb_hold;
  bit                       snprsp_hold;
  bit                       fill_hold;

  longint                   last_snoop_latency               = -1;
  longint                   snoops_done;
  longint                   line_outs;
  longint                   rerequest_snoops;
  longint                   readowns;
  longint                   tracker_cycles;
  longint                   busy_cycles;
  longint                   fills_deferred;
  longint                   held_misses;
  longint                   hit_snoops;
  longint                   acks_while_req_blocked;
  int                       line_out_count         [line_t];
  longint                   line_out_first         [line_t];
  int                       wb_count               [line_t];
  bit                       wb_dirty_last          [line_t];
  int                       snoop_hit_count        [line_t];

  function new(virtual fau_tb_if vif, tb_config cfg, fau_scoreboard scoreboard);
    this.vif = vif;
    this.cfg = cfg;
    this.scoreboard = scoreboard;
  endfunction

  function line_data_t memory(line_t line);
    if (!mem.exists(line)) begin
      line_data_t d;
      for (int k = 0; k < 8; k++) d[k*64+:64] = mix64({cfg.seed, 32'd0} ^ 64'({line, 3'(k)}));
      mem[line] = d;
    end
    return mem[line];
  endfunction

  function home_line get(line_t line);
    if (!lines.exists(line)) begin
      home_line h = new();
      h.line = line;
      h.state = HOME;
      lines[line] = h;
    end
    return lines[line];
  endfunction

  function void error(string msg);
    tb_report::error({"home: ", msg});
  endfunction

  // invariants of one line after every change
  function void check_line(home_line h);
    int fills_for_line = 0;
    foreach (fills[i]) if (fills[i].line == h.line) fills_for_line++;
    if (fill_active && fill_job.line == h.line) fills_for_line++;
    if (fills_for_line > 1)
      error($sformatf("line %h has %0d fills at once", h.line, fills_for_line));
    if (h.state != HOME && fills_for_line > 0 && !(fill_active && fill_job.line == h.line)) begin
      error($sformatf("line %h granted twice", h.line));
    end
    if (h.req_parked && (!h.req_pending || h.state == HOME)) begin
      error($sformatf("line %h parked ReadOwn without an owner", h.line));
    end
    if (h.snoop_missed && h.state == HOME)
      error($sformatf("line %h snoop wait without owner", h.line));
    if ((h.state == HELD) != held_set.exists(h.line))
      error($sformatf("line %h held set mismatch", h.line));
    if (h.acks_owed < 0 || h.acks_owed > 1)
      error($sformatf("line %h owes %0d CompAcks", h.line, h.acks_owed));
  endfunction

  function void reset_side();
    fills.delete();
    trk_line.delete();
    fill_active = 0;
    stray_beats.delete();
    stray_active = 0;
    strays_ahead.delete();
    strays_between.delete();
    fill_stray = 0;
    wb_active = 0;
    snp_pending = 0;
    snp_out = 0;
    force_queue.delete();
    held_set.delete();
    foreach (lines[l]) begin
      lines[l].state = HOME;
      lines[l].req_pending = 0;
      lines[l].req_parked = 0;
      lines[l].acks_owed = 0;
      lines[l].snoop_missed = 0;
      lines[l].fill_done = 0;
    end
  endfunction

  function string describe(line_t line);
    home_line h = get(line);
    int due = 0;
    foreach (fills[i]) if (fills[i].line == line) due++;
    return $sformatf(
        "state %0d, ReadOwn %0d parked %0d, CompAcks owed %0d, fills due %0d, snoop %0d/%0d on %h",
        h.state,
        h.req_pending,
        h.req_parked,
        h.acks_owed,
        due,
        snp_pending,
        snp_out,
        snp_line
    );
  endfunction

  function int held_count();
    return held_set.num();
  endfunction

  function bit busy();
    if (fill_active || fills.size() > 0 || stray_beats.size() > 0 || wb_active || snp_pending
        || snp_out)
      return 1;
    foreach (lines[l]) if (lines[l].state == GRANTED || lines[l].acks_owed > 0) return 1;
    return 0;
  endfunction

  function void schedule_fill(home_line h, int trk);
    fill_job_t job;
    job.trk = trk;
    job.line = h.line;
    job.due = tb_report::cycle + longint'(cfg.fill_latency)
              + (cfg.fill_jitter > 0 ? longint'($urandom_range(cfg.fill_jitter)) : 0);
    fills.push_back(job);
  endfunction

  function void take_stray(fau_fill_t f);
    stray_take_t t;
    t.beat = f;
    t.outstanding = trk_line.exists(int'(f.trk));
    t.line = t.outstanding ? trk_line[int'(f.trk)] : '0;
    if (cfg.trace)
      $display("TRACE @%0d stray fill tracker %0d beat %0d", tb_report::cycle, f.trk, f.beat);
    stray_takes.push_back(t);
    stray_taken++;
  endfunction

  // first beat of the queue that belongs to the active fill's tracker
  function int stray_index(fau_fill_t beats[$]);
    foreach (beats[i]) if (int'(beats[i].trk) == fill_job.trk) return i;
    return -1;
  endfunction

  function void line_returned(home_line h, line_data_t data, longint first);
    if (cfg.trace) $display("TRACE @%0d line %h returned %h", tb_report::cycle, h.line, data);
    h.state = HOME;
    h.fill_done = 0;
    held_set.delete(h.line);
    line_outs++;
    line_out_count[h.line] = line_out_count.exists(h.line) ? line_out_count[h.line] + 1 : 1;
    line_out_first[h.line] = first;
    scoreboard.line_out(h.line, data, first, tb_report::cycle);
    if (h.req_parked) begin
      h.req_parked = 0;
      schedule_fill(h, h.req_trk);
    end
  endfunction

  // the second caching agent writes the line as a core would
  function void agent_modify(home_line h);
    line_data_t d;
    int word;
    if (h.state != HOME || !agent_on || $urandom_range(99) >= cfg.agent_modify_pct) return;
    d = memory(h.line);
    word = $urandom_range(7);
    d[word*64+:64] = rand64();
    mem[h.line] = d;
  endfunction

  function void snoop_done(home_line h);
    snp_out = 0;
    snoops_done++;
    if (snp_expect_miss) rerequest_snoops++;
    h.snoop_missed = 0;
    agent_modify(h);
    check_line(h);
  endfunction

  function bit pick_random(ref bit set[line_t], output line_t picked);
    int n = set.num();
    int k;
    line_t l;
    if (n == 0) return 0;
    k = $urandom_range(n - 1);
    void'(set.first(l));
    repeat (k) void'(set.next(l));
    picked = l;
    return 1;
  endfunction

  function void start_snoop(line_t line, bit expect_miss);
    snp_pending = 1;
    snp_line = line;
    snp_id = snp_id + 8'd1;
    snp_expect_miss = expect_miss;
    snp_start = tb_report::cycle;
    snp_hit_beat0 = 0;
  endfunction

  function void choose_snoop();
    line_t line;
    if (snp_pending || snp_out) return;
    while (force_queue.size() > 0) begin
      line = force_queue.pop_front();
      if (lines.exists(line) && lines[line].state == HELD) begin
        start_snoop(line, 0);
        return;
      end
    end
    if (!agent_on || cfg.snoop_permille == 0 || $urandom_range(999) >= cfg.snoop_permille) return;
    if (cfg.snoop_rerequest_pct > 0 && $urandom_range(99) < cfg.snoop_rerequest_pct) begin
      foreach (fills[i]) begin
        if (fills[i].due > tb_report::cycle + 4 && lines[fills[i].line].state == HOME) begin
          start_snoop(fills[i].line, 1);
          return;
        end
      end
    end
    if (pick_random(held_set, line)) start_snoop(line, 0);
  endfunction

  function void drive();
    if (!vif.fau_ready) begin
      vif.home_fau_fill_valid = 0;
      vif.home_fau_snp_valid = 0;
      vif.home_fau_req_ready = 0;
      vif.home_fau_ack_ready = 0;
      vif.home_fau_wb_ready = 0;
      vif.home_fau_snprsp_ready = 0;
      return;
    end

    vif.home_fau_req_ready = !req_hold && $urandom_range(99) < cfg.home_req_ready_pct;
    ack_stall = ($urandom_range(99) < cfg.home_ready_pct || ack_stall >= cfg.home_stall_max) ? 0 :
        ack_stall + 1;
    wb_stall = ($urandom_range(99) < cfg.home_ready_pct || wb_stall >= cfg.home_stall_max) ? 0 :
        wb_stall + 1;
    snprsp_stall = ($urandom_range(99) < cfg.home_ready_pct || snprsp_stall >= cfg.home_stall_max) ?
        0 : snprsp_stall + 1;
    vif.home_fau_ack_ready = ack_stall == 0;
    vif.home_fau_wb_ready = wb_stall == 0 && !wb_hold;
    vif.home_fau_snprsp_ready = snprsp_stall == 0 && !snprsp_hold;

    stray_active = !fill_active && !fill_hold && stray_beats.size() > 0;

    // fill delivery, one fill at a time
    if (!fill_active && !fill_hold && !stray_active) begin
      int pick = -1;
      // no grant while a snoop of the line is unanswered
      foreach (fills[i]) begin
        if ((snp_pending || snp_out) && fills[i].line == snp_line) begin
          if (fills[i].due <= tb_report::cycle) fills_deferred++;
          continue;
        end
        if (fills[i].due <= tb_report::cycle && (pick < 0 || fills[i].due < fills[pick].due))
          pick = i;
      end
      if (pick >= 0) begin
        home_line h;
        fill_job = fills[pick];
        fills.delete(pick);
        if ((snp_pending || snp_out) && fill_job.line == snp_line)
          error($sformatf("line %h granted during its snoop", snp_line));
        h = get(fill_job.line);
        fill_active = 1;
        fill_beat = 0;
        fill_line_data = memory(fill_job.line);
        h.state = GRANTED;
        h.fill_done = 0;
        h.req_pending = 0;
        h.acks_owed++;
        check_line(h);
      end
    end
    fill_stray = 0;
    if (fill_active && !(fill_beat == 1 && $urandom_range(99) < cfg.fill_gap_pct)) begin
      fau_fill_t f;
      f.trk = TRK_W'(fill_job.trk);
      f.beat = fill_beat;
      f.data = fill_beat ? fill_line_data[511:256] : fill_line_data[255:0];
      fill_stray_index = fill_beat ? stray_index(strays_between) : stray_index(strays_ahead);
      fill_stray = fill_stray_index >= 0;
      if (fill_stray)
        f = fill_beat ? strays_between[fill_stray_index] : strays_ahead[fill_stray_index];
      vif.home_fau_fill = f;
      vif.home_fau_fill_valid = 1;
    end else if (stray_active) begin
      vif.home_fau_fill = stray_beats[0];
      vif.home_fau_fill_valid = 1;
    end else begin
      vif.home_fau_fill_valid = 0;
    end

    choose_snoop();
    if (snp_pending) begin
      fau_snp_t s;
      s.line = snp_line;
      s.id = snp_id;
      vif.home_fau_snp = s;
      vif.home_fau_snp_valid = 1;
    end else begin
      vif.home_fau_snp_valid = 0;
    end
  endfunction

  function void sample ();
    if (!vif.fau_ready) begin
      reset_side();
      return;
    end

    tracker_cycles += longint'(trk_line.num());
    busy_cycles++;

    if (snp_out && tb_report::cycle - snp_start > 2000) begin
      error($sformatf(
            "snoop %0d to line %h unanswered after 2000 cycles (home state %0d, ReadOwn pending %0d)",
            snp_id,
            snp_line,
            get(
                snp_line
            ).state,
            get(
                snp_line
            ).req_pending
            ));
      snp_out = 0;
    end

    if (vif.fau_home_req_valid && vif.home_fau_req_ready) begin
      fau_home_req_t r = vif.fau_home_req;
      home_line h = get(r.line);
      if (int'(r.trk) >= NUM_TRACKERS) error($sformatf("ReadOwn tracker %0d out of range", r.trk));
      else if (trk_line.exists(int'(r.trk)))
        error($sformatf("ReadOwn tracker %0d already in use", r.trk));
      if (h.req_pending) error($sformatf("second ReadOwn for line %h", r.line));
      if (h.acks_owed > 0) error($sformatf("ReadOwn for line %h before its CompAck", r.line));
      trk_line[int'(r.trk)] = r.line;
      readowns++;
      h.req_pending = 1;
      h.req_trk = int'(r.trk);
      if (h.state == HOME) schedule_fill(h, int'(r.trk));
      else h.req_parked = 1;
      check_line(h);
    end

    if (stray_active && vif.home_fau_fill_valid && vif.fau_home_fill_ready)
      take_stray(stray_beats.pop_front());

    if (fill_stray && vif.home_fau_fill_valid && vif.fau_home_fill_ready) begin
      if (fill_beat) begin
        take_stray(strays_between[fill_stray_index]);
        strays_between.delete(fill_stray_index);
      end else begin
        take_stray(strays_ahead[fill_stray_index]);
        strays_ahead.delete(fill_stray_index);
      end
    end else if (fill_active && vif.home_fau_fill_valid && vif.fau_home_fill_ready) begin
      home_line h = get(fill_job.line);
      if ((snp_pending || snp_out) && fill_job.line == snp_line)
        error($sformatf("fill of line %h sent during its snoop", snp_line));
      if (fill_beat == 0) begin
        if (cfg.trace)
          $display(
              "TRACE @%0d line %h fill tracker %0d %h",
              tb_report::cycle,
              fill_job.line,
              fill_job.trk,
              fill_line_data
          );
        scoreboard.line_in(fill_job.line, fill_line_data);
        fill_beat = 1;
      end else begin
        fill_active = 0;
        h.fill_done = 1;
        trk_line.delete(fill_job.trk);
      end
      check_line(h);
    end

    if (vif.fau_home_ack_valid && vif.home_fau_ack_ready) begin
      home_line h = get(vif.fau_home_ack_line);
      if (vif.fau_home_req_valid && !vif.home_fau_req_ready) acks_while_req_blocked++;
      if (h.acks_owed == 0) begin
        error($sformatf("CompAck for line %h without a grant", vif.fau_home_ack_line));
      end else begin
        h.acks_owed--;
        if (h.state == GRANTED) begin
          if (!h.fill_done)
            error($sformatf("CompAck for line %h before its fill completed", h.line));
          h.state = HELD;
          held_set[h.line] = 1;
        end
      end
      check_line(h);
    end

    if (vif.fau_home_wb_valid && vif.home_fau_wb_ready) begin
      fau_wb_t w = vif.fau_home_wb;
      if (!wb_active) begin
        home_line h = get(w.line);
        if (w.beat != 0) error($sformatf("write-back of line %h starts with beat 1", w.line));
        if (h.state == HOME || (h.state == GRANTED && !h.fill_done)) begin
          error($sformatf("write-back of line %h that the unit does not hold", w.line));
        end
        wb_active = 1;
        wb_line   = w.line;
        wb_dirty  = w.dirty;
        wb_beat0  = w.data;
        wb_first  = tb_report::cycle;
      end else begin
        home_line   h = get(wb_line);
        line_data_t d = {w.data, wb_beat0};
        wb_active = 0;
        if (w.beat != 1 || w.line != wb_line || w.dirty != wb_dirty) begin
          error($sformatf("write-back beats of line %h out of order or interleaved", wb_line));
        end
        if (h.state != HOME) begin
          // the home keeps its granted copy on a clean write-back, so an update lost that way
          // also fails the line's final check
          if (!wb_dirty && d != memory(wb_line))
            error($sformatf("clean write-back of line %h changed data", wb_line));
          if (wb_dirty) mem[wb_line] = d;
          wb_count[wb_line] = wb_count.exists(wb_line) ? wb_count[wb_line] + 1 : 1;
          wb_dirty_last[wb_line] = wb_dirty;
          if (h.state == GRANTED) held_set[h.line] = 1;
          h.state = HELD;
          line_returned(h, memory(wb_line), wb_first);
          if (snp_out && snp_line == wb_line && h.snoop_missed) snoop_done(h);
        end
        check_line(h);
      end
    end

    if (snp_pending && vif.home_fau_snp_valid && vif.fau_home_snp_ready) begin
      snp_pending = 0;
      snp_out = 1;
      snp_accept = tb_report::cycle;
    end

    if (vif.fau_home_snprsp_valid && vif.home_fau_snprsp_ready) begin
      fau_snprsp_t r = vif.fau_home_snprsp;
      home_line h = get(snp_line);
      // the snoop is answered with its last beat
      if (snp_out && (snp_hit_beat0 || !r.hit)) last_snoop_latency = tb_report::cycle - snp_start;
      if (!snp_out) error("snoop response without a snoop");
      else if (r.id != snp_id)
        error($sformatf("snoop response id %0d, expected %0d", r.id, snp_id));
      else if (!snp_hit_beat0 && !r.hit) begin
        if (r.beat != 0) error("snoop miss with beat 1");
        if (h.state == HOME || snp_expect_miss) snoop_done(h);
        else begin
          held_misses++;
          h.snoop_missed = 1;
          check_line(h);
        end
      end else if (!snp_hit_beat0) begin
        if (r.beat != 0) error("snoop hit starts with beat 1");
        if (h.state != HELD || h.req_parked || snp_expect_miss)
          error($sformatf("snoop hit for line %h that the unit does not hold", snp_line));
        snp_hit_beat0 = 1;
        hit_snoops++;
        snp_beat0 = r.data;
        snp_first = tb_report::cycle;
      end else begin
        line_data_t d = {r.data, snp_beat0};
        if (r.beat != 1 || !r.hit) error("snoop hit beats out of order");
        snp_hit_beat0 = 0;
        if (h.state == HELD) begin
          mem[snp_line] = d;
          snoop_hit_count[snp_line] = snoop_hit_count.exists(snp_line) ?
              snoop_hit_count[snp_line] + 1 : 1;
          line_returned(h, d, snp_first);
        end
        snoop_done(h);
      end
    end
  endfunction
endclass
