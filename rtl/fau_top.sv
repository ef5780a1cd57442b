module fau_top
  import fau_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // fabric request channel
    input  logic          fab_fau_req_valid,
    input  fau_req_flit_t fab_fau_req_flit,
    output logic          fau_fab_req_credit,

    // fabric response channel
    output logic     fau_fab_rsp_valid,
    output fau_rsp_t fau_fab_rsp,
    input  logic     fab_fau_rsp_credit,

    // home request channel, ReadOwn
    output logic          fau_home_req_valid,
    output fau_home_req_t fau_home_req,
    input  logic          home_fau_req_ready,

    // home acknowledge channel, CompAck
    output logic              fau_home_ack_valid,
    output logic [LINE_W-1:0] fau_home_ack_line,
    input  logic              home_fau_ack_ready,

    // home fill channel
    input  logic      home_fau_fill_valid,
    input  fau_fill_t home_fau_fill,
    output logic      fau_home_fill_ready,

    // write-back channel
    output logic    fau_home_wb_valid,
    output fau_wb_t fau_home_wb,
    input  logic    home_fau_wb_ready,

    // snoop channel
    input  logic     home_fau_snp_valid,
    input  fau_snp_t home_fau_snp,
    output logic     fau_home_snp_ready,

    // snoop response channel
    output logic        fau_home_snprsp_valid,
    output fau_snprsp_t fau_home_snprsp,
    input  logic        home_fau_snprsp_ready,

    // configuration
    input  logic        apb_fau_psel,
    input  logic        apb_fau_penable,
    input  logic        apb_fau_pwrite,
    input  logic [11:0] apb_fau_paddr,
    input  logic [31:0] apb_fau_pwdata,
    input  logic [ 3:0] apb_fau_pstrb,
    input  logic [ 2:0] apb_fau_pprot,
    output logic [31:0] fau_apb_prdata,
    output logic        fau_apb_pready,
    output logic        fau_apb_pslverr,

    output logic fau_soc_irq,
    output logic fau_ready
);

  logic                                 rst_sync_n;

  // ingress
  logic                                 ingress_sched_disp_valid;
  fau_disp_t                            ingress_sched_disp;
  logic                                 sched_ingress_disp_ready;
  logic                                 ingress_sync_bar_valid;
  fau_bar_req_t                         ingress_sync_bar;
  logic                                 sync_ingress_bar_ready;
  logic                                 ingress_egress_rsp_valid;
  fau_rsp_t                             ingress_egress_rsp;
  logic                                 egress_ingress_rsp_ready;
  logic                                 ingress_regs_log_valid;
  fau_log_t                             ingress_regs_log;
  fau_req_flit_t                        ingress_alu_rd_flit;
  logic            [   NUM_REGIONS-1:0] ingress_regs_region_busy;
  logic                                 ingress_regs_unchecked;

  // scheduler
  logic                                 sched_ingress_rd_valid;
  logic            [       ENTRY_W-1:0] sched_ingress_rd_entry;
  logic                                 sched_ingress_free_valid;
  logic            [       ENTRY_W-1:0] sched_ingress_free_entry;
  logic                                 sched_ingress_merge_free_valid;
  logic            [       ENTRY_W-1:0] sched_ingress_merge_free_entry;
  logic                                 sched_store_lookup_valid;
  fau_lookup_t                          sched_store_lookup;
  logic                                 sched_store_unpin_valid;
  fau_loc_t                             sched_store_unpin;
  logic                                 sched_store_snoop_valid;
  fau_lte_loc_t                         sched_store_snoop;
  logic                                 sched_store_release_valid;
  fau_lte_loc_t                         sched_store_release;
  logic                                 sched_store_fold_valid;
  fau_loc_t                             sched_store_fold;
  logic                                 sched_alu_issue_valid;
  fau_issue_t                           sched_alu_issue;
  logic                                 sched_egress_rsp_valid;
  fau_rsp_t                             sched_egress_rsp;
  logic                                 sched_agent_readown_valid;
  fau_readown_t                         sched_agent_readown;
  logic                                 sched_agent_compack_valid;
  fau_compack_t                         sched_agent_compack;
  logic                                 sched_agent_snoop_ready;
  logic                                 sched_agent_snoop_res_valid;
  fau_snp_res_e                         sched_agent_snoop_res;
  logic            [   NUM_REGIONS-1:0] sched_regs_region_busy;

  // store
  logic                                 store_sched_lookup_res_valid;
  fau_lookup_res_t                      store_sched_lookup_res;
  logic                                 store_sched_snoop_done;
  logic                                 store_sched_release_done_valid;
  logic            [         LTE_W-1:0] store_sched_release_done_lte;
  logic                                 store_sched_fold_done;
  logic                                 store_sched_filled_valid;
  logic            [         LTE_W-1:0] store_sched_filled_lte;
  logic            [     NUM_BANKS-1:0] store_sched_bank_hold;
  logic                                 store_alu_rd_gnt;
  logic            [     NUM_BANKS-1:0] store_alu_rd_block;
  logic            [         ROW_W-1:0] store_alu_rd_data;
  logic                                 store_alu_watched;
  logic                                 store_agent_fill_ready;
  logic                                 store_agent_wb_valid;
  fau_wb_t                              store_agent_wb;
  logic                                 store_agent_snp_valid;
  fau_line_beat_t                       store_agent_snp;
  logic                                 store_sync_loss_valid;
  fau_loc_t                             store_sync_loss;

  // alu
  logic                                 alu_sched_stall;
  fau_alu_occ_t    [ALU_OCC_STAGES-1:0] alu_occ;
  logic                                 alu_store_rd_valid;
  fau_bank_addr_t                       alu_store_rd_addr;
  logic                                 alu_store_wr_valid;
  fau_bank_wr_t                         alu_store_wr;
  logic                                 alu_store_watch_valid;
  fau_loc_t                             alu_store_watch;
  fau_loc_t                             alu_store_watchq_loc;
  logic                                 alu_egress_rsp_valid;
  fau_rsp_t                             alu_egress_rsp;
  logic                                 alu_sched_slot_ret;
  logic                                 alu_sched_done_valid;
  logic            [      REGION_W-1:0] alu_sched_done_region;
  logic                                 alu_sync_evt_valid;
  fau_sync_evt_t                        alu_sync_evt;

  // agent
  logic                                 agent_sched_readown_ready;
  logic                                 agent_sched_compack_ready;
  logic                                 agent_sched_ack_done_valid;
  logic            [         LTE_W-1:0] agent_sched_ack_done_lte;
  logic                                 agent_sched_snoop_valid;
  logic            [        LINE_W-1:0] agent_sched_snoop_line;
  logic                                 agent_store_fill_valid;
  fau_fill_beat_t                       agent_store_fill;
  logic                                 agent_store_wb_ready;
  logic                                 agent_store_snp_ready;
  logic                                 agent_regs_log_valid;
  fau_log_t                             agent_regs_log;

  // egress
  logic                                 egress_sched_slot_ret;
  logic                                 egress_sched_rsp_ready;
  logic                                 egress_sync_rsp_ready;

  // synchronization unit
  logic                                 sync_sched_throttle;
  logic                                 sync_egress_rsp_valid;
  fau_rsp_t                             sync_egress_rsp;
  logic                                 sync_store_unwatch_valid;
  fau_loc_t                             sync_store_unwatch;
  logic                                 sync_store_loss_ready;
  logic                                 sync_regs_log_valid;
  fau_log_t                             sync_regs_log;

  // registers
  fau_region_t     [   NUM_REGIONS-1:0] regs_ingress_region;
  logic                                 regs_ingress_hold;
  logic                                 regs_sync_bar_reset_valid;
  logic            [         BAR_W-1:0] regs_sync_bar_reset_id;

  fau_ready_ctrl u_ready_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .fau_ready (fau_ready)
  );

  fau_ingress u_ingress (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .ready                         (fau_ready),
      .fab_fau_req_valid             (fab_fau_req_valid),
      .fab_fau_req_flit              (fab_fau_req_flit),
      .fau_fab_req_credit            (fau_fab_req_credit),
      .regs_ingress_region           (regs_ingress_region),
      .regs_ingress_hold             (regs_ingress_hold),
      .ingress_regs_region_busy      (ingress_regs_region_busy),
      .ingress_regs_unchecked        (ingress_regs_unchecked),
      .ingress_sched_disp_valid      (ingress_sched_disp_valid),
      .ingress_sched_disp            (ingress_sched_disp),
      .sched_ingress_disp_ready      (sched_ingress_disp_ready),
      .ingress_sync_bar_valid        (ingress_sync_bar_valid),
      .ingress_sync_bar              (ingress_sync_bar),
      .sync_ingress_bar_ready        (sync_ingress_bar_ready),
      .ingress_egress_rsp_valid      (ingress_egress_rsp_valid),
      .ingress_egress_rsp            (ingress_egress_rsp),
      .egress_ingress_rsp_ready      (egress_ingress_rsp_ready),
      .ingress_regs_log_valid        (ingress_regs_log_valid),
      .ingress_regs_log              (ingress_regs_log),
      .sched_ingress_rd_valid        (sched_ingress_rd_valid),
      .sched_ingress_rd_entry        (sched_ingress_rd_entry),
      .ingress_alu_rd_flit           (ingress_alu_rd_flit),
      .sched_ingress_free_valid      (sched_ingress_free_valid),
      .sched_ingress_free_entry      (sched_ingress_free_entry),
      .sched_ingress_merge_free_valid(sched_ingress_merge_free_valid),
      .sched_ingress_merge_free_entry(sched_ingress_merge_free_entry)
  );

  fau_sched u_sched (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .ingress_sched_disp_valid      (ingress_sched_disp_valid),
      .ingress_sched_disp            (ingress_sched_disp),
      .sched_ingress_disp_ready      (sched_ingress_disp_ready),
      .sched_ingress_rd_valid        (sched_ingress_rd_valid),
      .sched_ingress_rd_entry        (sched_ingress_rd_entry),
      .sched_ingress_free_valid      (sched_ingress_free_valid),
      .sched_ingress_free_entry      (sched_ingress_free_entry),
      .sched_ingress_merge_free_valid(sched_ingress_merge_free_valid),
      .sched_ingress_merge_free_entry(sched_ingress_merge_free_entry),
      .sched_store_lookup_valid      (sched_store_lookup_valid),
      .sched_store_lookup            (sched_store_lookup),
      .store_sched_lookup_res_valid  (store_sched_lookup_res_valid),
      .store_sched_lookup_res        (store_sched_lookup_res),
      .sched_store_unpin_valid       (sched_store_unpin_valid),
      .sched_store_unpin             (sched_store_unpin),
      .sched_store_snoop_valid       (sched_store_snoop_valid),
      .sched_store_snoop             (sched_store_snoop),
      .store_sched_snoop_done        (store_sched_snoop_done),
      .sched_store_release_valid     (sched_store_release_valid),
      .sched_store_release           (sched_store_release),
      .store_sched_release_done_valid(store_sched_release_done_valid),
      .store_sched_release_done_lte  (store_sched_release_done_lte),
      .sched_store_fold_valid        (sched_store_fold_valid),
      .sched_store_fold              (sched_store_fold),
      .store_sched_fold_done         (store_sched_fold_done),
      .store_sched_filled_valid      (store_sched_filled_valid),
      .store_sched_filled_lte        (store_sched_filled_lte),
      .store_sched_bank_hold         (store_sched_bank_hold),
      .sched_alu_issue_valid         (sched_alu_issue_valid),
      .sched_alu_issue               (sched_alu_issue),
      .alu_sched_stall               (alu_sched_stall),
      .alu_occ                       (alu_occ),
      .alu_sched_slot_ret            (alu_sched_slot_ret),
      .alu_sched_done_valid          (alu_sched_done_valid),
      .alu_sched_done_region         (alu_sched_done_region),
      .egress_sched_slot_ret         (egress_sched_slot_ret),
      .sched_egress_rsp_valid        (sched_egress_rsp_valid),
      .sched_egress_rsp              (sched_egress_rsp),
      .egress_sched_rsp_ready        (egress_sched_rsp_ready),
      .sched_agent_readown_valid     (sched_agent_readown_valid),
      .sched_agent_readown           (sched_agent_readown),
      .agent_sched_readown_ready     (agent_sched_readown_ready),
      .sched_agent_compack_valid     (sched_agent_compack_valid),
      .sched_agent_compack           (sched_agent_compack),
      .agent_sched_compack_ready     (agent_sched_compack_ready),
      .agent_sched_ack_done_valid    (agent_sched_ack_done_valid),
      .agent_sched_ack_done_lte      (agent_sched_ack_done_lte),
      .agent_sched_snoop_valid       (agent_sched_snoop_valid),
      .agent_sched_snoop_line        (agent_sched_snoop_line),
      .sched_agent_snoop_ready       (sched_agent_snoop_ready),
      .sched_agent_snoop_res_valid   (sched_agent_snoop_res_valid),
      .sched_agent_snoop_res         (sched_agent_snoop_res),
      .sync_sched_throttle           (sync_sched_throttle),
      .sched_regs_region_busy        (sched_regs_region_busy)
  );

  fau_store u_store (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .sched_store_lookup_valid      (sched_store_lookup_valid),
      .sched_store_lookup            (sched_store_lookup),
      .store_sched_lookup_res_valid  (store_sched_lookup_res_valid),
      .store_sched_lookup_res        (store_sched_lookup_res),
      .sched_store_unpin_valid       (sched_store_unpin_valid),
      .sched_store_unpin             (sched_store_unpin),
      .sched_store_snoop_valid       (sched_store_snoop_valid),
      .sched_store_snoop             (sched_store_snoop),
      .store_sched_snoop_done        (store_sched_snoop_done),
      .sched_store_release_valid     (sched_store_release_valid),
      .sched_store_release           (sched_store_release),
      .store_sched_release_done_valid(store_sched_release_done_valid),
      .store_sched_release_done_lte  (store_sched_release_done_lte),
      .sched_store_fold_valid        (sched_store_fold_valid),
      .sched_store_fold              (sched_store_fold),
      .store_sched_fold_done         (store_sched_fold_done),
      .store_sched_filled_valid      (store_sched_filled_valid),
      .store_sched_filled_lte        (store_sched_filled_lte),
      .store_sched_bank_hold         (store_sched_bank_hold),
      .alu_occ                       (alu_occ),
      .alu_store_rd_valid            (alu_store_rd_valid),
      .alu_store_rd_addr             (alu_store_rd_addr),
      .store_alu_rd_gnt              (store_alu_rd_gnt),
      .store_alu_rd_block            (store_alu_rd_block),
      .store_alu_rd_data             (store_alu_rd_data),
      .alu_store_wr_valid            (alu_store_wr_valid),
      .alu_store_wr                  (alu_store_wr),
      .alu_store_watch_valid         (alu_store_watch_valid),
      .alu_store_watch               (alu_store_watch),
      .alu_store_watchq_loc          (alu_store_watchq_loc),
      .store_alu_watched             (store_alu_watched),
      .agent_store_fill_valid        (agent_store_fill_valid),
      .agent_store_fill              (agent_store_fill),
      .store_agent_fill_ready        (store_agent_fill_ready),
      .store_agent_wb_valid          (store_agent_wb_valid),
      .store_agent_wb                (store_agent_wb),
      .agent_store_wb_ready          (agent_store_wb_ready),
      .store_agent_snp_valid         (store_agent_snp_valid),
      .store_agent_snp               (store_agent_snp),
      .agent_store_snp_ready         (agent_store_snp_ready),
      .store_sync_loss_valid         (store_sync_loss_valid),
      .store_sync_loss               (store_sync_loss),
      .sync_store_loss_ready         (sync_store_loss_ready),
      .sync_store_unwatch_valid      (sync_store_unwatch_valid),
      .sync_store_unwatch            (sync_store_unwatch)
  );

  fau_alu u_alu (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .sched_alu_issue_valid(sched_alu_issue_valid),
      .sched_alu_issue      (sched_alu_issue),
      .alu_sched_stall      (alu_sched_stall),
      .ingress_alu_rd_flit  (ingress_alu_rd_flit),
      .alu_occ              (alu_occ),
      .alu_store_rd_valid   (alu_store_rd_valid),
      .alu_store_rd_addr    (alu_store_rd_addr),
      .store_alu_rd_gnt     (store_alu_rd_gnt),
      .store_alu_rd_block   (store_alu_rd_block),
      .store_alu_rd_data    (store_alu_rd_data),
      .alu_store_wr_valid   (alu_store_wr_valid),
      .alu_store_wr         (alu_store_wr),
      .alu_store_watch_valid(alu_store_watch_valid),
      .alu_store_watch      (alu_store_watch),
      .alu_store_watchq_loc (alu_store_watchq_loc),
      .store_alu_watched    (store_alu_watched),
      .alu_egress_rsp_valid (alu_egress_rsp_valid),
      .alu_egress_rsp       (alu_egress_rsp),
      .alu_sched_slot_ret   (alu_sched_slot_ret),
      .alu_sched_done_valid (alu_sched_done_valid),
      .alu_sched_done_region(alu_sched_done_region),
      .alu_sync_evt_valid   (alu_sync_evt_valid),
      .alu_sync_evt         (alu_sync_evt)
  );

  fau_agent u_agent (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .ready                      (fau_ready),
      .fau_home_req_valid         (fau_home_req_valid),
      .fau_home_req               (fau_home_req),
      .home_fau_req_ready         (home_fau_req_ready),
      .fau_home_ack_valid         (fau_home_ack_valid),
      .fau_home_ack_line          (fau_home_ack_line),
      .home_fau_ack_ready         (home_fau_ack_ready),
      .home_fau_fill_valid        (home_fau_fill_valid),
      .home_fau_fill              (home_fau_fill),
      .fau_home_fill_ready        (fau_home_fill_ready),
      .fau_home_wb_valid          (fau_home_wb_valid),
      .fau_home_wb                (fau_home_wb),
      .home_fau_wb_ready          (home_fau_wb_ready),
      .home_fau_snp_valid         (home_fau_snp_valid),
      .home_fau_snp               (home_fau_snp),
      .fau_home_snp_ready         (fau_home_snp_ready),
      .fau_home_snprsp_valid      (fau_home_snprsp_valid),
      .fau_home_snprsp            (fau_home_snprsp),
      .home_fau_snprsp_ready      (home_fau_snprsp_ready),
      .sched_agent_readown_valid  (sched_agent_readown_valid),
      .sched_agent_readown        (sched_agent_readown),
      .agent_sched_readown_ready  (agent_sched_readown_ready),
      .sched_agent_compack_valid  (sched_agent_compack_valid),
      .sched_agent_compack        (sched_agent_compack),
      .agent_sched_compack_ready  (agent_sched_compack_ready),
      .agent_sched_ack_done_valid (agent_sched_ack_done_valid),
      .agent_sched_ack_done_lte   (agent_sched_ack_done_lte),
      .agent_sched_snoop_valid    (agent_sched_snoop_valid),
      .agent_sched_snoop_line     (agent_sched_snoop_line),
      .sched_agent_snoop_ready    (sched_agent_snoop_ready),
      .sched_agent_snoop_res_valid(sched_agent_snoop_res_valid),
      .sched_agent_snoop_res      (sched_agent_snoop_res),
      .agent_store_fill_valid     (agent_store_fill_valid),
      .agent_store_fill           (agent_store_fill),
      .store_agent_fill_ready     (store_agent_fill_ready),
      .store_agent_wb_valid       (store_agent_wb_valid),
      .store_agent_wb             (store_agent_wb),
      .agent_store_wb_ready       (agent_store_wb_ready),
      .store_agent_snp_valid      (store_agent_snp_valid),
      .store_agent_snp            (store_agent_snp),
      .agent_store_snp_ready      (agent_store_snp_ready),
      .agent_regs_log_valid       (agent_regs_log_valid),
      .agent_regs_log             (agent_regs_log)
  );

  fau_sync u_sync (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .ingress_sync_bar_valid   (ingress_sync_bar_valid),
      .ingress_sync_bar         (ingress_sync_bar),
      .sync_ingress_bar_ready   (sync_ingress_bar_ready),
      .alu_sync_evt_valid       (alu_sync_evt_valid),
      .alu_sync_evt             (alu_sync_evt),
      .store_sync_loss_valid    (store_sync_loss_valid),
      .store_sync_loss          (store_sync_loss),
      .sync_store_loss_ready    (sync_store_loss_ready),
      .regs_sync_bar_reset_valid(regs_sync_bar_reset_valid),
      .regs_sync_bar_reset_id   (regs_sync_bar_reset_id),
      .sync_sched_throttle      (sync_sched_throttle),
      .sync_egress_rsp_valid    (sync_egress_rsp_valid),
      .sync_egress_rsp          (sync_egress_rsp),
      .egress_sync_rsp_ready    (egress_sync_rsp_ready),
      .sync_store_unwatch_valid (sync_store_unwatch_valid),
      .sync_store_unwatch       (sync_store_unwatch),
      .sync_regs_log_valid      (sync_regs_log_valid),
      .sync_regs_log            (sync_regs_log)
  );

  fau_egress u_egress (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .ready                   (fau_ready),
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

  fau_regs u_regs (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .ready                    (fau_ready),
      .apb_fau_psel             (apb_fau_psel),
      .apb_fau_penable          (apb_fau_penable),
      .apb_fau_pwrite           (apb_fau_pwrite),
      .apb_fau_paddr            (apb_fau_paddr),
      .apb_fau_pwdata           (apb_fau_pwdata),
      .apb_fau_pstrb            (apb_fau_pstrb),
      .apb_fau_pprot            (apb_fau_pprot),
      .fau_apb_prdata           (fau_apb_prdata),
      .fau_apb_pready           (fau_apb_pready),
      .fau_apb_pslverr          (fau_apb_pslverr),
      .regs_ingress_region      (regs_ingress_region),
      .regs_ingress_hold        (regs_ingress_hold),
      .ingress_regs_region_busy (ingress_regs_region_busy),
      .ingress_regs_unchecked   (ingress_regs_unchecked),
      .sched_regs_region_busy   (sched_regs_region_busy),
      .ingress_regs_log_valid   (ingress_regs_log_valid),
      .ingress_regs_log         (ingress_regs_log),
      .agent_regs_log_valid     (agent_regs_log_valid),
      .agent_regs_log           (agent_regs_log),
      .sync_regs_log_valid      (sync_regs_log_valid),
      .sync_regs_log            (sync_regs_log),
      .regs_sync_bar_reset_valid(regs_sync_bar_reset_valid),
      .regs_sync_bar_reset_id   (regs_sync_bar_reset_id),
      .fau_soc_irq              (fau_soc_irq)
  );

endmodule
