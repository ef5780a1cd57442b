module fau_ingress_chk
  import fau_pkg::*;
#(
    localparam int unsigned CREDIT_W = $clog2(NUM_ENTRIES + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            ready,
    input logic                            fau_fab_req_credit,
    input logic                            a_valid_q,
    input logic                            a_accept,
    input logic                            a_drop,
    input logic          [    ENTRY_W-1:0] alloc_entry,
    input logic          [NUM_ENTRIES-1:0] free_q,
    input logic          [   CREDIT_W-1:0] fab_credit_q,
    input logic                            credit_d_q,
    input logic          [   CREDIT_W-1:0] owed_q,
    input logic          [   CREDIT_W-1:0] aq_count_q,
    input logic                            aq_inflight_q,
    input logic                            pf_push_ready,
    input fau_region_t   [NUM_REGIONS-1:0] regs_ingress_region,
    input logic                            regs_ingress_hold,
    input logic                            ingress_regs_unchecked,
    input logic          [   CREDIT_W-1:0] unchecked_count_q,
    input logic          [   CREDIT_W-1:0] early_count_q,
    input logic          [    ENTRY_W-1:0] d_entry,
    input logic                            d_move,
    input logic                            r_move,
    input logic                            r_fail,
    input logic                            sched_ingress_free_valid,
    input logic          [    ENTRY_W-1:0] sched_ingress_free_entry,
    input logic                            sched_ingress_merge_free_valid,
    input logic          [    ENTRY_W-1:0] sched_ingress_merge_free_entry,
    input logic                            own_free_valid,
    input logic          [    ENTRY_W-1:0] own_free_entry,
    input logic                            ingress_sched_disp_valid,
    input fau_disp_t                       ingress_sched_disp,
    input logic                            sched_ingress_disp_ready,
    input logic                            ingress_sync_bar_valid,
    input fau_bar_req_t                    ingress_sync_bar,
    input logic                            sync_ingress_bar_ready,
    input logic                            ingress_egress_rsp_valid,
    input fau_rsp_t                        ingress_egress_rsp,
    input logic                            egress_ingress_rsp_ready,
    input logic          [            1:0] pf_count,
    input logic                            d_valid_q,
    input logic                            r_valid_q,
    input logic                            t_valid_q,
    input logic                            t_skid_valid_q,
    input fau_req_flit_t                   a_flit_q
);

  typedef enum logic [1:0] {
    OWN_FREE    = 2'd0,
    OWN_INGRESS = 2'd1,
    OWN_SCHED   = 2'd2
  } owner_e;

  owner_e                        owner_q        [NUM_ENTRIES];
  logic                          disp_fire;
  logic        [   CREDIT_W-1:0] ingress_count;
  logic        [NUM_ENTRIES-1:0] owner_free;
  logic        [   CREDIT_W-1:0] pipeline_count;

  // requests accepted and not yet handed off, counted per requester id and tag
  int unsigned                   held_id_q      [logic         [RID_W+TAG_W-1:0]];
  logic                          hand_off;
  logic                          hand_off_known;
  logic        [RID_W+TAG_W-1:0] hand_off_id;

  always_comb begin
    hand_off    = 1'b1;
    hand_off_id = '0;
    if (ingress_sched_disp_valid && sched_ingress_disp_ready)
      hand_off_id = {ingress_sched_disp.rid, ingress_sched_disp.tag};
    else if (ingress_sync_bar_valid && sync_ingress_bar_ready)
      hand_off_id = {ingress_sync_bar.rid, ingress_sync_bar.tag};
    else if (ingress_egress_rsp_valid && egress_ingress_rsp_ready)
      hand_off_id = {ingress_egress_rsp.rid, ingress_egress_rsp.tag};
    else hand_off = 1'b0;
  end

  always_comb begin
    hand_off_known = held_id_q.exists(hand_off_id);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_id_q.delete();
    end else begin
      if (a_accept) held_id_q[{a_flit_q.hdr.rid, a_flit_q.hdr.tag}]++;
      if (hand_off && held_id_q.exists(hand_off_id)) begin
        if (held_id_q[hand_off_id] == 1) held_id_q.delete(hand_off_id);
        else held_id_q[hand_off_id]--;
      end
    end
  end

  // owner of every request buffer entry
  assign disp_fire = ingress_sched_disp_valid && sched_ingress_disp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENTRIES; e++) owner_q[e] <= OWN_FREE;
    end else begin
      if (own_free_valid) owner_q[own_free_entry] <= OWN_FREE;
      if (sched_ingress_free_valid) owner_q[sched_ingress_free_entry] <= OWN_FREE;
      if (sched_ingress_merge_free_valid) owner_q[sched_ingress_merge_free_entry] <= OWN_FREE;
      if (disp_fire) owner_q[ingress_sched_disp.entry] <= OWN_SCHED;
      if (a_accept) owner_q[alloc_entry] <= OWN_INGRESS;
    end
  end

  always_comb begin
    ingress_count = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      ingress_count = ingress_count + CREDIT_W'(owner_q[e] == OWN_INGRESS);
      owner_free[e] = (owner_q[e] == OWN_FREE);
    end
  end

  // requests ahead of the region compare in arrival order, each marked with the hold
  // it was accepted under and the region table active then
  typedef struct packed {
    logic               held;
    logic [31:0]        hold_id;
    logic [31:0]        table_id;
    logic [ENTRY_W-1:0] entry;
  } arrival_mark_t;

  arrival_mark_t                   arrival_mark_q[$];
  logic                            hold_seen_q;
  logic          [           31:0] hold_id_q;
  logic          [           31:0] hold_id_now;
  fau_region_t   [NUM_REGIONS-1:0] table_seen_q;
  logic          [           31:0] table_id_q;
  logic          [           31:0] table_id_now;

  assign hold_id_now  = hold_id_q + 32'(regs_ingress_hold && !hold_seen_q);
  assign table_id_now = table_id_q + 32'(regs_ingress_region != table_seen_q);

  always_ff @(posedge clk or negedge rst_n) begin : arrival_marks
    arrival_mark_t head_mark;
    logic          head_valid;
    logic          head_late;
    if (!rst_n) begin
      arrival_mark_q.delete();
      hold_seen_q  <= 1'b0;
      hold_id_q    <= '0;
      table_seen_q <= '0;
      table_id_q   <= '0;
    end else begin
      head_valid = (arrival_mark_q.size() != 0);
      head_mark = head_valid ? arrival_mark_q[0] : '0;
      head_late  = head_valid && head_mark.held && regs_ingress_hold
                && (head_mark.hold_id == hold_id_now);

      a_unchecked_marks :
      assert (32'(unchecked_count_q) == arrival_mark_q.size())
      else
        $error(
            "%0d requests ahead of the compare, %0d marked",
            unchecked_count_q,
            arrival_mark_q.size()
        );

      a_unchecked_before_hold :
      assert (!regs_ingress_hold || (ingress_regs_unchecked == (head_valid && !head_late)))
      else $error("requests accepted before the hold misreported as %0d", ingress_regs_unchecked);

      if (d_move) begin
        a_compare_in_order :
        assert (head_valid && (head_mark.entry == d_entry))
        else $error("entry %0d reached the compare out of arrival order", d_entry);

        a_compare_not_under_own_hold :
        assert (!head_late)
        else $error("entry %0d accepted under the hold passed the compare", d_entry);

        // only the commit of the hold a request was accepted under may change its table
        a_compare_table :
        assert ((table_id_now - head_mark.table_id) <= 32'(head_mark.held))
        else
          $error(
              "entry %0d compared against the table of %0d changes after its acceptance",
              d_entry,
              table_id_now - head_mark.table_id
          );

        void'(arrival_mark_q.pop_front());
      end

      if (a_accept) begin
        arrival_mark_q.push_back('{held: regs_ingress_hold, hold_id: hold_id_now,
                                 table_id: table_id_now, entry: alloc_entry});
      end

      hold_seen_q  <= regs_ingress_hold;
      hold_id_q    <= hold_id_now;
      table_seen_q <= regs_ingress_region;
      table_id_q   <= table_id_now;
    end
  end

  assign pipeline_count = aq_count_q + CREDIT_W'(aq_inflight_q) + CREDIT_W'(pf_count)
                        + CREDIT_W'(d_valid_q) + CREDIT_W'(r_valid_q) + CREDIT_W'(t_valid_q)
                        + CREDIT_W'(t_skid_valid_q);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // fabric protocol, the flit is dropped and logged
  a_flit_has_credit :
  assert property (a_valid_q |-> (fab_credit_q != '0))
  else $warning("request flit without a credit");

  // credit accounting
  a_fab_credit_bound :
  assert property (fab_credit_q <= CREDIT_W'(NUM_ENTRIES));

  a_owed_bound :
  assert property (owed_q <= CREDIT_W'(NUM_ENTRIES));

  a_credit_balance :
  assert property ($countones(free_q) == (32'(fab_credit_q) + 32'(credit_d_q) + 32'(owed_q)));

  a_no_credit_while_not_ready :
  assert property (!ready |-> !fau_fab_req_credit);

  // allocation
  a_alloc_free :
  assert property (a_accept |-> free_q[alloc_entry]);

  a_credit_has_entry :
  assert property ((a_valid_q && (fab_credit_q != '0)) |-> a_accept);

  a_arrival_queue_bound :
  assert property (32'(aq_count_q) <= (NUM_ENTRIES - $countones(free_q)));

  a_prefetch_room :
  assert property (aq_inflight_q |-> pf_push_ready);

  // frees
  a_sched_free_in_use :
  assert property (sched_ingress_free_valid |-> !free_q[sched_ingress_free_entry]);

  a_merge_free_in_use :
  assert property (sched_ingress_merge_free_valid |-> !free_q[sched_ingress_merge_free_entry]);

  a_own_free_in_use :
  assert property (own_free_valid |-> !free_q[own_free_entry]);

  a_free_distinct_sched_merge :
  assert property ((sched_ingress_free_valid && sched_ingress_merge_free_valid)
                   |-> (sched_ingress_free_entry != sched_ingress_merge_free_entry));

  a_free_distinct_sched_own :
  assert property ((sched_ingress_free_valid && own_free_valid)
                   |-> (sched_ingress_free_entry != own_free_entry));

  a_free_distinct_merge_own :
  assert property ((sched_ingress_merge_free_valid && own_free_valid)
                   |-> (sched_ingress_merge_free_entry != own_free_entry));

  // each allocation is handed off once and freed once
  a_alloc_owner_free :
  assert property (a_accept |-> (owner_q[alloc_entry] == OWN_FREE));

  a_disp_owner_ingress :
  assert property (disp_fire |-> (owner_q[ingress_sched_disp.entry] == OWN_INGRESS));

  a_own_free_owner_ingress :
  assert property (own_free_valid |-> (owner_q[own_free_entry] == OWN_INGRESS));

  a_sched_free_owner_sched :
  assert property (sched_ingress_free_valid |-> (owner_q[sched_ingress_free_entry] == OWN_SCHED));

  a_merge_free_owner_sched :
  assert property (sched_ingress_merge_free_valid
                   |-> (owner_q[sched_ingress_merge_free_entry] == OWN_SCHED));

  a_free_map_matches_owner :
  assert property (free_q == owner_free);

  a_hand_off_was_accepted :
  assert property (hand_off |-> hand_off_known);

  a_nothing_lost :
  assert property (pipeline_count == ingress_count);

  // hold and log
  a_unchecked_count :
  assert property (unchecked_count_q == (aq_count_q + CREDIT_W'(aq_inflight_q)
                                         + CREDIT_W'(pf_count) + CREDIT_W'(d_valid_q)));

  a_early_within_unchecked :
  assert property (early_count_q <= unchecked_count_q);

  a_log_single_source :
  assert property (!(a_drop && r_move && r_fail));

  // handshakes
  a_disp_stable :
  assert property ((ingress_sched_disp_valid && !sched_ingress_disp_ready)
                   |=> (ingress_sched_disp_valid && $stable(
      ingress_sched_disp
  )));

  a_bar_stable :
  assert property ((ingress_sync_bar_valid && !sync_ingress_bar_ready)
                   |=> (ingress_sync_bar_valid && $stable(
      ingress_sync_bar
  )));

  a_rsp_stable :
  assert property ((ingress_egress_rsp_valid && !egress_ingress_rsp_ready)
                   |=> (ingress_egress_rsp_valid && $stable(
      ingress_egress_rsp
  )));

  a_one_output :
  assert property ($onehot0(
      {ingress_sched_disp_valid, ingress_sync_bar_valid, ingress_egress_rsp_valid}
  ));

  a_rsp_is_error :
  assert property (ingress_egress_rsp_valid
                   |-> ((ingress_egress_rsp.status >= ST_ERR_ALIGN) && (ingress_egress_rsp.data == '0)));

  a_bar_count_range :
  assert property (ingress_sync_bar_valid
                   |-> ((ingress_sync_bar.count != '0) && (32'(ingress_sync_bar.count) <= 256)));

  a_disp_not_barrier :
  assert property (ingress_sched_disp_valid |-> (ingress_sched_disp.opcode != OP_BARRIER));

endmodule

bind fau_ingress fau_ingress_chk u_ingress_chk (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .ready                         (ready),
    .fau_fab_req_credit            (fau_fab_req_credit),
    .a_valid_q                     (a_valid_q),
    .a_accept                      (a_accept),
    .a_drop                        (a_drop),
    .alloc_entry                   (alloc_entry),
    .free_q                        (free_q),
    .fab_credit_q                  (fab_credit_q),
    .credit_d_q                    (credit_d_q),
    .owed_q                        (owed_q),
    .aq_count_q                    (aq_count_q),
    .aq_inflight_q                 (aq_inflight_q),
    .pf_push_ready                 (pf_push_ready),
    .regs_ingress_region           (regs_ingress_region),
    .regs_ingress_hold             (regs_ingress_hold),
    .ingress_regs_unchecked        (ingress_regs_unchecked),
    .unchecked_count_q             (unchecked_count_q),
    .early_count_q                 (early_count_q),
    .d_entry                       (d_q.arrival.entry),
    .d_move                        (d_move),
    .r_move                        (r_move),
    .r_fail                        (r_fail),
    .sched_ingress_free_valid      (sched_ingress_free_valid),
    .sched_ingress_free_entry      (sched_ingress_free_entry),
    .sched_ingress_merge_free_valid(sched_ingress_merge_free_valid),
    .sched_ingress_merge_free_entry(sched_ingress_merge_free_entry),
    .own_free_valid                (own_free_valid),
    .own_free_entry                (own_free_entry),
    .ingress_sched_disp_valid      (ingress_sched_disp_valid),
    .ingress_sched_disp            (ingress_sched_disp),
    .sched_ingress_disp_ready      (sched_ingress_disp_ready),
    .ingress_sync_bar_valid        (ingress_sync_bar_valid),
    .ingress_sync_bar              (ingress_sync_bar),
    .sync_ingress_bar_ready        (sync_ingress_bar_ready),
    .ingress_egress_rsp_valid      (ingress_egress_rsp_valid),
    .ingress_egress_rsp            (ingress_egress_rsp),
    .egress_ingress_rsp_ready      (egress_ingress_rsp_ready),
    .pf_count                      (pf_count),
    .d_valid_q                     (d_valid_q),
    .r_valid_q                     (r_valid_q),
    .t_valid_q                     (t_valid_q),
    .t_skid_valid_q                (t_skid_valid_q),
    .a_flit_q                      (a_flit_q)
);
