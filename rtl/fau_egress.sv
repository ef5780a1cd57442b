module fau_egress
  import fau_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     ready,
    output logic     fau_fab_rsp_valid,
    output fau_rsp_t fau_fab_rsp,
    input  logic     fab_fau_rsp_credit,
    input  logic     alu_egress_rsp_valid,
    input  fau_rsp_t alu_egress_rsp,
    output logic     egress_sched_slot_ret,
    input  logic     sched_egress_rsp_valid,
    input  fau_rsp_t sched_egress_rsp,
    output logic     egress_sched_rsp_ready,
    input  logic     ingress_egress_rsp_valid,
    input  fau_rsp_t ingress_egress_rsp,
    output logic     egress_ingress_rsp_ready,
    input  logic     sync_egress_rsp_valid,
    input  fau_rsp_t sync_egress_rsp,
    output logic     egress_sync_rsp_ready
);

  localparam int unsigned NUM_SOURCES = 4;
  localparam int unsigned RSP_W = $bits(fau_rsp_t);
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned SLOT_CNT_W = $clog2(ALU_RSP_SLOTS + 1);

  typedef enum int unsigned {
    SRC_ALU    = 0,
    SRC_SCHED  = 1,
    SRC_INGRESS = 2,
    SRC_SYNC   = 3
  } source_e;

  logic     [ NUM_SOURCES-1:0]            src_valid;
  logic     [ NUM_SOURCES-1:0]            src_pop;
  logic     [ NUM_SOURCES-1:0][RSP_W-1:0] src_rsp;
  logic     [ NUM_SOURCES-1:0]            grant;

  // queue state read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic                                   alu_push_ready;
  logic     [  SLOT_CNT_W-1:0]            alu_count;
  logic     [  SKID_CNT_W-1:0]            sched_count;
  logic     [  SKID_CNT_W-1:0]            ingress_count;
  logic     [  SKID_CNT_W-1:0]            sync_count;
  // verilator lint_on UNUSEDSIGNAL

  logic     [RSP_CREDIT_W-1:0]            credit_q;
  logic                                   send;
  fau_rsp_t                               send_rsp;
  logic                                   rsp_valid_q;
  fau_rsp_t                               rsp_q;

  // the scheduler reserves a slot per issued op, so this queue cannot fill
  fau_fifo #(
      .DEPTH(ALU_RSP_SLOTS),
      .WIDTH(RSP_W)
  ) u_alu_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(alu_egress_rsp_valid),
      .push_ready(alu_push_ready),
      .push_data (alu_egress_rsp),
      .pop_valid (src_valid[SRC_ALU]),
      .pop_ready (src_pop[SRC_ALU]),
      .pop_data  (src_rsp[SRC_ALU]),
      .count     (alu_count)
  );

  // skid buffers
  fau_fifo #(
      .DEPTH(SKID_DEPTH),
      .WIDTH(RSP_W)
  ) u_sched_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sched_egress_rsp_valid),
      .push_ready(egress_sched_rsp_ready),
      .push_data (sched_egress_rsp),
      .pop_valid (src_valid[SRC_SCHED]),
      .pop_ready (src_pop[SRC_SCHED]),
      .pop_data  (src_rsp[SRC_SCHED]),
      .count     (sched_count)
  );

  fau_fifo #(
      .DEPTH(SKID_DEPTH),
      .WIDTH(RSP_W)
  ) u_ingress_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ingress_egress_rsp_valid),
      .push_ready(egress_ingress_rsp_ready),
      .push_data (ingress_egress_rsp),
      .pop_valid (src_valid[SRC_INGRESS]),
      .pop_ready (src_pop[SRC_INGRESS]),
      .pop_data  (src_rsp[SRC_INGRESS]),
      .count     (ingress_count)
  );

  fau_fifo #(
      .DEPTH(SKID_DEPTH),
      .WIDTH(RSP_W)
  ) u_sync_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sync_egress_rsp_valid),
      .push_ready(egress_sync_rsp_ready),
      .push_data (sync_egress_rsp),
      .pop_valid (src_valid[SRC_SYNC]),
      .pop_ready (src_pop[SRC_SYNC]),
      .pop_data  (src_rsp[SRC_SYNC]),
      .count     (sync_count)
  );

  // arbitration
  assign send = ready && (credit_q != '0) && (src_valid != '0);

  fau_rr_arb #(
      .N(NUM_SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (src_valid),
      .advance(send),
      .gnt    (grant)
  );

  assign src_pop = send ? grant : '0;
  assign egress_sched_slot_ret = src_pop[SRC_ALU];

  always_comb begin
    send_rsp = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (grant[s]) send_rsp = fau_rsp_t'(src_rsp[s]);
    end
  end

  // response credits, counted only while ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_q <= '0;
    else if (ready && (fab_fau_rsp_credit != send))
      credit_q <= fab_fau_rsp_credit ? credit_q + 1'b1 : credit_q - 1'b1;
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= send;
  end

  always_ff @(posedge clk) begin
    if (send) rsp_q <= send_rsp;
  end

  assign fau_fab_rsp_valid = rsp_valid_q;
  assign fau_fab_rsp       = rsp_q;

endmodule
