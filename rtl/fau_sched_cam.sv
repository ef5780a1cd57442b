module fau_sched_cam
  import fau_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      ingress_sched_disp_valid,
    input  fau_disp_t ingress_sched_disp,
    output logic      sched_ingress_disp_ready,

    input  logic              agent_sched_snoop_valid,
    input  logic [LINE_W-1:0] agent_sched_snoop_line,
    output logic              sched_agent_snoop_ready,
    input  logic              snoop_idle,

    input logic [NUM_LTE-1:0]             lte_valid,
    input logic [NUM_LTE-1:0][LINE_W-1:0] lte_line,
    input logic                           alloc_valid,
    input logic [  LTE_W-1:0]             alloc_lte,
    input logic [ LINE_W-1:0]             alloc_line,

    input  logic                    action_fire,
    output logic                    disp_take,
    output logic                    req_valid,
    output fau_disp_t               req,
    output logic      [NUM_LTE-1:0] req_match,
    output logic      [ LINE_W-1:0] snoop_line,
    output logic      [NUM_LTE-1:0] snoop_match
);

  logic                    snoop_take;
  logic      [ LINE_W-1:0] cmp_line;
  logic      [NUM_LTE-1:0] cmp_match;
  logic                    alloc_same_in;
  logic                    alloc_same_req;
  logic                    alloc_same_snoop;
  logic      [NUM_LTE-1:0] alloc_onehot;

  logic                    req_valid_q;
  fau_disp_t               req_q;
  logic      [NUM_LTE-1:0] req_match_q;
  logic      [ LINE_W-1:0] snoop_line_q;
  logic      [NUM_LTE-1:0] snoop_match_q;

  // input select, snoops first
  assign snoop_take = agent_sched_snoop_valid && snoop_idle;
  assign sched_agent_snoop_ready = snoop_idle;
  assign sched_ingress_disp_ready = !snoop_take && (!req_valid_q || action_fire);
  assign disp_take = ingress_sched_disp_valid && sched_ingress_disp_ready;
  assign cmp_line = snoop_take ? agent_sched_snoop_line : ingress_sched_disp.line;

  // line compare
  always_comb begin
    for (int e = 0; e < NUM_LTE; e++) begin
      cmp_match[e] = lte_valid[e] && (lte_line[e] == cmp_line);
    end
  end

  // An entry allocated in this cycle is not yet in the table. Its line is
  // forwarded into every held match vector.
  assign alloc_onehot     = alloc_valid ? (NUM_LTE'(1) << alloc_lte) : '0;
  assign alloc_same_in    = (alloc_line == cmp_line);
  assign alloc_same_req   = (alloc_line == req_q.line);
  assign alloc_same_snoop = (alloc_line == snoop_line_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (disp_take) begin
      req_valid_q <= 1'b1;
    end else if (action_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (disp_take) begin
      req_q       <= ingress_sched_disp;
      req_match_q <= cmp_match | (alloc_same_in ? alloc_onehot : '0);
    end else begin
      req_match_q <= (req_match_q & lte_valid) | (alloc_same_req ? alloc_onehot : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (snoop_take) begin
      snoop_line_q  <= agent_sched_snoop_line;
      snoop_match_q <= cmp_match | (alloc_same_in ? alloc_onehot : '0);
    end else begin
      snoop_match_q <= (snoop_match_q & lte_valid) | (alloc_same_snoop ? alloc_onehot : '0);
    end
  end

  // Entries that retired since the compare drop out. A held vector is
  // cleaned every cycle as well, so that a reused entry never matches.
  assign req_valid   = req_valid_q;
  assign req         = req_q;
  assign req_match   = req_match_q & lte_valid;
  assign snoop_line  = snoop_line_q;
  assign snoop_match = snoop_match_q & lte_valid;

endmodule
