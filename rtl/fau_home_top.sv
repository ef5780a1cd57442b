module fau_home_top
  import fau_home_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // request channel
    input  logic      agent_home_req_valid,
    input  home_req_t agent_home_req,
    output logic      home_agent_req_ready,

    // fill channel, one ready per agent queue of the fabric
    output logic                         home_agent_fill_valid,
    output home_fill_t                   home_agent_fill,
    input  logic       [HOME_AGENTS-1:0] agent_home_fill_ready,

    // CompAck channel
    input  logic      agent_home_ack_valid,
    input  home_ack_t agent_home_ack,
    output logic      home_agent_ack_ready,

    // write-back channel
    input  logic     agent_home_wb_valid,
    input  home_wb_t agent_home_wb,
    output logic     home_agent_wb_ready,

    // snoop channel, one ready per agent queue of the fabric
    output logic                        home_agent_snp_valid,
    output home_snp_t                   home_agent_snp,
    input  logic      [HOME_AGENTS-1:0] agent_home_snp_ready,

    // snoop response channel
    input  logic         agent_home_snprsp_valid,
    input  home_snprsp_t agent_home_snprsp,
    output logic         home_agent_snprsp_ready,

    // agent out of reset, one level per agent
    input logic [HOME_AGENTS-1:0] agent_home_ready,

    // memory read
    output logic            home_mem_rd_valid,
    output home_mem_rd_t    home_mem_rd,
    input  logic            mem_home_rd_ready,
    input  logic            mem_home_rdata_valid,
    input  home_mem_rdata_t mem_home_rdata,
    output logic            home_mem_rdata_ready,

    // memory write
    output logic           home_mem_wr_valid,
    output home_mem_wr_t   home_mem_wr,
    input  logic           mem_home_wr_ready,
    input  logic           mem_home_wrsp_valid,
    input  home_mem_wrsp_t mem_home_wrsp,
    output logic           home_mem_wrsp_ready,

    // configuration
    input  logic        apb_home_psel,
    input  logic        apb_home_penable,
    input  logic        apb_home_pwrite,
    input  logic [11:0] apb_home_paddr,
    input  logic [31:0] apb_home_pwdata,
    input  logic [ 3:0] apb_home_pstrb,
    input  logic [ 2:0] apb_home_pprot,
    output logic [31:0] home_apb_prdata,
    output logic        home_apb_pready,
    output logic        home_apb_pslverr,

    output logic home_soc_irq,
    output logic home_ready
);

  logic                                  rst_sync_n;

  // agent state seen by every unit
  logic                [HOME_AGENTS-1:0] ingress_agent_ready;
  logic                [HOME_AGENTS-1:0] ingress_sweep_mask;
  logic                [HOME_AGENTS-1:0] table_sf_sweep_mask;
  logic                [HOME_AGENTS-1:0] ingress_table_wb_agents;
  logic                                  sf_ingress_sweep_done_valid;
  logic                [HOME_AGENTS-1:0] sf_ingress_sweep_done_mask;
  logic                                  sf_regs_sweep_busy;
  logic                                  sf_regs_init_done;

  // ingress and table
  logic                                  ingress_table_req_valid;
  home_newreq_t                          ingress_table_req;
  logic                                  table_ingress_req_ready;
  logic                [ HOME_REQ_W-1:0] table_ingress_rb_rd_entry;
  home_rb_t                              ingress_table_rb_rd;
  logic                                  table_ingress_rb_free_valid;
  logic                [ HOME_REQ_W-1:0] table_ingress_rb_free_entry;
  logic                                  ingress_table_ack_valid;
  home_ack_t                             ingress_table_ack;
  logic                                  ingress_table_ack_gone;
  logic                [HOME_AGENTS-1:0] ingress_table_ack_agents;
  logic                                  table_ingress_ack_ready;

  // write-back intake
  logic                                  ingress_data_wb_valid;
  home_wb_t                              ingress_data_wb;
  logic                                  data_ingress_wb_ready;
  logic                [  HOME_WBUF_W:0] data_ingress_wbuf_free;
  logic                                  data_table_wb_valid;
  home_wb_hdr_t                          data_table_wb;
  logic                                  table_data_wb_ready;

  // table and snoop filter
  logic                                  table_sf_lookup_valid;
  home_sf_lookup_t                       table_sf_lookup;
  logic                                  sf_table_lookup_ready;
  logic                                  sf_table_result_valid;
  home_sf_result_t                       sf_table_result;
  logic                                  table_sf_update_valid;
  home_sf_update_t                       table_sf_update;
  logic                                  sf_table_update_ready;

  // table and snoop engine
  logic                                  table_snoop_job_valid;
  home_snoop_job_t                       table_snoop_job;
  logic                                  snoop_table_job_ready;
  logic                                  snoop_table_done_valid;
  home_snoop_done_t                      snoop_table_done;
  logic                                  snoop_data_beat_valid;
  home_fb_beat_t                         snoop_data_beat;
  logic                                  data_snoop_beat_ready;

  // table and memory interface
  logic                                  table_mem_read_valid;
  home_mem_read_cmd_t                    table_mem_read;
  logic                                  mem_table_read_ready;
  logic                                  mem_table_read_done_valid;
  logic                [ HOME_LTE_W-1:0] mem_table_read_done_lte;
  logic                                  table_mem_write_valid;
  home_mem_write_cmd_t                   table_mem_write;
  logic                                  mem_table_write_ready;

  // table and data path
  logic                                  table_data_fill_valid;
  home_fill_cmd_t                        table_data_fill;
  logic                                  data_table_fill_ready;
  logic                                  data_table_fill_done_valid;
  home_fill_done_t                       data_table_fill_done;
  logic                                  table_data_copy_valid;
  logic                [ HOME_LTE_W-1:0] table_data_copy_lte;
  logic                                  data_table_copy_ready;
  logic                                  data_table_copy_done_valid;
  home_copy_done_t                       data_table_copy_done;
  logic                                  table_data_release_valid;
  logic                [HOME_WBUF_W-1:0] table_data_release_slot;

  // memory interface and data path
  logic                                  mem_data_beat_valid;
  home_fb_beat_t                         mem_data_beat;
  logic                                  data_mem_beat_ready;
  logic                                  mem_data_wbuf_rd_valid;
  home_wbuf_rd_t                         mem_data_wbuf_rd;
  logic                                  data_mem_wbuf_rd_ready;
  logic                                  data_mem_wbuf_rdata_valid;
  logic                [HOME_BEAT_W-1:0] data_mem_wbuf_rdata;
  logic                                  mem_data_wbuf_release_valid;
  logic                [HOME_WBUF_W-1:0] mem_data_wbuf_release_slot;

  // errors and events for the register file
  logic                                  ingress_regs_err_valid;
  home_err_t                             ingress_regs_err;
  logic                                  table_regs_err_valid;
  home_err_t                             table_regs_err;
  logic                                  snoop_regs_err_valid;
  home_err_t                             snoop_regs_err;
  home_events_t                          unit_regs_events;

  fau_home_ready_ctrl u_ready_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .home_ready(home_ready)
  );

  fau_home_ingress u_ingress (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .home_ready                 (home_ready),
      .agent_home_req_valid       (agent_home_req_valid),
      .agent_home_req             (agent_home_req),
      .home_agent_req_ready       (home_agent_req_ready),
      .agent_home_ack_valid       (agent_home_ack_valid),
      .agent_home_ack             (agent_home_ack),
      .home_agent_ack_ready       (home_agent_ack_ready),
      .agent_home_wb_valid        (agent_home_wb_valid),
      .agent_home_wb              (agent_home_wb),
      .home_agent_wb_ready        (home_agent_wb_ready),
      .agent_home_ready           (agent_home_ready),
      .ingress_table_req_valid    (ingress_table_req_valid),
      .ingress_table_req          (ingress_table_req),
      .table_ingress_req_ready    (table_ingress_req_ready),
      .table_ingress_rb_rd_entry  (table_ingress_rb_rd_entry),
      .ingress_table_rb_rd        (ingress_table_rb_rd),
      .table_ingress_rb_free_valid(table_ingress_rb_free_valid),
      .table_ingress_rb_free_entry(table_ingress_rb_free_entry),
      .ingress_table_ack_valid    (ingress_table_ack_valid),
      .ingress_table_ack          (ingress_table_ack),
      .ingress_table_ack_gone     (ingress_table_ack_gone),
      .ingress_table_ack_agents   (ingress_table_ack_agents),
      .table_ingress_ack_ready    (table_ingress_ack_ready),
      .ingress_data_wb_valid      (ingress_data_wb_valid),
      .ingress_data_wb            (ingress_data_wb),
      .data_ingress_wb_ready      (data_ingress_wb_ready),
      .data_ingress_wbuf_free     (data_ingress_wbuf_free),
      .data_table_wb_valid        (data_table_wb_valid),
      .table_data_wb_ready        (table_data_wb_ready),
      .ingress_agent_ready        (ingress_agent_ready),
      .ingress_sweep_mask         (ingress_sweep_mask),
      .ingress_table_wb_agents    (ingress_table_wb_agents),
      .sf_ingress_sweep_done_valid(sf_ingress_sweep_done_valid),
      .sf_ingress_sweep_done_mask (sf_ingress_sweep_done_mask),
      .ingress_regs_err_valid     (ingress_regs_err_valid),
      .ingress_regs_err           (ingress_regs_err),
      .ingress_regs_req_event     (unit_regs_events.req)
  );

  fau_home_table u_table (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .ingress_table_req_valid    (ingress_table_req_valid),
      .ingress_table_req          (ingress_table_req),
      .table_ingress_req_ready    (table_ingress_req_ready),
      .table_ingress_rb_rd_entry  (table_ingress_rb_rd_entry),
      .ingress_table_rb_rd        (ingress_table_rb_rd),
      .table_ingress_rb_free_valid(table_ingress_rb_free_valid),
      .table_ingress_rb_free_entry(table_ingress_rb_free_entry),
      .ingress_table_ack_valid    (ingress_table_ack_valid),
      .ingress_table_ack          (ingress_table_ack),
      .ingress_table_ack_gone     (ingress_table_ack_gone),
      .ingress_table_ack_agents   (ingress_table_ack_agents),
      .table_ingress_ack_ready    (table_ingress_ack_ready),
      .data_table_wb_valid        (data_table_wb_valid),
      .data_table_wb              (data_table_wb),
      .table_data_wb_ready        (table_data_wb_ready),
      .table_sf_lookup_valid      (table_sf_lookup_valid),
      .table_sf_lookup            (table_sf_lookup),
      .sf_table_lookup_ready      (sf_table_lookup_ready),
      .sf_table_result_valid      (sf_table_result_valid),
      .sf_table_result            (sf_table_result),
      .table_sf_update_valid      (table_sf_update_valid),
      .table_sf_update            (table_sf_update),
      .sf_table_update_ready      (sf_table_update_ready),
      .table_snoop_job_valid      (table_snoop_job_valid),
      .table_snoop_job            (table_snoop_job),
      .snoop_table_job_ready      (snoop_table_job_ready),
      .snoop_table_done_valid     (snoop_table_done_valid),
      .snoop_table_done           (snoop_table_done),
      .table_mem_read_valid       (table_mem_read_valid),
      .table_mem_read             (table_mem_read),
      .mem_table_read_ready       (mem_table_read_ready),
      .mem_table_read_done_valid  (mem_table_read_done_valid),
      .mem_table_read_done_lte    (mem_table_read_done_lte),
      .table_mem_write_valid      (table_mem_write_valid),
      .table_mem_write            (table_mem_write),
      .mem_table_write_ready      (mem_table_write_ready),
      .table_data_fill_valid      (table_data_fill_valid),
      .table_data_fill            (table_data_fill),
      .data_table_fill_ready      (data_table_fill_ready),
      .data_table_fill_done_valid (data_table_fill_done_valid),
      .data_table_fill_done       (data_table_fill_done),
      .table_data_copy_valid      (table_data_copy_valid),
      .table_data_copy_lte        (table_data_copy_lte),
      .data_table_copy_ready      (data_table_copy_ready),
      .data_table_copy_done_valid (data_table_copy_done_valid),
      .data_table_copy_done       (data_table_copy_done),
      .table_data_release_valid   (table_data_release_valid),
      .table_data_release_slot    (table_data_release_slot),
      .ingress_agent_ready        (ingress_agent_ready),
      .ingress_sweep_mask         (ingress_sweep_mask),
      .ingress_table_wb_agents    (ingress_table_wb_agents),
      .table_sf_sweep_mask        (table_sf_sweep_mask),
      .table_regs_err_valid       (table_regs_err_valid),
      .table_regs_err             (table_regs_err),
      .table_regs_evict_event     (unit_regs_events.evict)
  );

  fau_home_sf u_sf (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .table_sf_lookup_valid      (table_sf_lookup_valid),
      .table_sf_lookup            (table_sf_lookup),
      .sf_table_lookup_ready      (sf_table_lookup_ready),
      .sf_table_result_valid      (sf_table_result_valid),
      .sf_table_result            (sf_table_result),
      .table_sf_update_valid      (table_sf_update_valid),
      .table_sf_update            (table_sf_update),
      .sf_table_update_ready      (sf_table_update_ready),
      .ingress_sweep_mask         (table_sf_sweep_mask),
      .sf_ingress_sweep_done_valid(sf_ingress_sweep_done_valid),
      .sf_ingress_sweep_done_mask (sf_ingress_sweep_done_mask),
      .sf_regs_sweep_busy         (sf_regs_sweep_busy),
      .sf_regs_init_done          (sf_regs_init_done)
  );

  fau_home_snoop u_snoop (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .home_ready             (home_ready),
      .table_snoop_job_valid  (table_snoop_job_valid),
      .table_snoop_job        (table_snoop_job),
      .snoop_table_job_ready  (snoop_table_job_ready),
      .snoop_table_done_valid (snoop_table_done_valid),
      .snoop_table_done       (snoop_table_done),
      .home_agent_snp_valid   (home_agent_snp_valid),
      .home_agent_snp         (home_agent_snp),
      .agent_home_snp_ready   (agent_home_snp_ready),
      .agent_home_snprsp_valid(agent_home_snprsp_valid),
      .agent_home_snprsp      (agent_home_snprsp),
      .home_agent_snprsp_ready(home_agent_snprsp_ready),
      .snoop_data_beat_valid  (snoop_data_beat_valid),
      .snoop_data_beat        (snoop_data_beat),
      .data_snoop_beat_ready  (data_snoop_beat_ready),
      .agent_home_ready       (agent_home_ready),
      .ingress_agent_ready    (ingress_agent_ready),
      .ingress_sweep_mask     (ingress_sweep_mask),
      .snoop_regs_err_valid   (snoop_regs_err_valid),
      .snoop_regs_err         (snoop_regs_err),
      .snoop_regs_snoop_event (unit_regs_events.snoop)
  );

  fau_home_data u_data (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .home_ready                 (home_ready),
      .ingress_data_wb_valid      (ingress_data_wb_valid),
      .ingress_data_wb            (ingress_data_wb),
      .data_ingress_wb_ready      (data_ingress_wb_ready),
      .data_ingress_wbuf_free     (data_ingress_wbuf_free),
      .data_table_wb_valid        (data_table_wb_valid),
      .data_table_wb              (data_table_wb),
      .table_data_wb_ready        (table_data_wb_ready),
      .snoop_data_beat_valid      (snoop_data_beat_valid),
      .snoop_data_beat            (snoop_data_beat),
      .data_snoop_beat_ready      (data_snoop_beat_ready),
      .mem_data_beat_valid        (mem_data_beat_valid),
      .mem_data_beat              (mem_data_beat),
      .data_mem_beat_ready        (data_mem_beat_ready),
      .table_data_fill_valid      (table_data_fill_valid),
      .table_data_fill            (table_data_fill),
      .data_table_fill_ready      (data_table_fill_ready),
      .data_table_fill_done_valid (data_table_fill_done_valid),
      .data_table_fill_done       (data_table_fill_done),
      .table_data_copy_valid      (table_data_copy_valid),
      .table_data_copy_lte        (table_data_copy_lte),
      .data_table_copy_ready      (data_table_copy_ready),
      .data_table_copy_done_valid (data_table_copy_done_valid),
      .data_table_copy_done       (data_table_copy_done),
      .table_data_release_valid   (table_data_release_valid),
      .table_data_release_slot    (table_data_release_slot),
      .mem_data_wbuf_rd_valid     (mem_data_wbuf_rd_valid),
      .mem_data_wbuf_rd           (mem_data_wbuf_rd),
      .data_mem_wbuf_rd_ready     (data_mem_wbuf_rd_ready),
      .data_mem_wbuf_rdata_valid  (data_mem_wbuf_rdata_valid),
      .data_mem_wbuf_rdata        (data_mem_wbuf_rdata),
      .mem_data_wbuf_release_valid(mem_data_wbuf_release_valid),
      .mem_data_wbuf_release_slot (mem_data_wbuf_release_slot),
      .home_agent_fill_valid      (home_agent_fill_valid),
      .home_agent_fill            (home_agent_fill),
      .agent_home_fill_ready      (agent_home_fill_ready),
      .agent_home_ready           (agent_home_ready),
      .ingress_sweep_mask         (ingress_sweep_mask)
  );

  fau_home_mem u_mem (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .home_ready                 (home_ready),
      .table_mem_read_valid       (table_mem_read_valid),
      .table_mem_read             (table_mem_read),
      .mem_table_read_ready       (mem_table_read_ready),
      .mem_table_read_done_valid  (mem_table_read_done_valid),
      .mem_table_read_done_lte    (mem_table_read_done_lte),
      .table_mem_write_valid      (table_mem_write_valid),
      .table_mem_write            (table_mem_write),
      .mem_table_write_ready      (mem_table_write_ready),
      .mem_data_beat_valid        (mem_data_beat_valid),
      .mem_data_beat              (mem_data_beat),
      .data_mem_beat_ready        (data_mem_beat_ready),
      .mem_data_wbuf_rd_valid     (mem_data_wbuf_rd_valid),
      .mem_data_wbuf_rd           (mem_data_wbuf_rd),
      .data_mem_wbuf_rd_ready     (data_mem_wbuf_rd_ready),
      .data_mem_wbuf_rdata_valid  (data_mem_wbuf_rdata_valid),
      .data_mem_wbuf_rdata        (data_mem_wbuf_rdata),
      .mem_data_wbuf_release_valid(mem_data_wbuf_release_valid),
      .mem_data_wbuf_release_slot (mem_data_wbuf_release_slot),
      .home_mem_rd_valid          (home_mem_rd_valid),
      .home_mem_rd                (home_mem_rd),
      .mem_home_rd_ready          (mem_home_rd_ready),
      .mem_home_rdata_valid       (mem_home_rdata_valid),
      .mem_home_rdata             (mem_home_rdata),
      .home_mem_rdata_ready       (home_mem_rdata_ready),
      .home_mem_wr_valid          (home_mem_wr_valid),
      .home_mem_wr                (home_mem_wr),
      .mem_home_wr_ready          (mem_home_wr_ready),
      .mem_home_wrsp_valid        (mem_home_wrsp_valid),
      .mem_home_wrsp              (mem_home_wrsp),
      .home_mem_wrsp_ready        (home_mem_wrsp_ready),
      .mem_regs_read_event        (unit_regs_events.mem_read),
      .mem_regs_write_event       (unit_regs_events.mem_write)
  );

  fau_home_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .home_ready            (home_ready),
      .apb_home_psel         (apb_home_psel),
      .apb_home_penable      (apb_home_penable),
      .apb_home_pwrite       (apb_home_pwrite),
      .apb_home_paddr        (apb_home_paddr),
      .apb_home_pwdata       (apb_home_pwdata),
      .apb_home_pstrb        (apb_home_pstrb),
      .apb_home_pprot        (apb_home_pprot),
      .home_apb_prdata       (home_apb_prdata),
      .home_apb_pready       (home_apb_pready),
      .home_apb_pslverr      (home_apb_pslverr),
      .home_soc_irq          (home_soc_irq),
      .ingress_regs_err_valid(ingress_regs_err_valid),
      .ingress_regs_err      (ingress_regs_err),
      .table_regs_err_valid  (table_regs_err_valid),
      .table_regs_err        (table_regs_err),
      .snoop_regs_err_valid  (snoop_regs_err_valid),
      .snoop_regs_err        (snoop_regs_err),
      .unit_regs_events      (unit_regs_events),
      .ingress_agent_ready   (ingress_agent_ready),
      .ingress_sweep_mask    (ingress_sweep_mask),
      .sf_regs_sweep_busy    (sf_regs_sweep_busy),
      .sf_regs_init_done     (sf_regs_init_done)
  );

endmodule
