module fau_top_cov
  import fau_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          fau_ready,
    input logic                          fau_fab_rsp_valid,
    input fau_status_e                   fau_fab_rsp_status,
    input logic        [NUM_REGIONS-1:0] ingress_regs_region_busy,
    input logic        [NUM_REGIONS-1:0] sched_regs_region_busy
);

  covergroup response;
    status: coverpoint fau_fab_rsp_status {
      bins ok = {ST_OK};
      bins recheck = {ST_RECHECK};
      bins timeout = {ST_TIMEOUT};
      bins retry = {ST_RETRY};
      bins aborted = {ST_ABORTED};
      bins error_align = {ST_ERR_ALIGN};
      bins error_region = {ST_ERR_REGION};
      bins error_opcode = {ST_ERR_OPCODE};
      bins error_barrier = {ST_ERR_BARRIER};
      bins log_credit = {ST_LOG_CREDIT};
      bins log_fill = {ST_LOG_FILL};
    }
  endgroup

  response response_cover = new();

  // The reset synchronizer has no reset of its own, so the block runs from its unknown power-up
  // state until its first reset, and nothing is counted before that.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && reset_seen && fau_fab_rsp_valid) response_cover.sample();
  end

  // the reset port is sampled raw, so the cycle before it falls still shows the traffic
  reset_in_mid_traffic :
  cover property (@(posedge clk)
    fau_ready && ((ingress_regs_region_busy | sched_regs_region_busy) != '0) ##1 !rst_n);

endmodule

bind fau_top fau_top_cov u_fau_top_cov (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .fau_ready               (fau_ready),
    .fau_fab_rsp_valid       (fau_fab_rsp_valid),
    .fau_fab_rsp_status      (fau_fab_rsp.status),
    .ingress_regs_region_busy(ingress_regs_region_busy),
    .sched_regs_region_busy  (sched_regs_region_busy)
);
