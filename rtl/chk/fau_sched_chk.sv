module fau_sched_chk
  import fau_pkg::*;
#(
    parameter int unsigned RSP_DEPTH = 4,
    parameter int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1),
    parameter int unsigned SLOTS_W   = $clog2(ALU_RSP_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                            ingress_sched_disp_valid,
    input fau_disp_t                       ingress_sched_disp,
    input logic                            sched_ingress_disp_ready,
    input logic                            sched_ingress_free_valid,
    input logic                            sched_ingress_rd_valid,
    input logic                            sched_alu_issue_valid,
    input fau_issue_t                      sched_alu_issue,
    input logic                            alu_sched_stall,
    input logic                            sched_agent_readown_valid,
    input fau_readown_t                    sched_agent_readown,
    input logic                            agent_sched_readown_ready,
    input logic                            sched_agent_compack_valid,
    input fau_compack_t                    sched_agent_compack,
    input logic                            agent_sched_compack_ready,
    input logic                            sched_egress_rsp_valid,
    input fau_rsp_t                        sched_egress_rsp,
    input logic                            egress_sched_rsp_ready,
    input logic                            agent_sched_snoop_valid,
    input logic            [   LINE_W-1:0] agent_sched_snoop_line,
    input logic                            sched_agent_snoop_ready,
    input logic                            sched_agent_snoop_res_valid,
    input fau_snp_res_e                    sched_agent_snoop_res,
    input logic                            sched_store_snoop_valid,
    input logic                            sched_store_lookup_valid,
    input fau_lookup_t                     sched_store_lookup,
    input logic                            store_sched_lookup_res_valid,
    input fau_lookup_res_t                 store_sched_lookup_res,
    input logic                            snoop_idle,
    input logic                            req_valid,
    input logic            [  NUM_LTE-1:0] req_match,
    input logic            [  NUM_LTE-1:0] snoop_match,
    input logic                            action_fire,
    input logic            [  NUM_LTE-1:0] lte_lookup,
    input logic            [  NUM_LTE-1:0] lte_ready,
    input logic            [  NUM_LTE-1:0] eligible,
    input logic                            commit,
    input logic            [    LTE_W-1:0] commit_lte,
    input logic                            merge_valid,
    input logic                            merge_room,
    input logic                            merge_lookup_sent,
    input logic            [RSP_CNT_W-1:0] rsp_count,

    input fau_alu_occ_t [ALU_OCC_STAGES-1:0]            alu_occ,
    input logic                                         sched_store_release_valid,
    input fau_lte_loc_t                                 sched_store_release,
    input logic                                         sched_store_unpin_valid,
    input fau_loc_t                                     sched_store_unpin,
    input logic         [       NUM_LTE-1:0]            lte_closing,
    input logic         [       NUM_LTE-1:0]            lte_pinned,
    input logic         [   NUM_REGIONS-1:0][ENTRY_W:0] region_count,
    input logic                                         region_take,
    input logic         [      REGION_W-1:0]            region_take_index,
    input logic                                         alu_done_valid,
    input logic         [      REGION_W-1:0]            alu_done_region,
    input logic         [      REGION_W-1:0]            merge_region,
    input logic         [       SLOTS_W-1:0]            issue_slots,
    input logic         [               1:0]            merge_flight,
    input logic                                         merge_result,
    input logic                                         alloc_valid,
    input logic         [         LTE_W-1:0]            alloc_lte,
    input logic                                         res_own,
    input logic         [         LTE_W-1:0]            res_lte,
    input logic                                         retry_fire,
    input logic         [         LTE_W-1:0]            retry_lte,
    input logic                                         filled_valid,
    input logic         [         LTE_W-1:0]            filled_lte,
    input logic                                         snoop_stop_valid,
    input logic         [         LTE_W-1:0]            snoop_stop_lte,
    input logic                                         snoop_end_valid,
    input logic                                         snoop_end_hit,
    input logic         [         LTE_W-1:0]            snoop_end_lte,
    input logic                                         release_done_valid,
    input logic         [         LTE_W-1:0]            release_done_lte,
    input logic                                         release_start,
    input logic         [         LTE_W-1:0]            release_lte,
    input logic                                         retire,
    input logic         [         LTE_W-1:0]            retire_lte,

    input logic                                  disp_take,
    input logic     [  NUM_LTE-1:0][        3:0] lte_state,
    input logic     [  NUM_LTE-1:0][ LINE_W-1:0] lte_line,
    input fau_loc_t [  NUM_LTE-1:0]              lte_loc,
    input logic     [  NUM_LTE-1:0][ENTRY_W-1:0] head_entry,
    input logic     [          2:0]              snoop_state,
    input logic     [    LTE_W-1:0]              snoop_target,
    input logic     [  ENTRY_W-1:0]              merge_entry,
    input logic                                  rr_used,
    input logic     [  NUM_LTE-1:0]              lte_queued,
    input logic                                  throttle,
    input logic     [NUM_BANKS-1:0]              store_bank_hold,
    input logic     [   BANK_W-1:0]              pick_bank
);

  localparam int unsigned RESERVED = NUM_LTE - 1;
  localparam int unsigned PICKS_W = $clog2(ISSUE_BURST + 2);

  // state encodings of fau_sched_table and fau_sched_snoop
  localparam logic [3:0] S_READY = 4'd4;
  localparam logic [3:0] S_LOOKUP = 4'd1;
  localparam logic [3:0] S_WAIT_WAY = 4'd2;
  localparam logic [3:0] S_FILL = 4'd3;
  localparam logic [3:0] S_SNOOPED = 4'd5;
  localparam logic [3:0] S_GONE = 4'd7;
  localparam logic [3:0] S_RETIRE = 4'd8;
  localparam logic [2:0] SN_DRAIN = 3'd5;

  logic [NUM_LTE-1:0][3:0] state_events;
  logic [NUM_LTE-1:0] release_busy;
  logic snoop_answered_q;

  // requests in arrival order
  logic [NUM_ENTRIES-1:0] pend_q;
  logic [NUM_ENTRIES-1:0][LINE_W-1:0] pend_line_q;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_q;
  logic [ENTRY_W-1:0] commit_entry;
  logic commit_in_order;
  logic merge_in_order;
  logic retire_clean;

  // picks since the last round-robin pick, and round-robin picks of other
  // lines while a line stays eligible
  logic [PICKS_W-1:0] other_picks_q;
  logic [NUM_LTE-1:0][LTE_W-1:0] rr_others_q;

  // stage I and the alu stages
  fau_alu_occ_t [ALU_OCC_STAGES:0] ops;
  logic [ALU_OCC_STAGES:0] op_line_ok;

  // events that move an entry between states
  always_comb begin
    for (int e = 0; e < NUM_LTE; e++) begin
      state_events[e] = 4'(alloc_valid && (alloc_lte == LTE_W'(e)))
          + 4'(res_own && (res_lte == LTE_W'(e)))
          + 4'(retry_fire && (retry_lte == LTE_W'(e)))
          + 4'(filled_valid && (filled_lte == LTE_W'(e)))
          + 4'(snoop_stop_valid && (snoop_stop_lte == LTE_W'(e)))
          + 4'(snoop_end_valid && (snoop_end_lte == LTE_W'(e))
               && (snoop_end_hit || (e == RESERVED)))
          + 4'(release_done_valid && (release_done_lte == LTE_W'(e)))
          + 4'(release_start && (release_lte == LTE_W'(e)))
          + 4'(retire && (retire_lte == LTE_W'(e)));
    end
  end

  // ops of each entry in stage I or in the alu
  always_comb begin
    release_busy = '0;
    if (sched_alu_issue_valid) release_busy[sched_alu_issue.lte] = 1'b1;
    for (int s = 0; s < ALU_OCC_STAGES; s++) begin
      if (alu_occ[s].valid) release_busy[alu_occ[s].lte] = 1'b1;
    end
  end

  // handshakes hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_agent_readown_valid && !agent_sched_readown_ready
    |=> sched_agent_readown_valid && $stable(
      sched_agent_readown
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_agent_compack_valid && !agent_sched_compack_ready
    |=> sched_agent_compack_valid && $stable(
      sched_agent_compack
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_egress_rsp_valid && !egress_sched_rsp_ready
    |=> sched_egress_rsp_valid && $stable(
      sched_egress_rsp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_alu_issue_valid && alu_sched_stall
    |=> sched_alu_issue_valid && $stable(
      sched_alu_issue
  ));

  // partners keep their own transfers
  assume property (@(posedge clk) disable iff (!rst_n)
    ingress_sched_disp_valid && !sched_ingress_disp_ready
    |=> ingress_sched_disp_valid && $stable(
      ingress_sched_disp
  ));
  assume property (@(posedge clk) disable iff (!rst_n)
    agent_sched_snoop_valid && !sched_agent_snoop_ready
    |=> agent_sched_snoop_valid && $stable(
      agent_sched_snoop_line
  ));

  // one line table entry per line
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_match));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(snoop_match));

  // requests never queue on the reserved entry
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_match[RESERVED] |-> !action_fire);
  assert property (@(posedge clk) disable iff (!rst_n) !eligible[RESERVED]);
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_alu_issue_valid |-> sched_alu_issue.lte != LTE_W'(RESERVED));
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_agent_readown_valid |-> sched_agent_readown.lte != LTE_W'(RESERVED));
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_store_lookup_valid && (sched_store_lookup.kind != LK_SNOOP)
    |-> sched_store_lookup.lte != LTE_W'(RESERVED));

  // issue only from eligible lines, which are ready and hold a pinned way
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> eligible[commit_lte]);
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> lte_ready[commit_lte]);
  for (genvar e = 0; e < NUM_LTE; e++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n) lte_ready[e] |-> lte_pinned[e]);
    assert property (@(posedge clk) disable iff (!rst_n) state_events[e] <= 4'd1);
  end

  // a closing entry takes no request, and a release finds its line drained
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && ((req_match & lte_closing) != '0) |-> !action_fire);
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_store_release_valid |-> !release_busy[sched_store_release.lte]);
  for (genvar s = 0; s < ALU_OCC_STAGES; s++) begin : g_unpin
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_store_unpin_valid && alu_occ[s].valid |-> alu_occ[s].loc != sched_store_unpin);
  end

  // an activation result finds its entry in lookup
  assert property (@(posedge clk) disable iff (!rst_n)
    store_sched_lookup_res_valid && (store_sched_lookup_res.kind != LK_SNOOP)
    |-> lte_lookup[store_sched_lookup_res.lte]);
  assert property (@(posedge clk) disable iff (!rst_n)
    store_sched_lookup_res_valid && store_sched_lookup_res.merged
    |-> store_sched_lookup_res.kind == LK_MERGE);

  // one snoop answer per snoop taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snoop_answered_q <= 1'b0;
    else if (agent_sched_snoop_valid && sched_agent_snoop_ready) snoop_answered_q <= 1'b0;
    else if (sched_agent_snoop_res_valid) snoop_answered_q <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    sched_agent_snoop_res_valid |-> !snoop_answered_q && !snoop_idle);
  assert property (@(posedge clk) disable iff (!rst_n) snoop_idle && !$past(
      snoop_idle
  ) |-> snoop_answered_q);

  // per-line order
  function automatic logic pop_ok(logic [ENTRY_W-1:0] entry, logic [LINE_W-1:0] line);
    pop_ok = pend_q[entry] && (pend_line_q[entry] == line);
    for (int y = 0; y < NUM_ENTRIES; y++) begin
      if (pend_q[y] && older_q[y][entry] && (pend_line_q[y] == line)) pop_ok = 1'b0;
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else begin
      for (int x = 0; x < NUM_ENTRIES; x++) begin
        if ((commit && (commit_entry == ENTRY_W'(x)))
            || (merge_valid && (merge_entry == ENTRY_W'(x)))) begin
          pend_q[x] <= 1'b0;
        end
        if (disp_take && (ingress_sched_disp.entry == ENTRY_W'(x))) pend_q[x] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (disp_take) begin
      pend_line_q[ingress_sched_disp.entry] <= ingress_sched_disp.line;
      older_q[ingress_sched_disp.entry] <= '0;
      for (int y = 0; y < NUM_ENTRIES; y++) older_q[y][ingress_sched_disp.entry] <= pend_q[y];
    end
  end

  always_comb begin
    commit_entry = head_entry[commit_lte];
    commit_in_order = pop_ok(commit_entry, lte_line[commit_lte]);
    merge_in_order = pop_ok(merge_entry, lte_line[res_lte]);
    retire_clean = 1'b1;
    for (int x = 0; x < NUM_ENTRIES; x++) begin
      if (pend_q[x] && (pend_line_q[x] == lte_line[retire_lte])) retire_clean = 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    disp_take |-> !pend_q[ingress_sched_disp.entry]);
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> commit_in_order);
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> merge_in_order);
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> retire_clean);

  // an entry waiting for its line holds requests, and a gone or retiring one none
  for (genvar e = 0; e < NUM_LTE - 1; e++) begin : g_queue
    assert property (@(posedge clk) disable iff (!rst_n)
      (lte_state[e] == S_LOOKUP) || (lte_state[e] == S_WAIT_WAY) || (lte_state[e] == S_FILL)
      |-> lte_queued[e]);
    assert property (@(posedge clk) disable iff (!rst_n)
      (lte_state[e] == S_GONE) || (lte_state[e] == S_RETIRE) |-> !lte_queued[e]);
  end

  // ops in flight keep their line ready, or snooped while it drains
  always_comb begin
    ops[0] = '{valid: sched_alu_issue_valid, lte: sched_alu_issue.lte, loc: sched_alu_issue.loc};
    for (int s = 0; s < ALU_OCC_STAGES; s++) ops[s+1] = alu_occ[s];
    for (int s = 0; s <= ALU_OCC_STAGES; s++) begin
      op_line_ok[s] = (lte_loc[ops[s].lte] == ops[s].loc)
          && ((lte_state[ops[s].lte] == S_READY)
              || ((lte_state[ops[s].lte] == S_SNOOPED) && (snoop_state == SN_DRAIN)
                  && (snoop_target == ops[s].lte)));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) commit |-> lte_state[commit_lte] == S_READY);
  for (genvar s = 0; s <= ALU_OCC_STAGES; s++) begin : g_op
    assert property (@(posedge clk) disable iff (!rst_n) ops[s].valid |-> op_line_ok[s]);
  end

  // issue progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_picks_q <= '0;
      rr_others_q   <= '0;
    end else begin
      if (commit && rr_used) other_picks_q <= '0;
      else if (commit && (other_picks_q <= PICKS_W'(ISSUE_BURST))) begin
        other_picks_q <= other_picks_q + 1'b1;
      end
      for (int e = 0; e < NUM_LTE; e++) begin
        if (!eligible[e] || (commit && (commit_lte == LTE_W'(e)))) rr_others_q[e] <= '0;
        else if (commit && rr_used && (rr_others_q[e] < LTE_W'(NUM_LTE - 1))) begin
          rr_others_q[e] <= rr_others_q[e] + 1'b1;
        end
      end
    end
  end

  // an eligible line issues whenever the alu, a slot, the synchronization
  // unit and the bank of the chosen head allow
  assert property (@(posedge clk) disable iff (!rst_n)
    (eligible != '0) && !throttle && (issue_slots != '0) && !(sched_alu_issue_valid && alu_sched_stall)
    && !store_bank_hold[pick_bank] |-> commit);

  // no op issues to a bank held in its pick cycle
  logic [NUM_BANKS-1:0] bank_hold_past_q;

  always_ff @(posedge clk) bank_hold_past_q <= store_bank_hold;

  assert property (@(posedge clk) disable iff (!rst_n)
    commit |=> sched_alu_issue_valid
               && !bank_hold_past_q[fau_bank_of(
      sched_alu_issue.loc, sched_alu_issue.wordpair
  ).bank]);
  assert property (@(posedge clk) disable iff (!rst_n) other_picks_q <= PICKS_W'(ISSUE_BURST));
  for (genvar e = 0; e < NUM_LTE; e++) begin : g_progress
    assert property (@(posedge clk) disable iff (!rst_n) rr_others_q[e] <= LTE_W'(NUM_LTE - 2));
  end

  // counter bounds
  // A request buffer entry is freed when its op leaves stage I, so a region
  // can count its ops in R, D, X and W on top of a full buffer.
  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    assert property (@(posedge clk) disable iff (!rst_n)
      region_count[r] <= (ENTRY_W + 1)'(NUM_ENTRIES + ALU_OCC_STAGES));
    assert property (@(posedge clk) disable iff (!rst_n)
      region_count[r] == '0 && !(region_take && region_take_index == REGION_W'(r))
      |-> !(alu_done_valid && alu_done_region == REGION_W'(r))
          && !(merge_valid && merge_region == REGION_W'(r)));
  end
  assert property (@(posedge clk) disable iff (!rst_n) issue_slots <= SLOTS_W'(ALU_RSP_SLOTS));

  // merge completions always find room
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(rsp_count) + 32'(merge_flight) <= RSP_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) merge_flight == 2'd0 |-> !merge_result);
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_flight == 2'd3 && merge_lookup_sent |-> merge_result);
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_valid |-> rsp_count < RSP_CNT_W'(RSP_DEPTH));

endmodule

bind fau_sched fau_sched_chk #(
    .RSP_DEPTH(RSP_DEPTH)
) u_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingress_sched_disp_valid(ingress_sched_disp_valid),
    .ingress_sched_disp(ingress_sched_disp),
    .sched_ingress_disp_ready(sched_ingress_disp_ready),
    .sched_ingress_free_valid(sched_ingress_free_valid),
    .sched_ingress_rd_valid(sched_ingress_rd_valid),
    .sched_alu_issue_valid(sched_alu_issue_valid),
    .sched_alu_issue(sched_alu_issue),
    .alu_sched_stall(alu_sched_stall),
    .sched_agent_readown_valid(sched_agent_readown_valid),
    .sched_agent_readown(sched_agent_readown),
    .agent_sched_readown_ready(agent_sched_readown_ready),
    .sched_agent_compack_valid(sched_agent_compack_valid),
    .sched_agent_compack(sched_agent_compack),
    .agent_sched_compack_ready(agent_sched_compack_ready),
    .sched_egress_rsp_valid(sched_egress_rsp_valid),
    .sched_egress_rsp(sched_egress_rsp),
    .egress_sched_rsp_ready(egress_sched_rsp_ready),
    .agent_sched_snoop_valid(agent_sched_snoop_valid),
    .agent_sched_snoop_line(agent_sched_snoop_line),
    .sched_agent_snoop_ready(sched_agent_snoop_ready),
    .sched_agent_snoop_res_valid(sched_agent_snoop_res_valid),
    .sched_agent_snoop_res(sched_agent_snoop_res),
    .sched_store_snoop_valid(sched_store_snoop_valid),
    .sched_store_lookup_valid(sched_store_lookup_valid),
    .sched_store_lookup(sched_store_lookup),
    .store_sched_lookup_res_valid(store_sched_lookup_res_valid),
    .store_sched_lookup_res(store_sched_lookup_res),
    .snoop_idle(snoop_idle),
    .req_valid(req_valid),
    .req_match(req_match),
    .snoop_match(snoop_match),
    .action_fire(action_fire),
    .lte_lookup(lte_lookup),
    .lte_ready(lte_ready),
    .eligible(eligible),
    .commit(commit),
    .commit_lte(commit_lte),
    .merge_valid(merge_valid),
    .merge_room(merge_room),
    .merge_lookup_sent(sched_store_lookup_valid && (sched_store_lookup.kind == LK_MERGE)),
    .rsp_count(rsp_count),
    .alu_occ(alu_occ),
    .sched_store_release_valid(sched_store_release_valid),
    .sched_store_release(sched_store_release),
    .sched_store_unpin_valid(sched_store_unpin_valid),
    .sched_store_unpin(sched_store_unpin),
    .lte_closing(lte_closing),
    .lte_pinned(u_table.pinned_q),
    .region_count(region_count_q),
    .region_take(disp_take),
    .region_take_index(ingress_sched_disp.region),
    .alu_done_valid(alu_sched_done_valid),
    .alu_done_region(alu_sched_done_region),
    .merge_region(merge_region),
    .issue_slots(u_issue.slots_q),
    .merge_flight(merge_flight),
    .merge_result(u_table.res_own && (store_sched_lookup_res.kind == LK_MERGE)),
    .alloc_valid(alloc_valid),
    .alloc_lte(alloc_lte),
    .res_own(u_table.res_own),
    .res_lte(u_table.res_lte),
    .retry_fire(u_table.retry_fire),
    .retry_lte(u_table.retry_lte),
    .filled_valid(store_sched_filled_valid),
    .filled_lte(store_sched_filled_lte),
    .snoop_stop_valid(snoop_stop_valid),
    .snoop_stop_lte(snoop_stop_lte),
    .snoop_end_valid(snoop_end_valid),
    .snoop_end_hit(snoop_end_hit),
    .snoop_end_lte(snoop_end_lte),
    .release_done_valid(store_sched_release_done_valid),
    .release_done_lte(store_sched_release_done_lte),
    .release_start(u_table.release_start),
    .release_lte(u_table.release_lte),
    .retire(u_table.retire),
    .retire_lte(u_table.retire_lte),
    .disp_take(disp_take),
    .lte_state(u_table.state_q),
    .lte_line(lte_line),
    .lte_loc(lte_loc),
    .head_entry(head_entry),
    .snoop_state(u_snoop.state_q),
    .snoop_target(u_snoop.target_q),
    .merge_entry(merge_entry),
    .rr_used(u_issue.rr_used),
    .lte_queued(u_table.queued_q),
    .throttle(sync_sched_throttle),
    .store_bank_hold(store_sched_bank_hold),
    .pick_bank(u_issue.pick_bank.bank)
);
