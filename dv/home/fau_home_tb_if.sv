interface fau_home_tb_if (
  input logic clk
);
  import fau_home_pkg::*;

  logic                   rst_n;

  logic                   agent_home_req_valid;
  home_req_t              agent_home_req;
  logic                   home_agent_req_ready;

  logic                   home_agent_fill_valid;
  home_fill_t             home_agent_fill;
  logic [HOME_AGENTS-1:0] agent_home_fill_ready;

  logic                   agent_home_ack_valid;
  home_ack_t              agent_home_ack;
  logic                   home_agent_ack_ready;

  logic                   agent_home_wb_valid;
  home_wb_t               agent_home_wb;
  logic                   home_agent_wb_ready;

  logic                   home_agent_snp_valid;
  home_snp_t              home_agent_snp;
  logic [HOME_AGENTS-1:0] agent_home_snp_ready;

  logic                   agent_home_snprsp_valid;
  home_snprsp_t           agent_home_snprsp;
  logic                   home_agent_snprsp_ready;

  logic [HOME_AGENTS-1:0] agent_home_ready;

  logic                   home_mem_rd_valid;
  home_mem_rd_t           home_mem_rd;
  logic                   mem_home_rd_ready;
  logic                   mem_home_rdata_valid;
  home_mem_rdata_t        mem_home_rdata;
  logic                   home_mem_rdata_ready;
  logic                   home_mem_wr_valid;
  home_mem_wr_t           home_mem_wr;
  logic                   mem_home_wr_ready;
  logic                   mem_home_wrsp_valid;
  home_mem_wrsp_t         mem_home_wrsp;
  logic                   home_mem_wrsp_ready;

  logic                   apb_home_psel;
  logic                   apb_home_penable;
  logic                   apb_home_pwrite;
  logic [11:0]            apb_home_paddr;
  logic [31:0]            apb_home_pwdata;
  logic [3:0]             apb_home_pstrb;
  logic [2:0]             apb_home_pprot;
  logic [31:0]            home_apb_prdata;
  logic                   home_apb_pready;
  logic                   home_apb_pslverr;

  logic                   home_soc_irq;
  logic                   home_ready;

  // the line table's snoop jobs, seen inside the home
  logic                   table_snoop_job_take;
  home_snoop_job_t        table_snoop_job;
endinterface
