module fau_sched_issue
  import fau_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     [NUM_LTE-1:0]               eligible,
    input  logic     [NUM_LTE-1:0]               newfill,
    input  logic     [NUM_LTE-1:0][ ENTRY_W-1:0] head_entry,
    input  logic     [NUM_LTE-1:0][         1:0] head_wordpair,
    input  logic     [NUM_LTE-1:0][REGION_W-1:0] head_region,
    input  fau_loc_t [NUM_LTE-1:0]               lte_loc,
    output logic                                 commit,
    output logic     [  LTE_W-1:0]               commit_lte,

    input logic [NUM_BANKS-1:0] store_sched_bank_hold,
    input logic                 alu_sched_stall,
    input logic                 alu_sched_slot_ret,
    input logic                 egress_sched_slot_ret,
    input logic                 sync_sched_throttle,

    output logic                     sched_alu_issue_valid,
    output fau_issue_t               sched_alu_issue,
    output logic                     sched_ingress_rd_valid,
    output logic       [ENTRY_W-1:0] sched_ingress_rd_entry,
    output logic                     sched_ingress_free_valid,
    output logic       [ENTRY_W-1:0] sched_ingress_free_entry
);

  localparam int unsigned SLOT_W = $clog2(ALU_RSP_SLOTS + 1);
  localparam int unsigned BURST_W = $clog2(ISSUE_BURST + 1);

  logic                         i_valid_q;
  fau_issue_t                   i_q;
  logic           [ SLOT_W-1:0] slots_q;
  logic           [  LTE_W-1:0] burst_lte_q;
  logic           [BURST_W-1:0] burst_count_q;
  logic                         newfill_last_q;

  logic                         i_load;
  logic                         slot_free;
  logic                         pick_valid;
  logic                         burst_keep;
  logic                         newfill_first;
  logic           [NUM_LTE-1:0] newfill_gnt;
  logic           [NUM_LTE-1:0] rr_gnt;
  logic           [NUM_LTE-1:0] pick;
  logic                         rr_used;
  fau_issue_t                   pick_op;
  logic                         pick_held;
  // verilator lint_off UNUSEDSIGNAL
  fau_bank_addr_t               pick_bank;
  // verilator lint_on UNUSEDSIGNAL

  // The stall only gates enables, to keep it off the line choice.
  assign i_load        = !i_valid_q || !alu_sched_stall;
  assign slot_free     = (slots_q != '0) && !sync_sched_throttle;
  assign pick_valid    = (eligible != '0);

  // line choice: new fills, then the current burst, then round robin
  // A new fill never goes first twice in a row and starts no burst, so a
  // stream of fills cannot hold off the round robin.
  assign newfill_gnt   = newfill & ~(newfill - 1'b1);
  assign newfill_first = (newfill != '0) && !newfill_last_q;
  assign burst_keep    = eligible[burst_lte_q] && (burst_count_q < BURST_W'(ISSUE_BURST));
  assign rr_used       = !newfill_first && !burst_keep;

  fau_rr_arb #(
      .N(NUM_LTE)
  ) u_line_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .advance(commit && rr_used),
      .gnt    (rr_gnt)
  );

  always_comb begin
    if (newfill_first) pick = newfill_gnt;
    else if (burst_keep) pick = NUM_LTE'(1) << burst_lte_q;
    else pick = rr_gnt;
  end

  // pick is one-hot, so the op fields are an and-or select
  always_comb begin
    fau_issue_t line_op;
    commit_lte = '0;
    pick_op    = '0;
    for (int e = 0; e < NUM_LTE; e++) begin
      line_op          = '0;
      line_op.entry    = head_entry[e];
      line_op.lte      = LTE_W'(e);
      line_op.loc      = lte_loc[e];
      line_op.wordpair = head_wordpair[e];
      line_op.region   = head_region[e];
      commit_lte       = commit_lte | (LTE_W'(e) & {LTE_W{pick[e]}});
      pick_op          = pick_op | (line_op & {$bits(fau_issue_t) {pick[e]}});
    end
  end

  // A held bank cancels the pick instead of taking its line out of the choice.
  // The hold arrives late from the store, and the choice feeds the next-head
  // update, so the hold only gates the commit like the stall does.
  assign pick_bank = fau_bank_of(pick_op.loc, pick_op.wordpair);
  assign pick_held = store_sched_bank_hold[pick_bank.bank];
  assign commit = pick_valid && slot_free && i_load && !pick_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_valid_q      <= 1'b0;
      slots_q        <= SLOT_W'(ALU_RSP_SLOTS);
      burst_lte_q    <= '0;
      burst_count_q  <= BURST_W'(ISSUE_BURST);
      newfill_last_q <= 1'b0;
    end else begin
      if (i_load) i_valid_q <= commit;
      slots_q <= slots_q + SLOT_W'(alu_sched_slot_ret) + SLOT_W'(egress_sched_slot_ret)
                 - SLOT_W'(commit);
      if (commit) begin
        burst_lte_q    <= commit_lte;
        newfill_last_q <= newfill_first;
        if (newfill_first) burst_count_q <= BURST_W'(ISSUE_BURST);
        else if ((burst_lte_q == commit_lte) && burst_keep) burst_count_q <= burst_count_q + 1'b1;
        else burst_count_q <= BURST_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_load) i_q <= pick_op;
  end

  assign sched_alu_issue_valid    = i_valid_q;
  assign sched_alu_issue          = i_q;
  assign sched_ingress_rd_valid   = i_valid_q;
  assign sched_ingress_rd_entry   = i_q.entry;
  assign sched_ingress_free_valid = i_valid_q && !alu_sched_stall;
  assign sched_ingress_free_entry = i_q.entry;

endmodule
