module fau_egress_once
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
    input fau_rsp_t sync_egress_rsp,
    input fau_rsp_t token
);

  localparam int unsigned SLOT_CNT_W = $clog2(ALU_RSP_SLOTS + 1);

  logic                        fau_fab_rsp_valid;
  fau_rsp_t                    fau_fab_rsp;
  logic                        egress_sched_slot_ret;
  logic                        egress_sched_rsp_ready;
  logic                        egress_ingress_rsp_ready;
  logic                        egress_sync_rsp_ready;

  logic                        started_q = 1'b0;
  fau_rsp_t                    token_q;
  logic                        token_in;
  logic                        token_seen_q;
  logic                        token_sent_q;
  logic                        token_send;
  logic     [  SLOT_CNT_W-1:0] alu_held_q;
  logic     [RSP_CREDIT_W-1:0] fabric_credit_q;
  logic     [            31:0] outstanding_q;
  logic     [             2:0] accepted;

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

  // responses accepted minus responses sent
  assign accepted = 3'(alu_egress_rsp_valid)
                  + 3'(sched_egress_rsp_valid && egress_sched_rsp_ready)
                  + 3'(ingress_egress_rsp_valid && egress_ingress_rsp_ready)
                  + 3'(sync_egress_rsp_valid && egress_sync_rsp_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= '0;
    else outstanding_q <= outstanding_q + 32'(accepted) - 32'(fau_fab_rsp_valid);
  end

  // one tracked response, free in value and presented at most once
  assign token_q = token;

  always_ff @(posedge clk) begin
    if (started_q) assume (token == $past(token));
  end

  assign token_in = (alu_egress_rsp_valid && (alu_egress_rsp == token_q))
                 || (sched_egress_rsp_valid && egress_sched_rsp_ready && (sched_egress_rsp == token_q))
                 || (ingress_egress_rsp_valid && egress_ingress_rsp_ready && (ingress_egress_rsp == token_q))
                 || (sync_egress_rsp_valid && egress_sync_rsp_ready && (sync_egress_rsp == token_q));
  assign token_send = fau_fab_rsp_valid && (fau_fab_rsp == token_q);

  always_comb begin
    if (rst_n && token_seen_q) assume (!token_in);
    if (rst_n && token_in) begin
      assume (!(alu_egress_rsp_valid && (alu_egress_rsp == token_q))
           + !(sched_egress_rsp_valid && egress_sched_rsp_ready && (sched_egress_rsp == token_q))
           + !(ingress_egress_rsp_valid && egress_ingress_rsp_ready && (ingress_egress_rsp == token_q))
           + !(sync_egress_rsp_valid && egress_sync_rsp_ready && (sync_egress_rsp == token_q)) == 3);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_seen_q <= 1'b0;
      token_sent_q <= 1'b0;
    end else begin
      if (token_in) token_seen_q <= 1'b1;
      if (token_send) token_sent_q <= 1'b1;
    end
  end

  // copies of the token held in the queues, one bit per queue slot
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned NUM_SLOTS = ALU_RSP_SLOTS + 3 * SKID_DEPTH;

  logic [NUM_SLOTS:0] token_at;

  for (genvar i = 0; i < ALU_RSP_SLOTS; i++) begin : g_alu_slot
    assign token_at[i] = (u_dut.u_alu_queue.mem_q[i] == token_q)
        && (4'(4'(i) - u_dut.u_alu_queue.rd_ptr_q) < u_dut.alu_count);
  end

  for (genvar i = 0; i < SKID_DEPTH; i++) begin : g_skid_slot
    assign token_at[ALU_RSP_SLOTS+i] = (u_dut.u_sched_skid.mem_q[i] == token_q)
        && (1'(1'(i) - u_dut.u_sched_skid.rd_ptr_q) < u_dut.sched_count);
    assign token_at[ALU_RSP_SLOTS+SKID_DEPTH+i] = (u_dut.u_ingress_skid.mem_q[i] == token_q)
        && (1'(1'(i) - u_dut.u_ingress_skid.rd_ptr_q) < u_dut.ingress_count);
    assign token_at[ALU_RSP_SLOTS+2*SKID_DEPTH+i] = (u_dut.u_sync_skid.mem_q[i] == token_q)
        && (1'(1'(i) - u_dut.u_sync_skid.rd_ptr_q) < u_dut.sync_count);
  end

  assign token_at[NUM_SLOTS] = token_send;

  // checks
  always_comb begin
    if (rst_n) begin
      assert (outstanding_q == 32'(u_dut.alu_count) + 32'(u_dut.sched_count)
          + 32'(u_dut.ingress_count) + 32'(u_dut.sync_count) + 32'(fau_fab_rsp_valid));
      if (token_send) assert (token_seen_q && !token_sent_q);
      assert ((token_at & (token_at - 1'b1)) == '0);
      assert ((token_at != '0) == (token_seen_q && !token_sent_q));
    end
  end

  // induction strengthening
  always_comb begin
    if (rst_n) begin
      assert (u_dut.alu_count <= SLOT_CNT_W'(ALU_RSP_SLOTS));
      assert (u_dut.sched_count <= 2'd2);
      assert (u_dut.ingress_count <= 2'd2);
      assert (u_dut.sync_count <= 2'd2);
      assert (alu_held_q == u_dut.alu_count);
      assert (fabric_credit_q == u_dut.credit_q + RSP_CREDIT_W'(fau_fab_rsp_valid));
      assert (u_dut.u_alu_queue.wr_ptr_q == 4'(u_dut.u_alu_queue.rd_ptr_q + u_dut.alu_count));
      assert (u_dut.u_sched_skid.wr_ptr_q == 1'(u_dut.u_sched_skid.rd_ptr_q + u_dut.sched_count));
      assert (u_dut.u_ingress_skid.wr_ptr_q == 1'(u_dut.u_ingress_skid.rd_ptr_q + u_dut.ingress_count));
      assert (u_dut.u_sync_skid.wr_ptr_q == 1'(u_dut.u_sync_skid.rd_ptr_q + u_dut.sync_count));
      if (fau_fab_rsp_valid) assert (ready);
      if (!ready) assert (u_dut.credit_q == '0 && !token_sent_q);
      if (!token_seen_q) assert (!token_sent_q);
    end
  end

endmodule
