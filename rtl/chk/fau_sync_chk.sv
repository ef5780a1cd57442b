module fau_sync_chk
  import fau_pkg::*;
#(
    parameter int unsigned EVQ_DEPTH = 16,
    parameter int unsigned ANSWER_BOUND = 1024,
    localparam int unsigned EVQ_CNT_W = $clog2(EVQ_DEPTH + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           alu_sync_evt_valid,
    input logic                           store_sync_loss_valid,
    input fau_loc_t                       store_sync_loss,
    input logic                           sync_store_loss_ready,
    input logic                           ingress_sync_bar_valid,
    input fau_bar_req_t                   ingress_sync_bar,
    input logic                           sync_ingress_bar_ready,
    input logic                           bar_ram,
    input logic                           free_valid_q,
    input logic         [  EVQ_CNT_W-1:0] evq_count_q,
    input logic                           sync_egress_rsp_valid,
    input logic                           egress_sync_rsp_ready,
    input fau_rsp_t                       sync_egress_rsp,
    input logic                           sync_sched_recheck_valid,
    input logic                           sched_sync_recheck_ready,
    input fau_issue_t                     sync_sched_recheck,
    input logic                           lane_q,
    input logic                           rsp_push_ready,
    input logic                           recheck_push_valid,
    input logic                           recheck_push_ready,
    input logic         [NUM_WAITERS-1:0] entry_valid,
    input logic         [NUM_WAITERS-1:0] entry_answer,
    input logic         [NUM_WAITERS-1:0] entry_inflight,
    input logic                           alloc_go,
    input logic         [   WAITER_W-1:0] free_idx_q,
    input logic                           free_go,
    input logic         [   WAITER_W-1:0] free_entry,
    input logic                           answer_go,
    input logic                           ev_go,
    input logic                           ev_recheck,
    input logic         [   WAITER_W-1:0] ev_waiter,
    input logic                           recheck_go,
    input logic         [   WAITER_W-1:0] recheck_cand_idx_q
);

  logic        [NUM_WAITERS-1:0] live_q;
  int unsigned                   answer_wait_q;

  // shadow occupancy, kept apart from the table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      if (free_go) live_q[free_entry] <= 1'b0;
      if (alloc_go) live_q[free_idx_q] <= 1'b1;
    end
  end

  // cycles an answered entry has waited while egress was ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answer_wait_q <= 0;
    else if (answer_go || (entry_answer == '0)) answer_wait_q <= 0;
    else if (egress_sync_rsp_ready) answer_wait_q <= answer_wait_q + 1;
  end

  // event queue
  a_evq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(evq_count_q) + 32'(alu_sync_evt_valid)) <= EVQ_DEPTH);

  // input handshakes
  a_loss_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_sync_loss_valid && !sync_store_loss_ready |=>
      store_sync_loss_valid && $stable(
      store_sync_loss
  ));

  a_bar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_sync_bar_valid && !sync_ingress_bar_ready |=>
      ingress_sync_bar_valid && $stable(
      ingress_sync_bar
  ));

  a_bar_park_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) bar_ram |-> free_valid_q);

  // entries answered once
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_go |-> !entry_valid[free_idx_q] && !live_q[free_idx_q]);

  a_answer_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_go |-> entry_valid[free_entry] && live_q[free_entry]);

  a_answer_progress :
  assert property (@(posedge clk) disable iff (!rst_n) answer_wait_q < ANSWER_BOUND);

  a_answer_marked :
  assert property (@(posedge clk) disable iff (!rst_n) answer_go |-> entry_answer[free_entry]);

  a_free_entry_gone :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_go && !(alloc_go && free_idx_q == free_entry) |=> !entry_valid[$past(
      free_entry
  )]);

  // recheck in flight
  a_recheck_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    recheck_go |-> entry_valid[recheck_cand_idx_q] && !entry_inflight[recheck_cand_idx_q]);

  a_result_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_go && ev_recheck |-> entry_valid[ev_waiter] && entry_inflight[ev_waiter]);

  a_answer_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_answer & entry_inflight) == '0);

  a_flags_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((entry_answer | entry_inflight) & ~entry_valid) == '0);

  // output queues and handshakes
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) lane_q |-> rsp_push_ready);

  a_recheck_room :
  assert property (@(posedge clk) disable iff (!rst_n) recheck_push_valid |-> recheck_push_ready);

  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_egress_rsp_valid && !egress_sync_rsp_ready |=>
      sync_egress_rsp_valid && $stable(
      sync_egress_rsp
  ));

  a_recheck_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_sched_recheck_valid && !sched_sync_recheck_ready |=>
      sync_sched_recheck_valid && $stable(
      sync_sched_recheck
  ));

  a_recheck_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_sched_recheck_valid |-> sync_sched_recheck.recheck);

endmodule

bind fau_sync fau_sync_chk u_fau_sync_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .alu_sync_evt_valid      (alu_sync_evt_valid),
    .store_sync_loss_valid   (store_sync_loss_valid),
    .store_sync_loss         (store_sync_loss),
    .sync_store_loss_ready   (sync_store_loss_ready),
    .ingress_sync_bar_valid  (ingress_sync_bar_valid),
    .ingress_sync_bar        (ingress_sync_bar),
    .sync_ingress_bar_ready  (sync_ingress_bar_ready),
    .bar_ram                 (bar_ram),
    .free_valid_q            (free_valid_q),
    .evq_count_q             (u_evq.count_q),
    .sync_egress_rsp_valid   (sync_egress_rsp_valid),
    .egress_sync_rsp_ready   (egress_sync_rsp_ready),
    .sync_egress_rsp         (sync_egress_rsp),
    .sync_sched_recheck_valid(sync_sched_recheck_valid),
    .sched_sync_recheck_ready(sched_sync_recheck_ready),
    .sync_sched_recheck      (sync_sched_recheck),
    .lane_q                  (lane_q),
    .rsp_push_ready          (rsp_push_ready),
    .recheck_push_valid      (recheck_push_valid),
    .recheck_push_ready      (recheck_push_ready),
    .entry_valid             (entry_valid),
    .entry_answer            (entry_answer),
    .entry_inflight          (entry_inflight),
    .alloc_go                (alloc_go),
    .free_idx_q              (free_idx_q),
    .free_go                 (free_go),
    .free_entry              (free_entry),
    .answer_go               (answer_go),
    .ev_go                   (ev_go),
    .ev_recheck              (ev_recheck),
    .ev_waiter               (evq_head.waiter),
    .recheck_go              (recheck_go),
    .recheck_cand_idx_q      (recheck_cand_idx_q)
);
