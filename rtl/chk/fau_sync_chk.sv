module fau_sync_chk
  import fau_pkg::*;
#(
    parameter int unsigned EVQ_DEPTH = 16,
    parameter int unsigned ANSWER_BOUND = 1024,
    parameter int unsigned WAKE_BUFFERS = 4,
    localparam int unsigned EVQ_CNT_W = $clog2(EVQ_DEPTH + 1),
    localparam int unsigned BUFFER_W = $clog2(WAKE_BUFFERS)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            alu_sync_evt_valid,
    input logic                            store_sync_loss_valid,
    input fau_loc_t                        store_sync_loss,
    input logic                            sync_store_loss_ready,
    input logic                            ingress_sync_bar_valid,
    input fau_bar_req_t                    ingress_sync_bar,
    input logic                            sync_ingress_bar_ready,
    input logic                            bar_ram,
    input logic                            free_valid_q,
    input logic         [   EVQ_CNT_W-1:0] evq_count_q,
    input logic                            sync_egress_rsp_valid,
    input logic                            egress_sync_rsp_ready,
    input fau_rsp_t                        sync_egress_rsp,
    input logic                            lane_q,
    input logic                            rsp_push_ready,
    input logic                            rsp_push_wake,
    input fau_rsp_t                        rsp_push,
    input logic         [            63:0] rsp_push_cmp,
    input logic         [ NUM_WAITERS-1:0] entry_valid,
    input logic         [ NUM_WAITERS-1:0] entry_answer,
    input logic         [ NUM_WAITERS-1:0] entry_wake,
    input logic                            alloc_go,
    input logic         [    WAITER_W-1:0] free_idx_q,
    input logic                            free_go,
    input logic         [    WAITER_W-1:0] free_entry,
    input logic         [    BUFFER_W-1:0] free_buffer,
    input logic                            answer_go,
    input logic                            wake_go,
    input logic         [ NUM_WAITERS-1:0] wake_hit,
    input logic         [    BUFFER_W-1:0] wake_buffer,
    input logic                            ev_hold,
    input logic         [WAKE_BUFFERS-1:0] buffer_busy
);

  logic        [NUM_WAITERS-1:0] live_q;
  int unsigned                   answer_wait_q;
  int unsigned                   buffer_refs_q [WAKE_BUFFERS];
  int unsigned                   wake_count;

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

  // shadow count of the woken waiters that each wake buffer still answers
  always_comb begin
    wake_count = 0;
    for (int i = 0; i < NUM_WAITERS; i++) wake_count += 32'(wake_hit[i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < WAKE_BUFFERS; b++) buffer_refs_q[b] <= 0;
    end else begin
      for (int b = 0; b < WAKE_BUFFERS; b++) begin
        buffer_refs_q[b] <= buffer_refs_q[b]
            + ((wake_go && wake_buffer == BUFFER_W'(b)) ? wake_count : 0)
            - ((free_go && entry_wake[free_entry] && free_buffer == BUFFER_W'(b)) ? 1 : 0);
      end
    end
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

  a_answer_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_answer & ~entry_valid) == '0);

  a_wake_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n) wake_go |-> buffer_refs_q[wake_buffer] == 0);

  for (genvar b = 0; b < WAKE_BUFFERS; b++) begin : g_buffer
    a_buffer_busy_shadow :
    assert property (@(posedge clk) disable iff (!rst_n) buffer_busy[b] == (buffer_refs_q[b] != 0));
  end

  a_hold_needs_wake :
  assert property (@(posedge clk) disable iff (!rst_n) ev_hold |-> wake_hit != '0);

  a_wake_differs :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_q && rsp_push_wake |-> rsp_push.status == ST_OK && rsp_push.data[63:0] != rsp_push_cmp);

  // output queues and handshakes
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) lane_q |-> rsp_push_ready);

  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_egress_rsp_valid && !egress_sync_rsp_ready |=>
      sync_egress_rsp_valid && $stable(
      sync_egress_rsp
  ));

endmodule

bind fau_sync fau_sync_chk u_fau_sync_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .alu_sync_evt_valid    (alu_sync_evt_valid),
    .store_sync_loss_valid (store_sync_loss_valid),
    .store_sync_loss       (store_sync_loss),
    .sync_store_loss_ready (sync_store_loss_ready),
    .ingress_sync_bar_valid(ingress_sync_bar_valid),
    .ingress_sync_bar      (ingress_sync_bar),
    .sync_ingress_bar_ready(sync_ingress_bar_ready),
    .bar_ram               (bar_ram),
    .free_valid_q          (free_valid_q),
    .evq_count_q           (u_evq.count_q),
    .sync_egress_rsp_valid (sync_egress_rsp_valid),
    .egress_sync_rsp_ready (egress_sync_rsp_ready),
    .sync_egress_rsp       (sync_egress_rsp),
    .lane_q                (lane_q),
    .rsp_push_ready        (rsp_push_ready),
    .rsp_push_wake         (!imm_valid_q && (read_code_q == ANS_WAKE)),
    .rsp_push              (rsp_push),
    .rsp_push_cmp          (ram_rpayload.cmp),
    .entry_valid           (entry_valid),
    .entry_answer          (entry_answer),
    .entry_wake            (entry_wake),
    .alloc_go              (alloc_go),
    .free_idx_q            (free_idx_q),
    .free_go               (free_go),
    .free_entry            (free_entry),
    .free_buffer           (table_q[free_entry].buffer),
    .answer_go             (answer_go),
    .wake_go               (wake_go),
    .wake_hit              (wake_hit),
    .wake_buffer           (buffer_free_idx),
    .ev_hold               (ev_hold),
    .buffer_busy           (buffer_busy)
);
