module fau_sched_progress
  import fau_pkg::*;
(
    input logic                 clk,
    input logic [    LTE_W-1:0] track_lte,
    input logic [  NUM_LTE-1:0] eligible,
    input logic [  NUM_LTE-1:0] fill,
    input logic [NUM_BANKS-1:0] bank_hold,
    input logic                 stall,
    input logic                 alu_slot_ret,
    input logic                 egress_slot_ret,
    input logic                 throttle
);

  localparam int unsigned RESERVED = NUM_LTE - 1;
  localparam int unsigned SLOT_W = $clog2(ALU_RSP_SLOTS + 1);
  localparam int unsigned COUNT_W = $clog2(ISSUE_BURST + 2);

  logic                                   rst_n = 1'b0;
  logic       [  LTE_W-1:0]               track_q = '0;
  logic       [NUM_LTE-1:0]               ack_need_q = '0;
  logic       [ SLOT_W-1:0]               out_q = '0;
  logic       [COUNT_W-1:0]               other_picks_q = '0;
  logic       [  LTE_W-1:0]               rr_others_q = '0;
  logic                                   rr_commit;

  logic       [NUM_LTE-1:0]               newfill;
  logic       [NUM_LTE-1:0][ ENTRY_W-1:0] head_entry;
  logic       [NUM_LTE-1:0][         1:0] head_wordpair;
  logic       [NUM_LTE-1:0][REGION_W-1:0] head_region;
  fau_loc_t   [NUM_LTE-1:0]               lte_loc;
  logic                                   commit;
  logic       [  LTE_W-1:0]               commit_lte;
  logic                                   sched_alu_issue_valid;
  fau_issue_t                             sched_alu_issue;
  logic                                   alu_sched_stall;
  logic                                   alu_sched_slot_ret;
  logic                                   egress_sched_slot_ret;
  // verilator lint_off UNUSEDSIGNAL
  logic                                   sched_ingress_rd_valid;
  logic       [ENTRY_W-1:0]               sched_ingress_rd_entry;
  logic                                   sched_ingress_free_valid;
  logic       [ENTRY_W-1:0]               sched_ingress_free_entry;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) rst_n <= 1'b1;

  // the line table: the reserved entry is never eligible, and a line is a new
  // fill from its install until its first op issues
  always_comb begin
    assume (!eligible[RESERVED]);
    if (!rst_n) assume (eligible == '0);
  end

  assign newfill = eligible & ack_need_q;

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_LTE; e++) begin
      if (commit && (commit_lte == LTE_W'(e))) ack_need_q[e] <= 1'b0;
      else if (fill[e] && !eligible[e]) ack_need_q[e] <= 1'b1;
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_LTE; e++) begin
      head_entry[e]    = ENTRY_W'(e);
      head_wordpair[e] = '0;
      head_region[e]   = '0;
      lte_loc[e]       = '0;
    end
  end

  // alu and egress: a stall needs an op in stage R, and every slot taken comes back once
  assign alu_sched_stall = stall && rst_n;
  assign alu_sched_slot_ret = alu_slot_ret && (out_q != '0);
  assign egress_sched_slot_ret = egress_slot_ret && (out_q > SLOT_W'(alu_sched_slot_ret));

  always_ff @(posedge clk) begin
    out_q <= out_q + SLOT_W'(commit) - SLOT_W'(alu_sched_slot_ret) - SLOT_W'(egress_sched_slot_ret);
  end

  fau_sched_issue u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .eligible                (eligible),
      .newfill                 (newfill),
      .head_entry              (head_entry),
      .head_wordpair           (head_wordpair),
      .head_region             (head_region),
      .lte_loc                 (lte_loc),
      .commit                  (commit),
      .commit_lte              (commit_lte),
      .store_sched_bank_hold   (bank_hold),
      .alu_sched_stall         (alu_sched_stall),
      .alu_sched_slot_ret      (alu_sched_slot_ret),
      .egress_sched_slot_ret   (egress_sched_slot_ret),
      .sync_sched_throttle     (throttle),
      .sched_alu_issue_valid   (sched_alu_issue_valid),
      .sched_alu_issue         (sched_alu_issue),
      .sched_ingress_rd_valid  (sched_ingress_rd_valid),
      .sched_ingress_rd_entry  (sched_ingress_rd_entry),
      .sched_ingress_free_valid(sched_ingress_free_valid),
      .sched_ingress_free_entry(sched_ingress_free_entry)
  );

  // Between two round-robin picks at most ISSUE_BURST ops issue, and while
  // the tracked line stays eligible at most NUM_LTE - 2 round-robin picks go
  // to other lines. So the tracked line issues within
  // ISSUE_BURST + (NUM_LTE - 2) * (ISSUE_BURST + 1) ops of other lines.
  always_comb begin
    assume (track_lte != LTE_W'(RESERVED));
    if (rst_n) assume (track_lte == track_q);
  end

  assign rr_commit = commit && u_issue.rr_used;

  // round-robin picks that can still come before the tracked line
  function automatic int ahead(logic [NUM_LTE-1:0] mask, logic [LTE_W-1:0] line);
    ahead = 0;
    for (int e = 0; e < NUM_LTE - 1; e++) begin
      if (mask[line] ? (mask[e] && (e < int'(line))) : (mask[e] || (e < int'(line)))) begin
        ahead++;
      end
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) track_q <= track_lte;
    if (rr_commit) other_picks_q <= '0;
    else if (commit && (other_picks_q <= COUNT_W'(ISSUE_BURST))) begin
      other_picks_q <= other_picks_q + 1'b1;
    end
    if (!eligible[track_q] || (commit && (commit_lte == track_q))) rr_others_q <= '0;
    else if (rr_commit && (rr_others_q < LTE_W'(NUM_LTE - 1))) rr_others_q <= rr_others_q + 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      if (commit) assert (eligible[commit_lte]);
      assert (other_picks_q <= COUNT_W'(ISSUE_BURST));
      assert (rr_others_q <= LTE_W'(NUM_LTE - 2));

      // induction strengthening: a burst counts from its round-robin pick, a
      // new fill closes the burst, and the round-robin mask is a block of
      // upper bits
      assert ((u_issue.burst_count_q != 0) && (u_issue.burst_count_q <= ISSUE_BURST));
      if (u_issue.newfill_last_q)
        assert (u_issue.burst_count_q == ISSUE_BURST);
        else assert ((other_picks_q == '0) || (other_picks_q < u_issue.burst_count_q));
      assert ((u_issue.u_line_arb.mask_q == '0)
              || ((u_issue.u_line_arb.mask_q | (u_issue.u_line_arb.mask_q - 1'b1)) == '1));
      assert (int'(rr_others_q) + ahead(u_issue.u_line_arb.mask_q, track_q) <= NUM_LTE - 2);
      // an eligible line issues in every cycle that the alu, a slot, the
      // synchronization unit and the bank of its head allow, and never into
      // a held bank
      if ((eligible != '0) && !throttle && (u_issue.slots_q != '0)
          && (!sched_alu_issue_valid || !alu_sched_stall)
          && !bank_hold[fau_bank_of(
              u_issue.pick_op.loc, u_issue.pick_op.wordpair
          ).bank]) begin
        assert (commit);
      end
      if (commit)
        assert (!bank_hold[fau_bank_of(lte_loc[commit_lte], head_wordpair[commit_lte]).bank]);
    end
  end

endmodule
