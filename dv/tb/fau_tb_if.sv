interface fau_tb_if (
  input logic clk
);
  import fau_pkg::*;

  logic                 rst_n;

  logic                 fab_fau_req_valid;
  fau_req_flit_t        fab_fau_req_flit;
  logic                 fau_fab_req_credit;

  logic                 fau_fab_rsp_valid;
  fau_rsp_t             fau_fab_rsp;
  logic                 fab_fau_rsp_credit;

  logic                 fau_home_req_valid;
  fau_home_req_t        fau_home_req;
  logic                 home_fau_req_ready;

  logic                 fau_home_ack_valid;
  logic [LINE_W-1:0]    fau_home_ack_line;
  logic                 home_fau_ack_ready;

  logic                 home_fau_fill_valid;
  fau_fill_t            home_fau_fill;
  logic                 fau_home_fill_ready;

  logic                 fau_home_wb_valid;
  fau_wb_t              fau_home_wb;
  logic                 home_fau_wb_ready;

  logic                 home_fau_snp_valid;
  fau_snp_t             home_fau_snp;
  logic                 fau_home_snp_ready;

  logic                 fau_home_snprsp_valid;
  fau_snprsp_t          fau_home_snprsp;
  logic                 home_fau_snprsp_ready;

  logic                 apb_fau_psel;
  logic                 apb_fau_penable;
  logic                 apb_fau_pwrite;
  logic [11:0]          apb_fau_paddr;
  logic [31:0]          apb_fau_pwdata;
  logic [3:0]           apb_fau_pstrb;
  logic [2:0]           apb_fau_pprot;
  logic [31:0]          fau_apb_prdata;
  logic                 fau_apb_pready;
  logic                 fau_apb_pslverr;

  logic                 fau_soc_irq;
  logic                 fau_ready;
endinterface
