module fau_error_once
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
    input logic                            sched_ingress_rd_valid,
    input logic          [    ENTRY_W-1:0] sched_ingress_rd_entry,
    input logic                            sched_ingress_free_valid,
    input logic          [    ENTRY_W-1:0] sched_ingress_free_entry,
    input logic                            sched_ingress_merge_free_valid,
    input logic          [    ENTRY_W-1:0] sched_ingress_merge_free_entry,
    input logic                            fab_fau_rsp_credit,
    input logic                            alu_egress_rsp_valid,
    input fau_rsp_t                        alu_egress_rsp,
    input logic                            sched_egress_rsp_valid,
    input fau_rsp_t                        sched_egress_rsp,
    input logic                            sync_egress_rsp_valid,
    input fau_rsp_t                        sync_egress_rsp,
    input logic          [RID_W+TAG_W-1:0] token
);

  localparam int unsigned ID_W = RID_W + TAG_W;
  localparam int unsigned ID_LSB = 64 + ENTRY_W + AUX_W + ADDR_W;
  localparam int unsigned PREFETCH_DEPTH = 3;
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SLOT_CNT_W = $clog2(ALU_RSP_SLOTS + 1);
  localparam int unsigned AQ_SLOTS = NUM_ENTRIES + 1 + PREFETCH_DEPTH;
  localparam int unsigned NUM_SLOTS = AQ_SLOTS + 4 + SKID_DEPTH + 1;

  typedef enum logic [1:0] {
    OWN_FREE    = 2'd0,
    OWN_INGRESS = 2'd1,
    OWN_SCHED   = 2'd2
  } owner_e;

  logic                             fau_fab_req_credit;
  logic                             ingress_sched_disp_valid;
  fau_disp_t                        ingress_sched_disp;
  logic                             ingress_sync_bar_valid;
  fau_bar_req_t                     ingress_sync_bar;
  logic                             ingress_egress_rsp_valid;
  fau_rsp_t                         ingress_egress_rsp;
  logic                             egress_ingress_rsp_ready;
  logic                             ingress_regs_log_valid;
  fau_log_t                         ingress_regs_log;
  logic          [ NUM_REGIONS-1:0] ingress_regs_region_busy;
  logic                             ingress_regs_unchecked;
  fau_req_flit_t                    ingress_alu_rd_flit;
  logic                             fau_fab_rsp_valid;
  fau_rsp_t                         fau_fab_rsp;
  logic                             egress_sched_slot_ret;
  logic                             egress_sched_rsp_ready;
  logic                             egress_sync_rsp_ready;

  logic                             started_q = 1'b0;
  owner_e                           owner_q                  [NUM_ENTRIES];
  logic          [  SLOT_CNT_W-1:0] alu_held_q;
  logic          [RSP_CREDIT_W-1:0] fabric_credit_q;
  logic                             token_flit_q;
  logic                             token_taken_q;
  logic                             token_handed_q;
  logic                             token_answered_q;
  logic                             token_accept;
  logic                             token_hand;
  logic                             token_send;
  logic          [   NUM_SLOTS-1:0] token_at;
  logic                             other_token;
  logic          [ NUM_ENTRIES-1:0] owner_free;
  logic          [             4:0] ingress_count;
  logic          [             4:0] pipeline_count;
  logic          [    AQ_SLOTS+3:0] slot_valid;
  logic          [     ENTRY_W-1:0] slot_entry               [ AQ_SLOTS+4];

  fau_ingress u_ingress (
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

  fau_egress u_egress (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ready                   (ready),
      .fau_fab_rsp_valid       (fau_fab_rsp_valid),
      .fau_fab_rsp             (fau_fab_rsp),
      .fab_fau_rsp_credit      (fab_fau_rsp_credit),
      .alu_egress_rsp_valid    (alu_egress_rsp_valid),
      .alu_egress_rsp          (alu_egress_rsp),
      .egress_sched_slot_ret   (egress_sched_slot_ret),
      .sched_egress_rsp_valid  (sched_egress_rsp_valid),
      .sched_egress_rsp        (sched_egress_rsp),
      .egress_sched_rsp_ready  (egress_sched_rsp_ready),
      .ingress_egress_rsp_valid(ingress_egress_rsp_valid),
      .ingress_egress_rsp      (ingress_egress_rsp),
      .egress_ingress_rsp_ready(egress_ingress_rsp_ready),
      .sync_egress_rsp_valid   (sync_egress_rsp_valid),
      .sync_egress_rsp         (sync_egress_rsp),
      .egress_sync_rsp_ready   (egress_sync_rsp_ready)
  );

  // reset in the first cycle only, ready stays high once raised
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  always_ff @(posedge clk) begin
    if (started_q) begin
      assume (token == $past(token));
      if ($past(ready)) assume (ready);
    end
  end

  // the scheduler frees each entry it was given once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENTRIES; e++) owner_q[e] <= OWN_FREE;
    end else begin
      if (u_ingress.own_free_valid) owner_q[u_ingress.own_free_entry] <= OWN_FREE;
      if (sched_ingress_free_valid) owner_q[sched_ingress_free_entry] <= OWN_FREE;
      if (sched_ingress_merge_free_valid) owner_q[sched_ingress_merge_free_entry] <= OWN_FREE;
      if (ingress_sched_disp_valid && sched_ingress_disp_ready)
        owner_q[ingress_sched_disp.entry] <= OWN_SCHED;
      if (u_ingress.a_accept) owner_q[u_ingress.alloc_entry] <= OWN_INGRESS;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (sched_ingress_free_valid) assume (owner_q[sched_ingress_free_entry] == OWN_SCHED);
      if (sched_ingress_merge_free_valid)
        assume (owner_q[sched_ingress_merge_free_entry] == OWN_SCHED);
      if (sched_ingress_free_valid && sched_ingress_merge_free_valid)
        assume (sched_ingress_free_entry != sched_ingress_merge_free_entry);
    end
  end

  // the other response sources, as in fau_egress_once
  always_ff @(posedge clk) begin
    if (rst_n && $past(rst_n)) begin
      if ($past(sched_egress_rsp_valid && !egress_sched_rsp_ready))
        assume (sched_egress_rsp_valid && (sched_egress_rsp == $past(sched_egress_rsp)));
      if ($past(sync_egress_rsp_valid && !egress_sync_rsp_ready))
        assume (sync_egress_rsp_valid && (sync_egress_rsp == $past(sync_egress_rsp)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alu_held_q <= '0;
    else
      alu_held_q <= alu_held_q + SLOT_CNT_W'(alu_egress_rsp_valid) - SLOT_CNT_W'(egress_sched_slot_ret);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fabric_credit_q <= '0;
    else if (ready)
      fabric_credit_q <= fabric_credit_q + RSP_CREDIT_W'(fab_fau_rsp_credit) - RSP_CREDIT_W'(fau_fab_rsp_valid);
  end

  // a requester uses the tracked id once, and the other sources never answer it
  always_comb begin
    if (rst_n) begin
      if (alu_egress_rsp_valid) assume (alu_held_q < SLOT_CNT_W'(ALU_RSP_SLOTS));
      if (ready && fab_fau_rsp_credit) assume (fabric_credit_q != '1);
      if (fab_fau_req_valid && ({fab_fau_req_flit.hdr.rid, fab_fau_req_flit.hdr.tag} == token))
        assume (!token_flit_q);
      if (alu_egress_rsp_valid) assume ({alu_egress_rsp.rid, alu_egress_rsp.tag} != token);
      if (sched_egress_rsp_valid) assume ({sched_egress_rsp.rid, sched_egress_rsp.tag} != token);
      if (sync_egress_rsp_valid) assume ({sync_egress_rsp.rid, sync_egress_rsp.tag} != token);
    end
  end

  // the tracked request
  assign token_accept = u_ingress.a_accept
                     && ({u_ingress.a_flit_q.hdr.rid, u_ingress.a_flit_q.hdr.tag} == token);
  assign token_hand = (ingress_sched_disp_valid && sched_ingress_disp_ready
                       && ({ingress_sched_disp.rid, ingress_sched_disp.tag} == token))
                   || (ingress_sync_bar_valid && sync_ingress_bar_ready
                       && ({ingress_sync_bar.rid, ingress_sync_bar.tag} == token));
  assign token_send = fau_fab_rsp_valid && ({fau_fab_rsp.rid, fau_fab_rsp.tag} == token);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_flit_q     <= 1'b0;
      token_taken_q    <= 1'b0;
      token_handed_q   <= 1'b0;
      token_answered_q <= 1'b0;
    end else begin
      if (fab_fau_req_valid && ({fab_fau_req_flit.hdr.rid, fab_fau_req_flit.hdr.tag} == token))
        token_flit_q <= 1'b1;
      if (token_accept) token_taken_q <= 1'b1;
      if (token_hand) token_handed_q <= 1'b1;
      if (token_send) token_answered_q <= 1'b1;
    end
  end

  // where the tracked request or its error response is held
  for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_aq_slot
    assign token_at[j] = (5'(ENTRY_W'(j - u_ingress.aq_rd_ptr_q)) < u_ingress.aq_count_q)
        && (u_ingress.u_arrival_queue.mem_q[j][ID_LSB+:ID_W] == token);
  end

  assign token_at[NUM_ENTRIES] = u_ingress.aq_inflight_q
      && (u_ingress.aq_rdata[ID_LSB+:ID_W] == token);

  for (genvar k = 0; k < PREFETCH_DEPTH; k++) begin : g_pf_slot
    assign token_at[NUM_ENTRIES+1+k] = ((k >= u_ingress.u_prefetch.rd_ptr_q) ?
        (2'(k - u_ingress.u_prefetch.rd_ptr_q) < u_ingress.pf_count) :
        (2'(k + PREFETCH_DEPTH - u_ingress.u_prefetch.rd_ptr_q) < u_ingress.pf_count))
        && (u_ingress.u_prefetch.mem_q[k][ID_LSB+:ID_W] == token);
  end

  assign token_at[AQ_SLOTS] = u_ingress.d_valid_q
      && ({u_ingress.d_q.arrival.hdr.rid, u_ingress.d_q.arrival.hdr.tag} == token);
  assign token_at[AQ_SLOTS+1] = u_ingress.r_valid_q
      && ({u_ingress.r_q.arrival.hdr.rid, u_ingress.r_q.arrival.hdr.tag} == token);
  assign token_at[AQ_SLOTS+2] = u_ingress.t_valid_q
      && ({u_ingress.t_q.arrival.hdr.rid, u_ingress.t_q.arrival.hdr.tag} == token);
  assign token_at[AQ_SLOTS+3] = u_ingress.t_skid_valid_q
      && ({u_ingress.t_skid_q.arrival.hdr.rid, u_ingress.t_skid_q.arrival.hdr.tag} == token);

  for (genvar i = 0; i < SKID_DEPTH; i++) begin : g_skid_slot
    assign token_at[AQ_SLOTS+4+i] =
        (1'(1'(i) - u_egress.u_ingress_skid.rd_ptr_q) < u_egress.ingress_count)
        && ({u_egress.u_ingress_skid.mem_q[i][OPND_W+4+:ID_W]} == token);
  end

  assign token_at[NUM_SLOTS-1] = token_send;

  // request buffer entries held by ingress, as in fau_ingress_credit
  for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_aq_entry
    assign slot_valid[j] = (5'(ENTRY_W'(j - u_ingress.aq_rd_ptr_q)) < u_ingress.aq_count_q);
    assign slot_entry[j] = u_ingress.u_arrival_queue.mem_q[j][64+:ENTRY_W];
  end

  assign slot_valid[NUM_ENTRIES] = u_ingress.aq_inflight_q;
  assign slot_entry[NUM_ENTRIES] = u_ingress.aq_rdata[64+:ENTRY_W];

  for (genvar k = 0; k < PREFETCH_DEPTH; k++) begin : g_pf_entry
    assign slot_valid[NUM_ENTRIES+1+k] = ((k >= u_ingress.u_prefetch.rd_ptr_q) ?
        (2'(k - u_ingress.u_prefetch.rd_ptr_q) < u_ingress.pf_count) :
        (2'(k + PREFETCH_DEPTH - u_ingress.u_prefetch.rd_ptr_q) < u_ingress.pf_count));
    assign slot_entry[NUM_ENTRIES+1+k] = u_ingress.u_prefetch.mem_q[k][64+:ENTRY_W];
  end

  assign slot_valid[AQ_SLOTS]   = u_ingress.d_valid_q;
  assign slot_entry[AQ_SLOTS]   = u_ingress.d_q.arrival.entry;
  assign slot_valid[AQ_SLOTS+1] = u_ingress.r_valid_q;
  assign slot_entry[AQ_SLOTS+1] = u_ingress.r_q.arrival.entry;
  assign slot_valid[AQ_SLOTS+2] = u_ingress.t_valid_q;
  assign slot_entry[AQ_SLOTS+2] = u_ingress.t_q.arrival.entry;
  assign slot_valid[AQ_SLOTS+3] = u_ingress.t_skid_valid_q;
  assign slot_entry[AQ_SLOTS+3] = u_ingress.t_skid_q.arrival.entry;

  always_comb begin
    ingress_count  = '0;
    pipeline_count = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      owner_free[e] = (owner_q[e] == OWN_FREE);
      ingress_count = ingress_count + 5'(owner_q[e] == OWN_INGRESS);
    end
    for (int i = 0; i < AQ_SLOTS + 4; i++) pipeline_count = pipeline_count + 5'(slot_valid[i]);
  end

  // the other queues of egress never hold the tracked id
  always_comb begin
    other_token = 1'b0;
    for (int i = 0; i < ALU_RSP_SLOTS; i++) begin
      if ((4'(4'(i) - u_egress.u_alu_queue.rd_ptr_q) < u_egress.alu_count)
          && (u_egress.u_alu_queue.mem_q[i][OPND_W+4+:ID_W] == token))
        other_token = 1'b1;
    end
    for (int i = 0; i < SKID_DEPTH; i++) begin
      if ((1'(1'(i) - u_egress.u_sched_skid.rd_ptr_q) < u_egress.sched_count)
          && (u_egress.u_sched_skid.mem_q[i][OPND_W+4+:ID_W] == token))
        other_token = 1'b1;
      if ((1'(1'(i) - u_egress.u_sync_skid.rd_ptr_q) < u_egress.sync_count)
          && (u_egress.u_sync_skid.mem_q[i][OPND_W+4+:ID_W] == token))
        other_token = 1'b1;
    end
  end

  // checks
  always_comb begin
    if (rst_n) begin
      assert ((token_at & (token_at - 1'b1)) == '0);
      assert ((token_at != '0) == (token_taken_q && !token_handed_q && !token_answered_q));
      if (token_send) assert (token_taken_q && !token_handed_q && !token_answered_q);
      if (token_hand) assert (token_taken_q && !token_handed_q && !token_answered_q);
      if (token_accept) assert (!token_taken_q);
    end
  end

  // induction strengthening
  always_comb begin
    if (rst_n) begin
      assert (!other_token);
      assert (u_ingress.free_q == owner_free);
      assert (pipeline_count == ingress_count);
      for (int i = 0; i < AQ_SLOTS + 4; i++) begin
        if (slot_valid[i]) assert (owner_q[slot_entry[i]] == OWN_INGRESS);
        for (int o = i + 1; o < AQ_SLOTS + 4; o++) begin
          if (slot_valid[i] && slot_valid[o]) assert (slot_entry[i] != slot_entry[o]);
        end
      end
      if (!token_flit_q) assert (!token_taken_q);
      if (token_taken_q)
        assert (!(u_ingress.a_valid_q
          && ({u_ingress.a_flit_q.hdr.rid, u_ingress.a_flit_q.hdr.tag} == token)));
      if (!token_taken_q) assert (!token_handed_q && !token_answered_q);
      assert (u_ingress.aq_wr_ptr_q == ENTRY_W'(u_ingress.aq_rd_ptr_q + u_ingress.aq_count_q));
      assert (u_ingress.aq_count_q <= 5'(NUM_ENTRIES));
      assert (32'(u_ingress.pf_count) + 32'(u_ingress.aq_inflight_q) <= PREFETCH_DEPTH);
      assert (u_ingress.u_prefetch.rd_ptr_q < 2'(PREFETCH_DEPTH));
      assert (u_ingress.u_prefetch.wr_ptr_q
          == 2'((32'(u_ingress.u_prefetch.rd_ptr_q) + 32'(u_ingress.pf_count)) % PREFETCH_DEPTH));
      if (u_ingress.t_skid_valid_q) assert (u_ingress.t_valid_q);
      if (u_ingress.t_valid_q) assert (u_ingress.t_q.route != 2'd3);
      if (u_ingress.t_skid_valid_q) assert (u_ingress.t_skid_q.route != 2'd3);
      assert (u_egress.alu_count <= SLOT_CNT_W'(ALU_RSP_SLOTS));
      assert (u_egress.sched_count <= 2'd2);
      assert (u_egress.ingress_count <= 2'd2);
      assert (u_egress.sync_count <= 2'd2);
      assert (alu_held_q == u_egress.alu_count);
      assert (fabric_credit_q == u_egress.credit_q + RSP_CREDIT_W'(fau_fab_rsp_valid));
      assert (u_egress.u_alu_queue.wr_ptr_q
          == 4'(u_egress.u_alu_queue.rd_ptr_q + u_egress.alu_count));
      assert (u_egress.u_sched_skid.wr_ptr_q
          == 1'(u_egress.u_sched_skid.rd_ptr_q + u_egress.sched_count));
      assert (u_egress.u_ingress_skid.wr_ptr_q
          == 1'(u_egress.u_ingress_skid.rd_ptr_q + u_egress.ingress_count));
      assert (u_egress.u_sync_skid.wr_ptr_q
          == 1'(u_egress.u_sync_skid.rd_ptr_q + u_egress.sync_count));
      if (fau_fab_rsp_valid) assert (ready);
      if (!ready) assert (u_egress.credit_q == '0);
    end
  end

endmodule
