module fau_egress_chk
  import fau_pkg::*;
#(
    localparam int unsigned NUM_SOURCES = 4,
    localparam int unsigned SLOT_CNT_W  = $clog2(ALU_RSP_SLOTS + 1),
    localparam int unsigned SKID_CNT_W  = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ready,
    input logic                        fau_fab_rsp_valid,
    input fau_rsp_t                    fau_fab_rsp,
    input logic                        fab_fau_rsp_credit,
    input logic                        alu_egress_rsp_valid,
    input fau_rsp_t                    alu_egress_rsp,
    input logic                        alu_push_ready,
    input logic                        egress_sched_slot_ret,
    input logic                        sched_egress_rsp_valid,
    input fau_rsp_t                    sched_egress_rsp,
    input logic                        egress_sched_rsp_ready,
    input logic                        ingress_egress_rsp_valid,
    input fau_rsp_t                    ingress_egress_rsp,
    input logic                        egress_ingress_rsp_ready,
    input logic                        sync_egress_rsp_valid,
    input fau_rsp_t                    sync_egress_rsp,
    input logic                        egress_sync_rsp_ready,
    input logic                        send,
    input logic     [ NUM_SOURCES-1:0] src_valid,
    input logic     [ NUM_SOURCES-1:0] grant,
    input logic     [RSP_CREDIT_W-1:0] credit_q,
    input logic     [  SLOT_CNT_W-1:0] alu_count,
    input logic     [  SKID_CNT_W-1:0] sched_count,
    input logic     [  SKID_CNT_W-1:0] ingress_count,
    input logic     [  SKID_CNT_W-1:0] sync_count
);

  logic        [31:0] outstanding_q;
  logic        [ 2:0] accepted;

  // responses taken and not yet sent, counted per value
  int unsigned        held_q        [fau_rsp_t];
  logic               sent_was_held;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // responses accepted minus responses sent
  assign accepted = 3'(alu_egress_rsp_valid)
                  + 3'(sched_egress_rsp_valid && egress_sched_rsp_ready)
                  + 3'(ingress_egress_rsp_valid && egress_ingress_rsp_ready)
                  + 3'(sync_egress_rsp_valid && egress_sync_rsp_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= '0;
    else outstanding_q <= outstanding_q + 32'(accepted) - 32'(fau_fab_rsp_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q.delete();
    end else begin
      if (alu_egress_rsp_valid) held_q[alu_egress_rsp] = held_q[alu_egress_rsp] + 1;
      if (sched_egress_rsp_valid && egress_sched_rsp_ready)
        held_q[sched_egress_rsp] = held_q[sched_egress_rsp] + 1;
      if (ingress_egress_rsp_valid && egress_ingress_rsp_ready)
        held_q[ingress_egress_rsp] = held_q[ingress_egress_rsp] + 1;
      if (sync_egress_rsp_valid && egress_sync_rsp_ready)
        held_q[sync_egress_rsp] = held_q[sync_egress_rsp] + 1;
      if (fau_fab_rsp_valid && held_q.exists(fau_fab_rsp)) begin
        if (held_q[fau_fab_rsp] == 1) held_q.delete(fau_fab_rsp);
        else held_q[fau_fab_rsp] = held_q[fau_fab_rsp] - 1;
      end
    end
  end

  always_comb begin
    sent_was_held = held_q.exists(fau_fab_rsp);
  end

  // sends that passed over a source with a pending response
  logic [NUM_SOURCES-1:0][7:0] passed_q;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) passed_q[s] <= '0;
      else if ((send && grant[s]) || !src_valid[s]) passed_q[s] <= '0;
      else if (send) passed_q[s] <= passed_q[s] + 1'b1;
    end

    a_source_served :
    assert property (passed_q[s] <= 8'(NUM_SOURCES - 1));
  end

  // a response leaves only as often as it was taken, unchanged
  a_sent_was_taken :
  assert property (fau_fab_rsp_valid |-> sent_was_held);

  a_one_per_accept :
  assert property (outstanding_q == (32'(alu_count) + 32'(sched_count) + 32'(ingress_count)
                                     + 32'(sync_count) + 32'(fau_fab_rsp_valid)));

  // credits
  a_send_with_credit :
  assert property (send |-> (ready && (credit_q != '0)));

  a_no_rsp_while_not_ready :
  assert property (fau_fab_rsp_valid |-> $past(ready));

  a_credit_no_wrap :
  assert property ((fab_fau_rsp_credit && ready && !send) |-> (credit_q != '1))
  else $warning("response credit grant beyond 255");

  // alu queue
  a_alu_no_overflow :
  assert property (alu_egress_rsp_valid |-> alu_push_ready);

  a_alu_bound :
  assert property (alu_count <= SLOT_CNT_W'(ALU_RSP_SLOTS));

  a_slot_ret_on_alu_pop :
  assert property (egress_sched_slot_ret |-> (send && grant[0]));

  // arbitration
  a_grant_onehot :
  assert property ($onehot0(grant));

  a_grant_requested :
  assert property (send |-> ((grant & src_valid) == grant) && (grant != '0));

  // source handshakes
  a_sched_stable :
  assert property ((sched_egress_rsp_valid && !egress_sched_rsp_ready)
                   |=> (sched_egress_rsp_valid && $stable(
      sched_egress_rsp
  )));

  a_ingress_stable :
  assert property ((ingress_egress_rsp_valid && !egress_ingress_rsp_ready)
                   |=> (ingress_egress_rsp_valid && $stable(
      ingress_egress_rsp
  )));

  a_sync_stable :
  assert property ((sync_egress_rsp_valid && !egress_sync_rsp_ready)
                   |=> (sync_egress_rsp_valid && $stable(
      sync_egress_rsp
  )));

endmodule

bind fau_egress fau_egress_chk u_egress_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ready                   (ready),
    .fau_fab_rsp_valid       (fau_fab_rsp_valid),
    .fau_fab_rsp             (fau_fab_rsp),
    .fab_fau_rsp_credit      (fab_fau_rsp_credit),
    .alu_egress_rsp_valid    (alu_egress_rsp_valid),
    .alu_egress_rsp          (alu_egress_rsp),
    .alu_push_ready          (alu_push_ready),
    .egress_sched_slot_ret   (egress_sched_slot_ret),
    .sched_egress_rsp_valid  (sched_egress_rsp_valid),
    .sched_egress_rsp        (sched_egress_rsp),
    .egress_sched_rsp_ready  (egress_sched_rsp_ready),
    .ingress_egress_rsp_valid(ingress_egress_rsp_valid),
    .ingress_egress_rsp      (ingress_egress_rsp),
    .egress_ingress_rsp_ready(egress_ingress_rsp_ready),
    .sync_egress_rsp_valid   (sync_egress_rsp_valid),
    .sync_egress_rsp         (sync_egress_rsp),
    .egress_sync_rsp_ready   (egress_sync_rsp_ready),
    .send                    (send),
    .src_valid               (src_valid),
    .grant                   (grant),
    .credit_q                (credit_q),
    .alu_count               (alu_count),
    .sched_count             (sched_count),
    .ingress_count           (ingress_count),
    .sync_count              (sync_count)
);
