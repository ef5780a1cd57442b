module fau_sched_chk
  import fau_pkg::*;
#(
    parameter int unsigned RSP_DEPTH = 4,
    parameter int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                            ingress_sched_disp_valid,
    input fau_disp_t                       ingress_sched_disp,
    input logic                            sched_ingress_disp_ready,
    input logic                            sched_ingress_free_valid,
    input logic                            sched_ingress_rd_valid,
    input logic                            sched_alu_issue_valid,
    input fau_issue_t                      sched_alu_issue,
    input logic                            alu_sched_stall,
    input logic                            sched_agent_readown_valid,
    input fau_readown_t                    sched_agent_readown,
    input logic                            agent_sched_readown_ready,
    input logic                            sched_agent_compack_valid,
    input fau_compack_t                    sched_agent_compack,
    input logic                            agent_sched_compack_ready,
    input logic                            sched_egress_rsp_valid,
    input fau_rsp_t                        sched_egress_rsp,
    input logic                            egress_sched_rsp_ready,
    input logic                            agent_sched_snoop_valid,
    input logic            [   LINE_W-1:0] agent_sched_snoop_line,
    input logic                            sched_agent_snoop_ready,
    input logic                            sched_agent_snoop_res_valid,
    input fau_snp_res_e                    sched_agent_snoop_res,
    input logic                            sched_store_snoop_valid,
    input logic                            sched_store_lookup_valid,
    input fau_lookup_t                     sched_store_lookup,
    input logic                            store_sched_lookup_res_valid,
    input fau_lookup_res_t                 store_sched_lookup_res,
    input logic                            snoop_idle,
    input logic                            req_valid,
    input logic            [  NUM_LTE-1:0] req_match,
    input logic            [  NUM_LTE-1:0] snoop_match,
    input logic                            action_fire,
    input logic            [  NUM_LTE-1:0] lte_lookup,
    input logic            [  NUM_LTE-1:0] lte_ready,
    input logic            [  NUM_LTE-1:0] eligible,
    input logic                            commit,
    input logic            [    LTE_W-1:0] commit_lte,
    input logic                            merge_valid,
    input logic                            merge_room,
    input logic                            merge_lookup_sent,
    input logic            [RSP_CNT_W-1:0] rsp_count
);

  localparam int unsigned RESERVED = NUM_LTE - 1;

  // handshakes hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_agent_readown_valid && !agent_sched_readown_ready
    |=> sched_agent_readown_valid && $stable(
      sched_agent_readown
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_agent_compack_valid && !agent_sched_compack_ready
    |=> sched_agent_compack_valid && $stable(
      sched_agent_compack
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_egress_rsp_valid && !egress_sched_rsp_ready
    |=> sched_egress_rsp_valid && $stable(
      sched_egress_rsp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_alu_issue_valid && alu_sched_stall
    |=> sched_alu_issue_valid && $stable(
      sched_alu_issue
  ));

  // partners keep their own transfers
  assume property (@(posedge clk) disable iff (!rst_n)
    ingress_sched_disp_valid && !sched_ingress_disp_ready
    |=> ingress_sched_disp_valid && $stable(
      ingress_sched_disp
  ));
  assume property (@(posedge clk) disable iff (!rst_n)
    agent_sched_snoop_valid && !sched_agent_snoop_ready
    |=> agent_sched_snoop_valid && $stable(
      agent_sched_snoop_line
  ));

  // one line table entry per line
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_match));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(snoop_match));

  // requests never queue on the reserved entry
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_match[RESERVED] |-> !action_fire);
  assert property (@(posedge clk) disable iff (!rst_n) !eligible[RESERVED]);
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_alu_issue_valid && !sched_alu_issue.recheck |-> sched_alu_issue.lte != LTE_W'(RESERVED));
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_agent_readown_valid |-> sched_agent_readown.lte != LTE_W'(RESERVED));
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_store_lookup_valid && (sched_store_lookup.kind != LK_SNOOP)
    |-> sched_store_lookup.lte != LTE_W'(RESERVED));

  // issue only from ready lines
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> lte_ready[commit_lte]);
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ingress_free_valid |-> sched_alu_issue_valid && !alu_sched_stall);
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ingress_rd_valid |-> sched_alu_issue_valid && !sched_alu_issue.recheck);

  // an activation result finds its entry in lookup
  assert property (@(posedge clk) disable iff (!rst_n)
    store_sched_lookup_res_valid && (store_sched_lookup_res.kind != LK_SNOOP)
    |-> lte_lookup[store_sched_lookup_res.lte]);
  assert property (@(posedge clk) disable iff (!rst_n)
    store_sched_lookup_res_valid && store_sched_lookup_res.merged
    |-> store_sched_lookup_res.kind == LK_MERGE);

  // snoop answers
  assert property (@(posedge clk) disable iff (!rst_n) sched_agent_snoop_res_valid |-> !snoop_idle);
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_agent_snoop_res_valid && (sched_agent_snoop_res == SNP_HIT) |-> sched_store_snoop_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_store_snoop_valid |-> sched_agent_snoop_res_valid && (sched_agent_snoop_res == SNP_HIT));
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_agent_snoop_res_valid |=> !sched_agent_snoop_res_valid);

  // merge completions always find room
  assert property (@(posedge clk) disable iff (!rst_n) merge_lookup_sent |-> merge_room);
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> rsp_count < RSP_CNT_W'(RSP_DEPTH));

endmodule

bind fau_sched fau_sched_chk #(
    .RSP_DEPTH(RSP_DEPTH)
) u_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingress_sched_disp_valid(ingress_sched_disp_valid),
    .ingress_sched_disp(ingress_sched_disp),
    .sched_ingress_disp_ready(sched_ingress_disp_ready),
    .sched_ingress_free_valid(sched_ingress_free_valid),
    .sched_ingress_rd_valid(sched_ingress_rd_valid),
    .sched_alu_issue_valid(sched_alu_issue_valid),
    .sched_alu_issue(sched_alu_issue),
    .alu_sched_stall(alu_sched_stall),
    .sched_agent_readown_valid(sched_agent_readown_valid),
    .sched_agent_readown(sched_agent_readown),
    .agent_sched_readown_ready(agent_sched_readown_ready),
    .sched_agent_compack_valid(sched_agent_compack_valid),
    .sched_agent_compack(sched_agent_compack),
    .agent_sched_compack_ready(agent_sched_compack_ready),
    .sched_egress_rsp_valid(sched_egress_rsp_valid),
    .sched_egress_rsp(sched_egress_rsp),
    .egress_sched_rsp_ready(egress_sched_rsp_ready),
    .agent_sched_snoop_valid(agent_sched_snoop_valid),
    .agent_sched_snoop_line(agent_sched_snoop_line),
    .sched_agent_snoop_ready(sched_agent_snoop_ready),
    .sched_agent_snoop_res_valid(sched_agent_snoop_res_valid),
    .sched_agent_snoop_res(sched_agent_snoop_res),
    .sched_store_snoop_valid(sched_store_snoop_valid),
    .sched_store_lookup_valid(sched_store_lookup_valid),
    .sched_store_lookup(sched_store_lookup),
    .store_sched_lookup_res_valid(store_sched_lookup_res_valid),
    .store_sched_lookup_res(store_sched_lookup_res),
    .snoop_idle(snoop_idle),
    .req_valid(req_valid),
    .req_match(req_match),
    .snoop_match(snoop_match),
    .action_fire(action_fire),
    .lte_lookup(lte_lookup),
    .lte_ready(lte_ready),
    .eligible(eligible),
    .commit(commit),
    .commit_lte(commit_lte),
    .merge_valid(merge_valid),
    .merge_room(merge_room),
    .merge_lookup_sent(sched_store_lookup_valid && (sched_store_lookup.kind == LK_MERGE)),
    .rsp_count(rsp_count)
);
