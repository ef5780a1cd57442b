class fau_scoreboard;
  // a PASSTHRU line must start to leave within this many cycles of its last answer
  localparam longint RELEASE_LIMIT = 1000;
  // a write answered this long before the earliest time-out of its waiter has won the race
  localparam longint RACE_MARGIN = 64;

  tb_config                      cfg;
  line_model                     lines         [     line_t];
  fau_region_t                   regions       [NUM_REGIONS];
  fau_region_t                   shadow        [NUM_REGIONS];
  fau_region_t                   applied       [NUM_REGIONS];
  bit          [NUM_REGIONS-1:0] apply_mask;
  tb_op                          held_for_apply[          $];
  longint                        last_accept   [     line_t];
  longint                        last_leaving  [     line_t];
  longint                        release_due   [     line_t];
  tb_op                          waiters       [     line_t] [$];
  tb_op                          later_ops     [     line_t] [$];
  longint                        out_first     [     line_t] [$];

  function new(tb_config cfg);
    this.cfg = cfg;
  endfunction

  function line_model get(line_t line);
    if (!lines.exists(line)) lines[line] = new(line, cfg);
    return lines[line];
  endfunction

  function bit size_allowed(fau_op_e opcode, fau_size_e size);
    case (opcode)
      OP_CAS:     return size == SZ_D || size == SZ_Q;
      OP_BARRIER: return size != 2'd3;
      default:    return (opcode <= OP_WAITNE) && (size == SZ_W || size == SZ_D);
    endcase
  endfunction

  // lowest enabled region that holds the address, or -1
  function int region_of(fau_region_t map[NUM_REGIONS], bit [ADDR_W-1:0] addr);
    foreach (map[i]) begin
      if (map[i].en && map[i].base <= addr[47:12] && addr[47:12] <= map[i].limit) return i;
    end
    return -1;
  endfunction

  function fau_status_e expect_status(fau_req_hdr_t hdr, fau_region_t map[NUM_REGIONS]);
    if (hdr.opcode > OP_BARRIER || hdr.size == 2'd3 || !size_allowed(
            hdr.opcode, hdr.size
        ) || (hdr.nr && hdr.opcode >= OP_CAS)) begin
      return ST_ERR_OPCODE;
    end
    if (hdr.opcode != OP_BARRIER) begin
      if (int'(hdr.addr[3:0]) % size_bytes(hdr.size) != 0) return ST_ERR_ALIGN;
      if (region_of(map, hdr.addr) < 0) return ST_ERR_REGION;
    end else if (hdr.aux[16:8] == 0 || hdr.aux[16:8] > 256) begin
      return ST_ERR_BARRIER;
    end
    return ST_OK;
  endfunction

  // region registers as the unit's shadow copy holds them
  function void register_write(bit [11:0] addr, bit [31:0] data);
    int n;
    if (addr == 12'h008) begin
      apply_written(data[NUM_REGIONS-1:0]);
      return;
    end
    if (addr < 12'h100 || addr >= 12'h100 + 12'(32 * NUM_REGIONS)) return;
    n = int'(addr - 12'h100) / 32;
    case (addr[4:0])
      5'h00:   shadow[n].base[19:0] = data[31:12];
      5'h04:   shadow[n].base[PAGE_W-1:20] = data[PAGE_W-21:0];
      5'h08:   shadow[n].limit[19:0] = data[31:12];
      5'h0c:   shadow[n].limit[PAGE_W-1:20] = data[PAGE_W-21:0];
      5'h10: begin
        shadow[n].en   = data[0];
        shadow[n].mode = fau_mode_e'(data[1]);
      end
      default: ;
    endcase
  endfunction

  // a read that shows no region pending means the apply has taken effect
  function void register_read(bit [11:0] addr, bit [31:0] data);
    if ((addr == 12'h008 && data[NUM_REGIONS-1:0] == 0) || (addr == 12'h004 && !data[0]))
      apply_taken();
  endfunction

  // an APPLY written while another is pending joins it
  function void apply_written(bit [NUM_REGIONS-1:0] mask);
    if (mask == 0) return;
    if (apply_mask == 0) applied = regions;
    foreach (applied[i]) if (mask[i]) applied[i] = shadow[i];
    apply_mask |= mask;
  endfunction

  // the requests held for the apply are checked against the new table, in arrival order
  function void apply_taken();
    if (apply_mask == 0) return;
    regions = applied;
    apply_mask = 0;
    foreach (held_for_apply[i]) begin
      held_for_apply[i].held_for_apply = 0;
      check_in(held_for_apply[i]);
    end
    held_for_apply.delete();
  endfunction

  // requests accepted from an APPLY write on wait for it
  function void accept(tb_op o);
    if (o.opcode() <= OP_WAITNE) begin
      last_accept[o.line] = o.send_cycle;
      release_due.delete(o.line);
    end
    if (apply_mask != 0) begin
      o.held_for_apply = 1;
      held_for_apply.push_back(o);
    end else begin
      check_in(o);
    end
  endfunction

  function void check_in(tb_op o);
    int region = region_of(regions, o.flit.hdr.addr);
    o.expected = expect_status(o.flit.hdr, regions);
    o.mode = region >= 0 ? regions[region].mode : MODE_OWNED;
    o.line_op = o.expected == ST_OK && o.opcode() <= OP_WAITNE;
    if (o.line_op) get(o.line).add_op(o);
    if (o.line_op && o.is_waitne()) waiters[o.line].push_back(o);
  endfunction

  // first beat of the first line-out that the waiter can have parked before
  function longint parked_until(tb_op waiter);
    if (out_first.exists(waiter.line)) begin
      foreach (out_first[waiter.line][i])
      if (out_first[waiter.line][i] > waiter.send_cycle) return out_first[waiter.line][i];
    end
    return 64'h7fff_ffff_ffff_ffff;
  endfunction

  // a write answered from this cycle on may have raced the waiter's time-out
  function longint race_from(tb_op waiter);
    longint timeout = longint'(waiter.flit.hdr.aux[TIMEOUT_W-1:0]);
    if (waiter.rsp_status != ST_TIMEOUT || timeout == 0) return 64'h7fff_ffff_ffff_ffff;
    return waiter.send_cycle + timeout - RACE_MARGIN;
  endfunction

  function bit [127:0] waiter_bytes(tb_op waiter, tb_op o, bit [127:0] value);
    return (value >> (8 * (waiter.offset - o.offset))) & size_mask(waiter.flit.hdr.size);
  endfunction

  function bit overlaps(tb_op waiter, tb_op o);
    return o.offset < waiter.offset + waiter.nbytes && waiter.offset < o.offset + o.nbytes;
  endfunction

  // The waiter's word holds A until a later write changes it, so a non-returning op that
  // changes a word holding A proves a change whatever came between. Bytes of the op outside
  // the word are tried at both ends of the signed and unsigned range, which covers every
  // carry and compare outcome that they can decide.
  function bit forces_change(tb_op waiter, tb_op o);
    bit [127:0] value_a = waiter.flit.payload[127:0] & size_mask(waiter.flit.hdr.size);
    bit [31:0] others[4] = '{32'h0000_0000, 32'hffff_ffff, 32'h8000_0000, 32'h7fff_ffff};
    foreach (others[n]) begin
      bit [127:0] old = '0;
      bit [127:0] after;
      bit [127:0] word = value_a;
      for (int i = 0; i < o.nbytes; i++) begin
        int k = o.offset + i - waiter.offset;
        old[8*i+:8] = (k >= 0 && k < waiter.nbytes) ? value_a[8*k+:8] : others[n][8*(i%4)+:8];
      end
      after = amo_result(o.opcode(), o.flit.hdr.size, old, o.flit.payload);
      for (int i = 0; i < o.nbytes; i++) begin
        int k = o.offset + i - waiter.offset;
        if (k >= 0 && k < waiter.nbytes) word[8*k+:8] = after[8*i+:8];
      end
      if (word == value_a) return 0;
    end
    return 1;
  endfunction

  // An operation accepted after a waiter takes effect after it, so if it was answered before
  // the line left it found the waiter parked. A word it saw or left differing must have woken
  // the waiter.
  function bit saw_change(tb_op waiter, tb_op o);
    bit [127:0] value_a = waiter.flit.payload[127:0] & size_mask(waiter.flit.hdr.size);
    bit [127:0] after;
    if (o.send_cycle <= waiter.send_cycle) return 0;
    if (o.rsp_cycle >= parked_until(waiter) || o.rsp_cycle >= race_from(waiter)) return 0;
    if (o.flit.hdr.nr) return overlaps(waiter, o) && forces_change(waiter, o);
    if (o.offset > waiter.offset || o.offset + o.nbytes < waiter.offset + waiter.nbytes) return 0;
    if (waiter_bytes(waiter, o, o.rsp_data) != value_a) return 1;
    if (o.is_waitne()) return 0;
    after = amo_result(o.opcode(), o.flit.hdr.size, o.rsp_data, o.flit.payload);
    return waiter_bytes(waiter, o, after) != value_a;
  endfunction

  function void missed_wake(tb_op waiter, tb_op o);
    string seen = o.flit.hdr.nr ? "which changes a word holding A," : $sformatf(
        "which read %h,", o.rsp_data
    );
    tb_report::error($sformatf(
                     "%s: answered %0d, but %s was accepted after it in %0d, %s and was answered in %0d before the line left",
                     waiter.describe(),
                     waiter.rsp_status,
                     o.describe(),
                     o.send_cycle,
                     seen,
                     o.rsp_cycle
                     ));
  endfunction

  // waiters answered RECHECK or TIMEOUT against the later answers on their line
  function void check_parked(tb_op o);
    bit later = o.rsp_status == ST_OK;
    bit parked = o.is_waitne() && o.rsp_status inside {ST_RECHECK, ST_TIMEOUT};
    bit after_waiter = 0;
    bit flagged = 0;
    tb_op kept[$];

    if (parked && later_ops.exists(o.line)) begin
      foreach (later_ops[o.line][i]) begin
        if (!flagged && saw_change(o, later_ops[o.line][i])) begin
          missed_wake(o, later_ops[o.line][i]);
          flagged = 1;
        end
      end
    end

    foreach (waiters[o.line][i]) begin
      tb_op waiter = waiters[o.line][i];
      if (waiter.responded) begin
        if (!(waiter.rsp_status inside {ST_RECHECK, ST_TIMEOUT}) || (waiter == o && flagged))
          continue;
        if (later && saw_change(waiter, o)) begin
          missed_wake(waiter, o);
          continue;
        end
        // no later answer can meet it
        if (parked_until(waiter) < tb_report::cycle || race_from(waiter) <= tb_report::cycle)
          continue;
      end
      if (waiter.send_cycle < o.send_cycle) after_waiter = 1;
      kept.push_back(waiter);
    end
    waiters[o.line] = kept;
    if (kept.size() == 0) later_ops.delete(o.line);
    else if (later && after_waiter) later_ops[o.line].push_back(o);
  endfunction

  function void check_waitne(tb_op o);
    longint timeout = longint'(o.flit.hdr.aux[TIMEOUT_W-1:0]);
    if (o.rsp_status != ST_TIMEOUT) return;
    if (timeout == 0)
      tb_report::error($sformatf("%s: time-out without a time-out set", o.describe()));
    else if (o.rsp_cycle - o.send_cycle < timeout)
      tb_report::error($sformatf(
                       "%s: time-out %0d cycles after acceptance, before its %0d",
                       o.describe(),
                       o.rsp_cycle - o.send_cycle,
                       timeout
                       ));
  endfunction

  function void response(tb_op o);
    bit status_ok;
    // a held request is answered only after the apply took effect
    if (o.held_for_apply) apply_taken();
    if (o.expected != ST_OK) status_ok = o.rsp_status == o.expected;
    else if (o.opcode() == OP_WAITNE)
      status_ok = o.rsp_status inside {ST_OK, ST_RECHECK, ST_TIMEOUT, ST_RETRY};
    else if (o.opcode() == OP_BARRIER)
      status_ok = o.rsp_status inside {ST_OK, ST_ABORTED, ST_RETRY, ST_ERR_BARRIER};
    else status_ok = o.rsp_status == ST_OK;
    if (!status_ok) begin
      tb_report::error($sformatf(
                       "%s: status %0d, expected %0d", o.describe(), o.rsp_status, o.expected));
      return;
    end
    if (o.rsp_status != ST_OK || o.flit.hdr.nr) begin
      if (o.rsp_data != 0)
        tb_report::error($sformatf(
                         "%s: status %0d with data %h", o.describe(), o.rsp_status, o.rsp_data));
    end else if (o.opcode() <= OP_WAITNE && (o.rsp_data & ~size_mask(o.flit.hdr.size)) != 0) begin
      tb_report::error($sformatf("%s: data %h wider than the operand", o.describe(), o.rsp_data));
    end
    if (o.opcode() == OP_WAITNE) check_waitne(o);
    if (o.line_op) check_parked(o);
    if (o.line_op) get(o.line).response(o);
    if (o.line_op) expect_release(o);
  endfunction

  // a PASSTHRU line leaves after the last operation accepted on it
  function void expect_release(tb_op o);
    if (o.mode != MODE_PASSTHRU || last_accept[o.line] != o.send_cycle) return;
    if (last_leaving.exists(o.line) && last_leaving[o.line] >= o.send_cycle) return;
    release_due[o.line] = tb_report::cycle + RELEASE_LIMIT;
  endfunction

  // a write-back beat or snoop hit beat of the line is offered
  function void leaving(line_t line);
    last_leaving[line] = tb_report::cycle;
    release_due.delete(line);
  endfunction

  function void check_releases();
    line_t late[$];
    foreach (release_due[l]) if (release_due[l] < tb_report::cycle) late.push_back(l);
    foreach (late[i]) begin
      tb_report::error(
          $sformatf(
          "PASSTHRU line %h still held %0d cycles after its last answer", late[i], RELEASE_LIMIT));
      release_due.delete(late[i]);
    end
  endfunction

  function void line_in(line_t line, line_data_t data);
    get(line).line_in(data);
  endfunction

  function void line_out(line_t line, line_data_t data, longint first, longint last);
    out_first[line].push_back(first);
    get(line).line_out(data, first, last);
  endfunction

  function void reset();
    lines.delete();
    foreach (regions[i]) begin
      regions[i] = '0;
      shadow[i]  = '0;
      applied[i] = '0;
    end
    apply_mask = 0;
    held_for_apply.delete();
    last_accept.delete();
    last_leaving.delete();
    release_due.delete();
    waiters.delete();
    later_ops.delete();
    out_first.delete();
  endfunction

  function bit final_check();
    bit ok = 1;
    if (held_for_apply.size() > 0) begin
      tb_report::error($sformatf("%0d requests still wait for an apply", held_for_apply.size()));
      ok = 0;
    end
    foreach (lines[l]) if (!lines[l].final_check()) ok = 0;
    return ok;
  endfunction
endclass
