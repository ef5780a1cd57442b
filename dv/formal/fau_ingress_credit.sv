module fau_ingress_credit
  import fau_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            ready,
    input logic                            fab_fau_req_valid,
    input fau_req_flit_t                   fab_fau_req_flit,
    input fau_region_t   [NUM_REGIONS-1:0] regs_ingress_region,
    input logic                            regs_ingress_hold,
    input logic                            sched_ingress_disp_ready,
    input logic                            sync_ingress_bar_ready,
    input logic                            egress_ingress_rsp_ready,
    input logic                            sched_ingress_rd_valid,
    input logic          [    ENTRY_W-1:0] sched_ingress_rd_entry,
    input logic                            sched_ingress_free_valid,
    input logic          [    ENTRY_W-1:0] sched_ingress_free_entry,
    input logic                            sched_ingress_merge_free_valid,
    input logic          [    ENTRY_W-1:0] sched_ingress_merge_free_entry
);

  localparam int unsigned CREDIT_W = $clog2(NUM_ENTRIES + 1);
  localparam int unsigned ENTRY_LSB = 64;
  localparam int unsigned PREFETCH_DEPTH = 3;
  localparam int unsigned NUM_SLOTS = NUM_ENTRIES + 1 + PREFETCH_DEPTH + 4;

  typedef enum logic [1:0] {
    OWN_FREE    = 2'd0,
    OWN_INGRESS = 2'd1,
    OWN_SCHED   = 2'd2
  } owner_e;

  logic                            fau_fab_req_credit;
  logic                            ingress_sched_disp_valid;
  fau_disp_t                       ingress_sched_disp;
  logic                            ingress_sync_bar_valid;
  fau_bar_req_t                    ingress_sync_bar;
  logic                            ingress_egress_rsp_valid;
  fau_rsp_t                        ingress_egress_rsp;
  logic                            ingress_regs_log_valid;
  fau_log_t                        ingress_regs_log;
  logic          [NUM_REGIONS-1:0] ingress_regs_region_busy;
  logic                            ingress_regs_unchecked;
  fau_req_flit_t                   ingress_alu_rd_flit;

  logic                            started_q = 1'b0;
  logic          [   CREDIT_W-1:0] fabric_credit_q;
  logic                            flit_credited;
  logic                            a_credited_q;
  owner_e                          owner_q                  [NUM_ENTRIES];
  logic          [NUM_ENTRIES-1:0] in_use;
  logic          [   CREDIT_W-1:0] in_use_count;
  logic          [   CREDIT_W-1:0] ingress_count;
  logic          [   CREDIT_W-1:0] pipeline_count;
  logic                            disp_fire;
  logic                            own_free;
  logic          [  NUM_SLOTS-1:0] slot_valid;
  logic          [    ENTRY_W-1:0] slot_entry               [  NUM_SLOTS];

  fau_ingress u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .ready                         (ready),
      .fab_fau_req_valid             (fab_fau_req_valid),
      .fab_fau_req_flit              (fab_fau_req_flit),
      .fau_fab_req_credit            (fau_fab_req_credit),
      .regs_ingress_region           (regs_ingress_region),
      .regs_ingress_hold             (regs_ingress_hold),
      .ingress_regs_region_busy      (ingress_regs_region_busy),
      .ingress_regs_unchecked        (ingress_regs_unchecked),
      .ingress_sched_disp_valid      (ingress_sched_disp_valid),
      .ingress_sched_disp            (ingress_sched_disp),
      .sched_ingress_disp_ready      (sched_ingress_disp_ready),
      .ingress_sync_bar_valid        (ingress_sync_bar_valid),
      .ingress_sync_bar              (ingress_sync_bar),
      .sync_ingress_bar_ready        (sync_ingress_bar_ready),
      .ingress_egress_rsp_valid      (ingress_egress_rsp_valid),
      .ingress_egress_rsp            (ingress_egress_rsp),
      .egress_ingress_rsp_ready      (egress_ingress_rsp_ready),
      .ingress_regs_log_valid        (ingress_regs_log_valid),
      .ingress_regs_log              (ingress_regs_log),
      .sched_ingress_rd_valid        (sched_ingress_rd_valid),
      .sched_ingress_rd_entry        (sched_ingress_rd_entry),
      .ingress_alu_rd_flit           (ingress_alu_rd_flit),
      .sched_ingress_free_valid      (sched_ingress_free_valid),
      .sched_ingress_free_entry      (sched_ingress_free_entry),
      .sched_ingress_merge_free_valid(sched_ingress_merge_free_valid),
      .sched_ingress_merge_free_entry(sched_ingress_merge_free_entry)
  );

  // reset in the first cycle only, ready stays high once raised
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  always_ff @(posedge clk) begin
    if (started_q && $past(ready)) assume (ready);
  end

  // fabric credit count, a flit may also be sent without a credit
  assign flit_credited = fab_fau_req_valid && (fabric_credit_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_credit_q <= '0;
      a_credited_q    <= 1'b0;
    end else begin
      fabric_credit_q <= fabric_credit_q + CREDIT_W'(fau_fab_req_credit) - CREDIT_W'(flit_credited);
      a_credited_q <= flit_credited;
    end
  end

  // owner of each request buffer entry
  assign disp_fire = ingress_sched_disp_valid && sched_ingress_disp_ready;
  assign own_free  = u_dut.own_free_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENTRIES; e++) owner_q[e] <= OWN_FREE;
    end else begin
      if (own_free) owner_q[u_dut.own_free_entry] <= OWN_FREE;
      if (sched_ingress_free_valid) owner_q[sched_ingress_free_entry] <= OWN_FREE;
      if (sched_ingress_merge_free_valid) owner_q[sched_ingress_merge_free_entry] <= OWN_FREE;
      if (disp_fire) owner_q[ingress_sched_disp.entry] <= OWN_SCHED;
      if (u_dut.a_accept) owner_q[u_dut.alloc_entry] <= OWN_INGRESS;
    end
  end

  // the scheduler frees each entry it was given once
  always_comb begin
    if (rst_n) begin
      if (sched_ingress_free_valid) assume (owner_q[sched_ingress_free_entry] == OWN_SCHED);
      if (sched_ingress_merge_free_valid)
        assume (owner_q[sched_ingress_merge_free_entry] == OWN_SCHED);
      if (sched_ingress_free_valid && sched_ingress_merge_free_valid)
        assume (sched_ingress_free_entry != sched_ingress_merge_free_entry);
    end
  end

  always_comb begin
    in_use_count  = '0;
    ingress_count = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      in_use[e]     = (owner_q[e] != OWN_FREE);
      in_use_count  = in_use_count + CREDIT_W'(owner_q[e] != OWN_FREE);
      ingress_count = ingress_count + CREDIT_W'(owner_q[e] == OWN_INGRESS);
    end
  end

  // entries held between allocation and hand-off, oldest last
  for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_aq_slot
    assign slot_valid[j] = (CREDIT_W'(ENTRY_W'(j - u_dut.aq_rd_ptr_q)) < u_dut.aq_count_q);
    assign slot_entry[j] = u_dut.u_arrival_queue.mem_q[j][ENTRY_LSB+:ENTRY_W];
  end

  assign slot_valid[NUM_ENTRIES] = u_dut.aq_inflight_q;
  assign slot_entry[NUM_ENTRIES] = u_dut.aq_rdata[ENTRY_LSB+:ENTRY_W];

  for (genvar k = 0; k < PREFETCH_DEPTH; k++) begin : g_pf_slot
    localparam int unsigned S = NUM_ENTRIES + 1 + k;
    assign slot_valid[S] = ((k >= u_dut.u_prefetch.rd_ptr_q) ?
        (2'(k - u_dut.u_prefetch.rd_ptr_q) < u_dut.pf_count) :
        (2'(k + PREFETCH_DEPTH - u_dut.u_prefetch.rd_ptr_q) < u_dut.pf_count));
    assign slot_entry[S] = u_dut.u_prefetch.mem_q[k][ENTRY_LSB+:ENTRY_W];
  end

  assign slot_valid[NUM_SLOTS-4] = u_dut.d_valid_q;
  assign slot_entry[NUM_SLOTS-4] = u_dut.d_q.arrival.entry;
  assign slot_valid[NUM_SLOTS-3] = u_dut.r_valid_q;
  assign slot_entry[NUM_SLOTS-3] = u_dut.r_q.arrival.entry;
  assign slot_valid[NUM_SLOTS-2] = u_dut.t_valid_q;
  assign slot_entry[NUM_SLOTS-2] = u_dut.t_q.arrival.entry;
  assign slot_valid[NUM_SLOTS-1] = u_dut.t_skid_valid_q;
  assign slot_entry[NUM_SLOTS-1] = u_dut.t_skid_q.arrival.entry;

  always_comb begin
    pipeline_count = '0;
    for (int s = 0; s < NUM_SLOTS; s++) pipeline_count = pipeline_count + CREDIT_W'(slot_valid[s]);
  end

  // checks
  always_comb begin
    if (rst_n) begin
      assert (!u_dut.a_accept || a_credited_q);
      assert (!a_credited_q || u_dut.a_accept);
      assert (32'(fabric_credit_q) + 32'(a_credited_q) + 32'(in_use_count) + 32'(u_dut.owed_q)
          == NUM_ENTRIES);
      assert (u_dut.free_q == ~in_use);
      if (u_dut.a_accept) assert (owner_q[u_dut.alloc_entry] == OWN_FREE);
      if (disp_fire) assert (owner_q[ingress_sched_disp.entry] == OWN_INGRESS);
      if (own_free) assert (owner_q[u_dut.own_free_entry] == OWN_INGRESS);
      assert (pipeline_count == ingress_count);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_valid[s]) assert (owner_q[slot_entry[s]] == OWN_INGRESS);
        for (int o = s + 1; o < NUM_SLOTS; o++) begin
          if (slot_valid[s] && slot_valid[o]) assert (slot_entry[s] != slot_entry[o]);
        end
      end
    end
  end

  // induction strengthening
  always_comb begin
    if (rst_n) begin
      assert (u_dut.fab_credit_q + CREDIT_W'(u_dut.credit_d_q)
          == fabric_credit_q + CREDIT_W'(a_credited_q));
      assert (u_dut.aq_wr_ptr_q == ENTRY_W'(u_dut.aq_rd_ptr_q + u_dut.aq_count_q));
      assert (u_dut.aq_count_q <= CREDIT_W'(NUM_ENTRIES));
      assert (32'(u_dut.pf_count) + 32'(u_dut.aq_inflight_q) <= PREFETCH_DEPTH);
      assert (u_dut.u_prefetch.rd_ptr_q < 2'(PREFETCH_DEPTH));
      assert (u_dut.u_prefetch.wr_ptr_q == 2'((32'(u_dut.u_prefetch.rd_ptr_q) + 32'(u_dut.pf_count)) % PREFETCH_DEPTH));
      if (u_dut.t_skid_valid_q) assert (u_dut.t_valid_q);
      if (!ready) assert (fabric_credit_q == '0 && !u_dut.credit_d_q);
      if (u_dut.credit_d_q) assert (ready);
    end
  end

endmodule
