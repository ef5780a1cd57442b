// one clock edge: sample what the dut showed in the cycle that ends, update
// the models and drive the next cycle
task automatic step();
  logic                         leave;
  fau_alu_occ_t                 i_op;
  int                           i_line;
  int                           idx;
  int                           set;
  int                           w;
  logic         [NUM_BANKS-1:0] hold;

  cycle++;
  stall_now = alu_sched_stall;

  // region busy against the model count
  for (int r = 0; r < NUM_REGIONS; r++) begin
    if ((region_count[r] > 0) && !sched_regs_region_busy[r]) begin
      fail($sformatf("region %0d has %0d requests but is not busy", r, region_count[r]));
    end
  end

  // requests held behind the reserved entry, seen inside the dut
  if (u_dut.req_valid && u_dut.req_match[RESERVED]) cov[CV_RESERVED_WAIT]++;
  if (u_dut.snoop_end_valid && !u_dut.snoop_end_hit && (u_dut.snoop_end_lte != LTE_W'(RESERVED))
      && (u_dut.u_table.app_vec[u_dut.snoop_end_lte]
          || (store_sched_release_done_valid
              && (store_sched_release_done_lte == u_dut.snoop_end_lte)))) begin
    cov[CV_SNOOP_GONE]++;
  end
  if (u_dut.commit && (u_dut.newfill != '0) && u_dut.eligible[0] && !u_dut.newfill[0]) begin
    cov[CV_FILL_STREAM]++;
  end

  // dispatch
  if (ingress_sched_disp_valid && sched_ingress_disp_ready) begin
    idx = line_index(ingress_sched_disp.line);
    in_use[ingress_sched_disp.entry] = 1'b1;
    line_order[idx].push_back(int'(ingress_sched_disp.entry));
    region_count[ingress_sched_disp.region]++;
    dispatched++;
    ingress_sched_disp_valid <= 1'b0;
  end

  // tag pipeline, three cycles
  store_sched_lookup_res_valid <= res_pipe_valid[1];
  store_sched_lookup_res <= res_pipe[1];
  res_pipe_valid[1] = res_pipe_valid[0];
  res_pipe[1] = res_pipe[0];
  res_pipe_valid[0] = sched_store_lookup_valid;
  if (sched_store_lookup_valid) res_pipe[0] = do_lookup(sched_store_lookup);

  // merged adds
  if (sched_ingress_merge_free_valid) begin
    int e = int'(sched_ingress_merge_free_entry);
    if (!in_use[e]) begin
      fail($sformatf("merge frees idle entry %0d", e));
    end else if (line_order[req_line[e]].size() == 0 || line_order[req_line[e]][0] != e) begin
      fail($sformatf("merge of entry %0d out of line order", e));
    end else begin
      void'(line_order[req_line[e]].pop_front());
      if (line_order[req_line[e]].size() != 0) cov[CV_MERGE_QUEUED]++;
      in_use[e] = 1'b0;
      completed++;
      merged++;
      last_progress = cycle;
      region_count[req_region[e]]--;
      merge_rsp.push_back(int'({req_rid[e], req_tag[e]}));
    end
  end
  if (sched_egress_rsp_valid && egress_sched_rsp_ready) begin
    if (merge_rsp.size() == 0) begin
      fail("completion without a merge");
    end else begin
      int exp = merge_rsp.pop_front();
      if ((int'({sched_egress_rsp.rid, sched_egress_rsp.tag}) != exp)
            || (sched_egress_rsp.status != ST_OK) || (sched_egress_rsp.data != '0)) begin
        fail("merge completion fields");
      end
    end
  end
  egress_sched_rsp_ready <= chance(80);

  // stage I
  if (sched_alu_issue_valid) lte_first_op[sched_alu_issue.lte] = 1'b0;
  leave  = sched_alu_issue_valid && !stall_now;
  i_op   = '0;
  i_line = -1;
  if (sched_ingress_rd_valid != sched_alu_issue_valid
        || (sched_ingress_rd_valid && (sched_ingress_rd_entry != sched_alu_issue.entry))) begin
    fail("request buffer read does not follow stage I");
  end
  if (sched_ingress_free_valid != leave
        || (sched_ingress_free_valid && (sched_ingress_free_entry != sched_alu_issue.entry))) begin
    fail("entry free does not follow stage I");
  end
  if (leave) begin
    int e = int'(sched_alu_issue.entry);
    i_op.valid = 1'b1;
    i_op.lte = sched_alu_issue.lte;
    i_op.loc = sched_alu_issue.loc;
    i_line = req_line[e];
    set = int'(sched_alu_issue.loc.set);
    w = int'(sched_alu_issue.loc.way);
    if (!in_use[e]) fail($sformatf("issue of idle entry %0d", e));
    else if (line_order[i_line].size() == 0 || line_order[i_line][0] != e) begin
      fail($sformatf("entry %0d of line %0d issued out of order", e, i_line));
    end else begin
      void'(line_order[i_line].pop_front());
    end
    if (sched_alu_issue.lte == LTE_W'(RESERVED)) fail("issue from the reserved entry");
    if (!way_valid[set][w] || (way_line[set][w] != line_addr(
            i_line
        )) || (way_evict[set][w] != 0) || way_partial[set][w]) begin
      fail($sformatf(
           "entry %0d issued on line %0d without it resident at %0d/%0d", e, i_line, set, w));
    end
    if ((sched_alu_issue.region != req_region[e])
          || (sched_alu_issue.wordpair != req_offset[e][5:4])) begin
      fail("issue fields");
    end
    in_use[e] = 1'b0;
    slots_out++;
    if (slots_out > int'(ALU_RSP_SLOTS)) fail("more ops issued than egress slots");
    issue_count++;
    if (first_issue < 0) first_issue = cycle;
    last_issue = cycle;
  end

  // alu stages R, D, X, W; a stall holds R and I
  alu_sched_done_valid <= 1'b0;
  alu_sched_slot_ret   <= 1'b0;
  if (occ[3].valid) begin
    completed++;
    last_progress = cycle;
    region_count[occ_region[3]]--;
    if ((pct_ret < 100) && chance(10)) begin
      alu_sched_slot_ret <= 1'b1;
      slots_out--;
    end else begin
      egress_owed++;
    end
  end
  for (int s = ALU_OCC_STAGES - 1; s >= 2; s--) begin
    occ[s] = occ[s-1];
    occ_line[s] = occ_line[s-1];
    occ_region[s] = occ_region[s-1];
  end
  if (stall_now) begin
    occ[1] = '0;
    occ_line[1] = -1;
  end else begin
    occ[1] = occ[0];
    occ_line[1] = occ_line[0];
    occ_region[1] = occ_region[0];
    occ[0] = i_op;
    occ_line[0] = i_line;
    occ_region[0] = int'(sched_alu_issue.region);
  end
  if (occ[3].valid) begin
    alu_sched_done_valid  <= 1'b1;
    alu_sched_done_region <= REGION_W'(occ_region[3]);
  end
  for (int s = 0; s < ALU_OCC_STAGES; s++) alu_occ[s] <= occ[s];
  alu_sched_stall <= chance(pct_stall);
  egress_sched_slot_ret <= 1'b0;
  if ((egress_owed > 0) && chance(pct_ret)) begin
    egress_sched_slot_ret <= 1'b1;
    egress_owed--;
    slots_out--;
  end

  // agent: readown, fill, compack
  if (sched_agent_readown_valid && agent_sched_readown_ready) begin
    fill_t f;
    idx = line_index(sched_agent_readown.line);
    set = int'(fau_set_of(sched_agent_readown.line));
    w   = int'(sched_agent_readown.way);
    if (sched_agent_readown.lte == LTE_W'(RESERVED)) fail("readown for the reserved entry");
    if (line_ack_out[idx]) fail($sformatf("readown of line %0d before its compack", idx));
    if ((find_way(
            sched_agent_readown.line
        ) >= 0) && (way_evict[set][find_way(
            sched_agent_readown.line
        )] == 0)) begin
      fail($sformatf("readown of line %0d while it is held", idx));
    end
    if ((way_pin[set][w] == PIN_NONE)) fail("readown for a way that is not pinned");
    if (way_fill[set][w] ? (way_fill_line[set][w] != sched_agent_readown.line)
                           : way_valid[set][w]) begin
      fail("readown way differs from the way chosen for the line");
    end
    way_fill[set][w] = 1'b1;
    way_fill_line[set][w] = sched_agent_readown.line;
    f.due = cycle + ((scenario == SC_FILL_STREAM) ? 5 : $urandom_range(40, 5));
    f.ro = sched_agent_readown;
    fills.push_back(f);
    if (refill_wait[sched_agent_readown.lte]) cov[CV_REFILL]++;
    refill_wait[sched_agent_readown.lte] = 1'b0;
  end
  agent_sched_readown_ready <= (scenario == SC_FILL_STREAM) || chance(80);
  store_sched_filled_valid  <= 1'b0;
  foreach (fills[i]) begin
    set = int'(fau_set_of(fills[i].ro.line));
    w   = int'(fills[i].ro.way);
    if ((fills[i].due <= cycle) && !way_valid[set][w]
          && !(snoop_pending && (agent_sched_snoop_line == fills[i].ro.line))) begin
      way_valid[set][w] = 1'b1;
      way_line[set][w] = fills[i].ro.line;
      way_fill[set][w] = 1'b0;
      way_partial[set][w] = 1'b0;
      line_ack_out[line_index(fills[i].ro.line)] = 1'b1;
      line_granted[line_index(fills[i].ro.line)] = 1'b1;
      lte_first_op[fills[i].ro.lte] = 1'b1;
      store_sched_filled_valid <= 1'b1;
      store_sched_filled_lte   <= fills[i].ro.lte;
      fills.delete(i);
      break;
    end
  end
  if (sched_agent_compack_valid && agent_sched_compack_ready) begin
    if (lte_first_op[sched_agent_compack.lte]) fail("compack before the first op issued");
    ack_due.push_back(cycle + $urandom_range(30, 1));
    line_granted[line_index(sched_agent_compack.line)] = 1'b0;
    ack_lte.push_back(int'(sched_agent_compack.lte));
    ack_line.push_back(line_index(sched_agent_compack.line));
  end
  agent_sched_compack_ready  <= chance(70);
  agent_sched_ack_done_valid <= 1'b0;
  if ((ack_due.size() != 0) && (ack_due[0] <= cycle)) begin
    void'(ack_due.pop_front());
    agent_sched_ack_done_valid <= 1'b1;
    agent_sched_ack_done_lte   <= LTE_W'(ack_lte.pop_front());
    line_ack_out[ack_line.pop_front()] = 1'b0;
  end

  // store: unpin, release, snoop read, fold
  if (sched_store_unpin_valid) begin
    set = int'(sched_store_unpin.set);
    w   = int'(sched_store_unpin.way);
    if (way_pin[set][w] == PIN_NONE) fail("unpin of a way that is not pinned");
    way_pin[set][w]  = PIN_NONE;
    way_fill[set][w] = 1'b0;
  end
  if (sched_store_release_valid) begin
    release_t rel;
    set = int'(sched_store_release.loc.set);
    w   = int'(sched_store_release.loc.way);
    if (!way_valid[set][w] || op_of_line_busy(way_line[set][w])) fail("release of a busy line");
    if (region_mode(int'(line_index(way_line[set][w])) % 4) != MODE_PASSTHRU) begin
      fail("release of an owned line");
    end
    way_evict[set][w] = 1 << 30;
    rel.due = cycle + $urandom_range(10, 2);
    rel.op = sched_store_release;
    release_q.push_back(rel);
    refill_wait[sched_store_release.lte] = 1'b1;
    cov[CV_RELEASE]++;
  end
  store_sched_release_done_valid <= 1'b0;
  if ((release_q.size() != 0) && (release_q[0].due <= cycle)) begin
    release_t rel = release_q.pop_front();
    way_valid[rel.op.loc.set][rel.op.loc.way]   = 1'b0;
    way_evict[rel.op.loc.set][rel.op.loc.way]   = 0;
    way_partial[rel.op.loc.set][rel.op.loc.way] = 1'b0;
    store_sched_release_done_valid <= 1'b1;
    store_sched_release_done_lte   <= rel.op.lte;
  end
  if (sched_store_snoop_valid) begin
    set = int'(sched_store_snoop.loc.set);
    w   = int'(sched_store_snoop.loc.way);
    if (!(sched_agent_snoop_res_valid && (sched_agent_snoop_res == SNP_HIT))) begin
      fail("snoop read without a hit answer");
    end
    if (!way_valid[set][w] || (way_line[set][w] != agent_sched_snoop_line)) begin
      fail("snoop read of the wrong location");
    end
    if (way_evict[set][w] != 0) fail("snoop read of a line that is being evicted");
    if (snoop_due >= 0) fail("second snoop read");
    snoop_due = cycle + $urandom_range(6, 2);
    if (sched_store_snoop.lte == LTE_W'(RESERVED)) begin
      cov[CV_SNOOP_IDLE]++;
    end else begin
      cov[CV_SNOOP_ACTIVE]++;
      refill_wait[sched_store_snoop.lte] = 1'b1;
    end
    snoop_loc = sched_store_snoop.loc;
  end
  store_sched_snoop_done <= 1'b0;
  if ((snoop_due >= 0) && (snoop_due <= cycle)) begin
    way_valid[snoop_loc.set][snoop_loc.way]   = 1'b0;
    way_partial[snoop_loc.set][snoop_loc.way] = 1'b0;
    store_sched_snoop_done <= 1'b1;
    snoop_due = -1;
  end
  if (sched_store_fold_valid) begin
    if (!way_partial[sched_store_fold.set][sched_store_fold.way]) fail("fold without a partial");
    if (fold_due >= 0) fail("second fold in flight");
    fold_due = cycle + $urandom_range(5, 1);
    cov[CV_FOLD]++;
    fold_loc = sched_store_fold;
  end
  store_sched_fold_done <= 1'b0;
  if ((fold_due >= 0) && (fold_due <= cycle)) begin
    way_partial[fold_loc.set][fold_loc.way] = 1'b0;
    store_sched_fold_done <= 1'b1;
    fold_due = -1;
  end
  for (int s = 0; s < NUM_SETS; s++) begin
    for (int v = 0; v < NUM_WAYS; v++) begin
      if ((way_evict[s][v] > 0) && (way_evict[s][v] < (1 << 30))) begin
        way_evict[s][v]--;
        if (way_evict[s][v] == 0) way_valid[s][v] = 1'b0;
      end
    end
  end
  hold = '0;
  for (int b = 0; b < NUM_BANKS; b++) hold[b] = chance(pct_hold);
  store_sched_bank_hold <= hold;

  // snoops
  if (agent_sched_snoop_valid && sched_agent_snoop_ready) begin
    snoop_taken = 1'b1;
    snoop_start = cycle;
    agent_sched_snoop_valid <= 1'b0;
  end
  if (sched_agent_snoop_res_valid) begin
    idx = line_index(agent_sched_snoop_line);
    w   = find_way(agent_sched_snoop_line);
    if (!snoop_pending || !snoop_taken) fail("snoop answer without a snoop");
    if (cycle - snoop_start > snoop_max) snoop_max = cycle - snoop_start;
    if (sched_agent_snoop_res == SNP_HIT) begin
      if (line_order[idx].size() >= DEEP_QUEUE) cov[CV_DEEP_SNOOP]++;
      if (!sched_store_snoop_valid) fail("hit answer without the snoop read");
      if (op_of_line_busy(agent_sched_snoop_line)) fail("snoop hit before the line drained");
    end else if ((w >= 0) && (way_evict[fau_set_of(agent_sched_snoop_line)][w] == 0)) begin
      fail($sformatf("snoop miss on held line %0d", idx));
    end
    snoop_pending = 1'b0;
    snoop_taken   = 1'b0;
    snoop_count++;
  end else if (snoop_pending && snoop_taken) begin
    if (cycle - snoop_start > SNOOP_LIMIT) fail("snoop never answered");
  end
  if (!snoop_pending && (dispatched < num_reqs) && chance(pct_snoop)) begin
    idx = $urandom_range(hot_lines - 1);
    if (!line_granted[idx]) begin
      snoop_pending = 1'b1;
      agent_sched_snoop_valid <= 1'b1;
      agent_sched_snoop_line  <= line_addr(idx);
      snoop_idx = idx;
    end
  end

  sync_sched_throttle <= (scenario != SC_HOT) && (scenario != SC_FILL_STREAM) && chance(3);

  // new dispatch
  if (!ingress_sched_disp_valid || (ingress_sched_disp_valid && sched_ingress_disp_ready)) begin
    int e = -1;
    int start = $urandom_range(NUM_ENTRIES - 1);
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      int c = (start + k) % NUM_ENTRIES;
      if (e < 0 && !in_use[c]) e = c;
    end
    if ((e >= 0) && (dispatched < num_reqs) && chance(pct_disp)) begin
      fau_disp_t d;
      // requests cluster on the previous line and on a line being snooped
      if (scenario == SC_HOT) idx = 0;
      else if (scenario == SC_FILL_STREAM) begin
        idx = (dispatched < 24) ? 0 : 1 + ((dispatched - 24) / 3) % (NUM_LINES_TB - 1);
      end
      else if (snoop_pending && chance(25)) idx = snoop_idx;
      else if (chance(30)) idx = last_line;
      else idx = $urandom_range(hot_lines - 1);
      last_line = idx;
      d = '0;
      d.entry = ENTRY_W'(e);
      d.line = line_addr(idx);
      d.region = REGION_W'(idx % 4);
      d.mode = region_mode(idx % 4);
      d.opcode = chance(50) ? OP_ADD : fau_op_e'($urandom_range(8));
      d.nr = chance(pct_nr);
      d.size = chance(50) ? SZ_D : SZ_W;
      d.offset = (scenario == SC_HOT) ?
          6'd0 : (d.size == SZ_D) ? 6'($urandom_range(7) * 8) : 6'($urandom_range(15) * 4);
      d.rid = RID_W'($urandom);
      d.tag = TAG_W'($urandom);
      d.addend = 64'($urandom);
      req_line[e] = idx;
      req_offset[e] = d.offset;
      req_region[e] = d.region;
      req_rid[e] = d.rid;
      req_tag[e] = d.tag;
      ingress_sched_disp_valid <= 1'b1;
      ingress_sched_disp <= d;
    end
  end
endtask
