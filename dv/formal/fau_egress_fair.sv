module fau_egress_fair
  import fau_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     ready,
    input logic     fab_fau_rsp_credit,
    input logic     alu_egress_rsp_valid,
    input fau_rsp_t alu_egress_rsp,
    input logic     sched_egress_rsp_valid,
    input fau_rsp_t sched_egress_rsp,
    input logic     ingress_egress_rsp_valid,
    input fau_rsp_t ingress_egress_rsp,
    input logic     sync_egress_rsp_valid,
    input fau_rsp_t sync_egress_rsp
);

  localparam int unsigned SLOT_CNT_W = $clog2(ALU_RSP_SLOTS + 1);
  localparam int unsigned WAIT_W = 8;
  localparam int unsigned NUM_SOURCES = 4;

  logic                        fau_fab_rsp_valid;
  fau_rsp_t                    fau_fab_rsp;
  logic                        egress_sched_slot_ret;
  logic                        egress_sched_rsp_ready;
  logic                        egress_ingress_rsp_ready;
  logic                        egress_sync_rsp_ready;

  logic                        started_q = 1'b0;
  logic     [  SLOT_CNT_W-1:0] alu_held_q;
  logic     [RSP_CREDIT_W-1:0] fabric_credit_q;

  fau_egress u_dut (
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
    if (started_q && $past(ready)) assume (ready);
  end

  // sources hold a pending response
  always_ff @(posedge clk) begin
    if (rst_n && $past(rst_n)) begin
      if ($past(sched_egress_rsp_valid && !egress_sched_rsp_ready))
        assume (sched_egress_rsp_valid && (sched_egress_rsp == $past(sched_egress_rsp)));
      if ($past(ingress_egress_rsp_valid && !egress_ingress_rsp_ready))
        assume (ingress_egress_rsp_valid && (ingress_egress_rsp == $past(ingress_egress_rsp)));
      if ($past(sync_egress_rsp_valid && !egress_sync_rsp_ready))
        assume (sync_egress_rsp_valid && (sync_egress_rsp == $past(sync_egress_rsp)));
    end
  end

  // the scheduler issues an op only with a free response slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alu_held_q <= '0;
    else
      alu_held_q <= alu_held_q + SLOT_CNT_W'(alu_egress_rsp_valid) - SLOT_CNT_W'(egress_sched_slot_ret);
  end

  always_comb begin
    if (alu_egress_rsp_valid) assume (alu_held_q < SLOT_CNT_W'(ALU_RSP_SLOTS));
  end

  // the fabric grants at most 255 credits beyond those spent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fabric_credit_q <= '0;
    else if (ready)
      fabric_credit_q <= fabric_credit_q + RSP_CREDIT_W'(fab_fau_rsp_credit) - RSP_CREDIT_W'(fau_fab_rsp_valid);
  end

  always_comb begin
    if (ready && fab_fau_rsp_credit) assume (fabric_credit_q != '1);
  end

  // sends that passed over a source with a pending response
  logic [NUM_SOURCES-1:0][WAIT_W-1:0] passed_q;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) passed_q[s] <= '0;
      else if (u_dut.src_pop[s] || !u_dut.src_valid[s]) passed_q[s] <= '0;
      else if (u_dut.send) passed_q[s] <= passed_q[s] + 1'b1;
    end
  end

  // checks
  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) assert (passed_q[s] <= WAIT_W'(NUM_SOURCES - 1));
    end
  end

endmodule
