package fau_sched_fv_pkg;
  import fau_pkg::*;

  // lines of the proofs, enough to fill the line table
  parameter int unsigned FV_LINE_W = 3;

  // free choices of the scheduler's neighbours, one set per cycle
  typedef struct packed {
    // ingress dispatch
    logic                 disp_valid;
    logic [ENTRY_W-1:0]   disp_entry;
    logic [FV_LINE_W-1:0] disp_line;
    logic                 disp_region;
    logic                 disp_mode;
    logic                 disp_add;
    logic                 disp_nr;
    logic [1:0]           disp_wordpair;
    // agent snoop
    logic                 snoop_valid;
    logic [FV_LINE_W-1:0] snoop_line;
    // store
    logic                 res_hit;
    logic                 res_evicting;
    logic                 res_no_way;
    logic                 res_merged;
    logic                 res_partial;
    logic [WAY_W-1:0]     res_way;
    logic                 snoop_done;
    logic                 release_done;
    logic [LTE_W-1:0]     release_lte;
    logic                 fold_done;
    logic                 fill;
    logic [LTE_W-1:0]     fill_lte;
    logic [NUM_BANKS-1:0] bank_hold;
    // home and agent
    logic                 grant;
    logic [LTE_W-1:0]     grant_lte;
    logic                 ack_done;
    logic [LTE_W-1:0]     ack_lte;
    logic                 readown_ready;
    logic                 compack_ready;
    // alu and egress
    logic                 stall;
    logic                 no_response;
    logic                 egress_ret;
    logic                 rsp_ready;
    // synchronization unit
    logic                 throttle;
  } fau_sched_free_t;

endpackage
