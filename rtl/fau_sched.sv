module fau_sched
  import fau_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // dispatch from ingress
    input  logic      ingress_sched_disp_valid,
    input  fau_disp_t ingress_sched_disp,
    output logic      sched_ingress_disp_ready,

    // request buffer read and free
    output logic               sched_ingress_rd_valid,
    output logic [ENTRY_W-1:0] sched_ingress_rd_entry,
    output logic               sched_ingress_free_valid,
    output logic [ENTRY_W-1:0] sched_ingress_free_entry,
    output logic               sched_ingress_merge_free_valid,
    output logic [ENTRY_W-1:0] sched_ingress_merge_free_entry,

    // store
    output logic                            sched_store_lookup_valid,
    output fau_lookup_t                     sched_store_lookup,
    input  logic                            store_sched_lookup_res_valid,
    input  fau_lookup_res_t                 store_sched_lookup_res,
    output logic                            sched_store_unpin_valid,
    output fau_loc_t                        sched_store_unpin,
    output logic                            sched_store_snoop_valid,
    output fau_lte_loc_t                    sched_store_snoop,
    input  logic                            store_sched_snoop_done,
    output logic                            sched_store_release_valid,
    output fau_lte_loc_t                    sched_store_release,
    input  logic                            store_sched_release_done_valid,
    input  logic            [    LTE_W-1:0] store_sched_release_done_lte,
    output logic                            sched_store_fold_valid,
    output fau_loc_t                        sched_store_fold,
    input  logic                            store_sched_fold_done,
    input  logic                            store_sched_filled_valid,
    input  logic            [    LTE_W-1:0] store_sched_filled_lte,
    input  logic            [NUM_BANKS-1:0] store_sched_bank_hold,

    // alu
    output logic                              sched_alu_issue_valid,
    output fau_issue_t                        sched_alu_issue,
    input  logic                              alu_sched_stall,
    input  fau_alu_occ_t [ALU_OCC_STAGES-1:0] alu_occ,
    input  logic                              alu_sched_slot_ret,
    input  logic                              alu_sched_done_valid,
    input  logic         [      REGION_W-1:0] alu_sched_done_region,

    // egress
    input  logic     egress_sched_slot_ret,
    output logic     sched_egress_rsp_valid,
    output fau_rsp_t sched_egress_rsp,
    input  logic     egress_sched_rsp_ready,

    // agent
    output logic                      sched_agent_readown_valid,
    output fau_readown_t              sched_agent_readown,
    input  logic                      agent_sched_readown_ready,
    output logic                      sched_agent_compack_valid,
    output fau_compack_t              sched_agent_compack,
    input  logic                      agent_sched_compack_ready,
    input  logic                      agent_sched_ack_done_valid,
    input  logic         [ LTE_W-1:0] agent_sched_ack_done_lte,
    input  logic                      agent_sched_snoop_valid,
    input  logic         [LINE_W-1:0] agent_sched_snoop_line,
    output logic                      sched_agent_snoop_ready,
    output logic                      sched_agent_snoop_res_valid,
    output fau_snp_res_e              sched_agent_snoop_res,

    // synchronization unit
    input logic sync_sched_throttle,

    // registers
    output logic [NUM_REGIONS-1:0] sched_regs_region_busy
);

  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = ENTRY_W + 1;

  // cam stage
  logic                                        disp_take;
  logic                                        req_valid;
  fau_disp_t                                   req;
  logic      [    NUM_LTE-1:0]                 req_match;
  logic      [     LINE_W-1:0]                 snoop_line;
  logic      [    NUM_LTE-1:0]                 snoop_match;
  logic                                        snoop_idle;
  logic                                        action_fire;
  logic                                        alloc_valid;
  logic      [      LTE_W-1:0]                 alloc_lte;
  logic      [     LINE_W-1:0]                 alloc_line;
  logic      [    NUM_LTE-1:0]                 lte_valid;
  logic      [    NUM_LTE-1:0][    LINE_W-1:0] lte_line;

  // snoop sequencer
  logic                                        snoop_lookup_valid;
  logic      [      LTE_W-1:0]                 snoop_lookup_lte;
  logic                                        snoop_alloc;
  logic                                        snoop_stop_valid;
  logic      [      LTE_W-1:0]                 snoop_stop_lte;
  logic      [      WAY_W-1:0]                 snoop_stop_way;
  logic                                        snoop_end_valid;
  logic                                        snoop_end_hit;
  logic      [      LTE_W-1:0]                 snoop_end_lte;
  logic      [    NUM_LTE-1:0]                 snoop_pin;
  logic      [  NUM_BANKS-1:0]                 snoop_bank_hold;
  logic      [  NUM_BANKS-1:0]                 bank_hold;
  logic      [    NUM_LTE-1:0]                 lte_lookup;
  logic      [    NUM_LTE-1:0]                 lte_ready;
  logic      [    NUM_LTE-1:0]                 lte_closing;

  // issue
  logic      [    NUM_LTE-1:0]                 eligible;
  logic      [    NUM_LTE-1:0]                 newfill;
  logic      [    NUM_LTE-1:0][   ENTRY_W-1:0] head_entry;
  logic      [    NUM_LTE-1:0][           1:0] head_wordpair;
  logic      [    NUM_LTE-1:0][  REGION_W-1:0] head_region;
  fau_loc_t  [    NUM_LTE-1:0]                 lte_loc;
  logic                                        commit;
  logic      [      LTE_W-1:0]                 commit_lte;

  // merge completions
  logic                                        merge_valid;
  logic      [    ENTRY_W-1:0]                 merge_entry;
  logic      [   REGION_W-1:0]                 merge_region;
  logic      [      RID_W-1:0]                 merge_rid;
  logic      [      TAG_W-1:0]                 merge_tag;
  logic                                        merge_room;
  logic      [            1:0]                 merge_flight;
  logic      [  RSP_CNT_W-1:0]                 rsp_count;
  logic      [RID_W+TAG_W-1:0]                 rsp_pop_data;

  logic      [NUM_REGIONS-1:0]                 region_active;
  logic      [NUM_REGIONS-1:0][INFLIGHT_W-1:0] region_count_q;

  fau_sched_cam u_cam (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ingress_sched_disp_valid(ingress_sched_disp_valid),
      .ingress_sched_disp      (ingress_sched_disp),
      .sched_ingress_disp_ready(sched_ingress_disp_ready),
      .agent_sched_snoop_valid (agent_sched_snoop_valid),
      .agent_sched_snoop_line  (agent_sched_snoop_line),
      .sched_agent_snoop_ready (sched_agent_snoop_ready),
      .snoop_idle              (snoop_idle),
      .lte_valid               (lte_valid),
      .lte_line                (lte_line),
      .alloc_valid             (alloc_valid),
      .alloc_lte               (alloc_lte),
      .alloc_line              (alloc_line),
      .action_fire             (action_fire),
      .disp_take               (disp_take),
      .req_valid               (req_valid),
      .req                     (req),
      .req_match               (req_match),
      .snoop_line              (snoop_line),
      .snoop_match             (snoop_match)
  );

  assign bank_hold = store_sched_bank_hold | snoop_bank_hold;

  fau_sched_snoop u_snoop (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .agent_sched_snoop_valid     (agent_sched_snoop_valid),
      .snoop_idle                  (snoop_idle),
      .snoop_line                  (snoop_line),
      .snoop_match                 (snoop_match),
      .lte_lookup                  (lte_lookup),
      .lte_ready                   (lte_ready),
      .lte_closing                 (lte_closing),
      .snoop_lookup_valid          (snoop_lookup_valid),
      .snoop_lookup_lte            (snoop_lookup_lte),
      .snoop_alloc                 (snoop_alloc),
      .snoop_stop_valid            (snoop_stop_valid),
      .snoop_stop_lte              (snoop_stop_lte),
      .snoop_stop_way              (snoop_stop_way),
      .snoop_end_valid             (snoop_end_valid),
      .snoop_end_hit               (snoop_end_hit),
      .snoop_end_lte               (snoop_end_lte),
      .snoop_pin                   (snoop_pin),
      .snoop_bank_hold             (snoop_bank_hold),
      .store_sched_lookup_res_valid(store_sched_lookup_res_valid),
      .store_sched_lookup_res      (store_sched_lookup_res),
      .i_valid                     (sched_alu_issue_valid),
      .i_issue                     (sched_alu_issue),
      .alu_occ                     (alu_occ),
      .sched_store_snoop_valid     (sched_store_snoop_valid),
      .sched_store_snoop           (sched_store_snoop),
      .store_sched_snoop_done      (store_sched_snoop_done),
      .sched_agent_snoop_res_valid (sched_agent_snoop_res_valid),
      .sched_agent_snoop_res       (sched_agent_snoop_res)
  );

  fau_sched_table u_table (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .disp_take                     (disp_take),
      .ingress_sched_disp            (ingress_sched_disp),
      .req_valid                     (req_valid),
      .req                           (req),
      .req_match                     (req_match),
      .action_fire                   (action_fire),
      .alloc_valid                   (alloc_valid),
      .alloc_lte                     (alloc_lte),
      .alloc_line                    (alloc_line),
      .lte_valid                     (lte_valid),
      .lte_line                      (lte_line),
      .snoop_line                    (snoop_line),
      .snoop_lookup_valid            (snoop_lookup_valid),
      .snoop_lookup_lte              (snoop_lookup_lte),
      .snoop_alloc                   (snoop_alloc),
      .snoop_stop_valid              (snoop_stop_valid),
      .snoop_stop_lte                (snoop_stop_lte),
      .snoop_stop_way                (snoop_stop_way),
      .snoop_end_valid               (snoop_end_valid),
      .snoop_end_hit                 (snoop_end_hit),
      .snoop_end_lte                 (snoop_end_lte),
      .snoop_pin                     (snoop_pin),
      .lte_lookup                    (lte_lookup),
      .lte_ready                     (lte_ready),
      .lte_closing                   (lte_closing),
      .commit                        (commit),
      .commit_lte                    (commit_lte),
      .i_valid                       (sched_alu_issue_valid),
      .i_issue                       (sched_alu_issue),
      .alu_occ                       (alu_occ),
      .snoop_bank_hold               (snoop_bank_hold),
      .eligible                      (eligible),
      .newfill                       (newfill),
      .head_entry                    (head_entry),
      .head_wordpair                 (head_wordpair),
      .head_region                   (head_region),
      .lte_loc                       (lte_loc),
      .sched_store_lookup_valid      (sched_store_lookup_valid),
      .sched_store_lookup            (sched_store_lookup),
      .store_sched_lookup_res_valid  (store_sched_lookup_res_valid),
      .store_sched_lookup_res        (store_sched_lookup_res),
      .sched_store_unpin_valid       (sched_store_unpin_valid),
      .sched_store_unpin             (sched_store_unpin),
      .sched_store_release_valid     (sched_store_release_valid),
      .sched_store_release           (sched_store_release),
      .store_sched_release_done_valid(store_sched_release_done_valid),
      .store_sched_release_done_lte  (store_sched_release_done_lte),
      .sched_store_fold_valid        (sched_store_fold_valid),
      .sched_store_fold              (sched_store_fold),
      .store_sched_fold_done         (store_sched_fold_done),
      .store_sched_filled_valid      (store_sched_filled_valid),
      .store_sched_filled_lte        (store_sched_filled_lte),
      .sched_agent_readown_valid     (sched_agent_readown_valid),
      .sched_agent_readown           (sched_agent_readown),
      .agent_sched_readown_ready     (agent_sched_readown_ready),
      .sched_agent_compack_valid     (sched_agent_compack_valid),
      .sched_agent_compack           (sched_agent_compack),
      .agent_sched_compack_ready     (agent_sched_compack_ready),
      .agent_sched_ack_done_valid    (agent_sched_ack_done_valid),
      .agent_sched_ack_done_lte      (agent_sched_ack_done_lte),
      .merge_valid                   (merge_valid),
      .merge_entry                   (merge_entry),
      .merge_region                  (merge_region),
      .merge_rid                     (merge_rid),
      .merge_tag                     (merge_tag),
      .merge_room                    (merge_room),
      .merge_flight                  (merge_flight),
      .region_active                 (region_active)
  );

  fau_sched_issue u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .eligible                (eligible),
      .newfill                 (newfill),
      .head_entry              (head_entry),
      .head_wordpair           (head_wordpair),
      .head_region             (head_region),
      .lte_loc                 (lte_loc),
      .commit                  (commit),
      .commit_lte              (commit_lte),
      .store_sched_bank_hold   (bank_hold),
      .alu_sched_stall         (alu_sched_stall),
      .alu_sched_slot_ret      (alu_sched_slot_ret),
      .egress_sched_slot_ret   (egress_sched_slot_ret),
      .sync_sched_throttle     (sync_sched_throttle),
      .sched_alu_issue_valid   (sched_alu_issue_valid),
      .sched_alu_issue         (sched_alu_issue),
      .sched_ingress_rd_valid  (sched_ingress_rd_valid),
      .sched_ingress_rd_entry  (sched_ingress_rd_entry),
      .sched_ingress_free_valid(sched_ingress_free_valid),
      .sched_ingress_free_entry(sched_ingress_free_entry)
  );

  // A merge lookup is sent only while its completion is sure to find room
  // here, because lookup results cannot be held back.
  assign merge_room = (32'(rsp_count) + 32'(merge_flight)) < RSP_DEPTH;

  fau_fifo #(
      .DEPTH(RSP_DEPTH),
      .WIDTH(RID_W + TAG_W)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(merge_valid),
      // verilator lint_off PINCONNECTEMPTY
      .push_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .push_data ({merge_rid, merge_tag}),
      .pop_valid (sched_egress_rsp_valid),
      .pop_ready (egress_sched_rsp_ready),
      .pop_data  (rsp_pop_data),
      .count     (rsp_count)
  );

  assign sched_egress_rsp.rid    = rsp_pop_data[RID_W+TAG_W-1:TAG_W];
  assign sched_egress_rsp.tag    = rsp_pop_data[TAG_W-1:0];
  assign sched_egress_rsp.status = ST_OK;
  assign sched_egress_rsp.data   = '0;

  assign sched_ingress_merge_free_valid = merge_valid;
  assign sched_ingress_merge_free_entry = merge_entry;

  // requests per region from dispatch to the alu write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_count_q <= '0;
    end else begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        region_count_q[r] <= region_count_q[r]
            + INFLIGHT_W'(disp_take && (ingress_sched_disp.region == REGION_W'(r)))
            - INFLIGHT_W'(alu_sched_done_valid && (alu_sched_done_region == REGION_W'(r)))
            - INFLIGHT_W'(merge_valid && (merge_region == REGION_W'(r)));
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      sched_regs_region_busy[r] = (region_count_q[r] != '0) || region_active[r];
    end
  end

endmodule
