module fau_store_bank_hold
  import fau_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          sched_alu_issue_valid,
    input fau_issue_t    sched_alu_issue,
    input fau_req_flit_t ingress_alu_rd_flit,

    input logic [ NUM_BANKS-1:0]                 snp_next_req,
    input logic [ NUM_BANKS-1:0]                 snp_hold,
    input logic [ NUM_BANKS-1:0]                 snp_req,
    input logic [BANK_ROW_W-1:0]                 snp_row,
    input logic [ NUM_BANKS-1:0]                 fill_req,
    input logic [ NUM_BANKS-1:0][BANK_ROW_W-1:0] fill_row,
    input logic [ NUM_BANKS-1:0][     ROW_W-1:0] fill_wdata,
    input logic [ NUM_BANKS-1:0]                 wb_req,
    input logic [ NUM_BANKS-1:0][BANK_ROW_W-1:0] wb_row,
    input logic [ NUM_BANKS-1:0]                 fold_req,
    input logic                                  fold_we,
    input logic [BANK_ROW_W-1:0]                 fold_row,
    input logic [ NUM_BANKS-1:0][     ROW_W-1:0] fold_wdata,

    input logic [2:0] watch_req,
    input logic [BANK_W-1:0] watch_bank
);

  localparam int unsigned WAIT_W = 5;
  localparam int unsigned REQUESTERS = 5;
  localparam int unsigned SNP = 0;
  localparam int unsigned ALU_RD = 1;
  localparam int unsigned FILL = 2;
  localparam int unsigned WB = 3;
  localparam int unsigned FOLD = 4;

  // refused cycles in a row, at most
  function automatic logic [WAIT_W-1:0] bound_of(logic [2:0] r);
    case (r)
      3'(SNP): return WAIT_W'(7);
      3'(ALU_RD): return WAIT_W'(4);
      3'(FILL): return WAIT_W'(7);
      3'(WB): return WAIT_W'(7);
      default: return WAIT_W'(7);
    endcase
  endfunction

  logic                                               alu_sched_stall;
  fau_alu_occ_t   [ALU_OCC_STAGES-1:0]                alu_occ;
  logic                                               alu_store_rd_valid;
  fau_bank_addr_t                                     alu_store_rd_addr;
  logic                                               store_alu_rd_gnt;
  logic           [     NUM_BANKS-1:0]                store_alu_rd_block;
  logic           [         ROW_W-1:0]                store_alu_rd_data;
  logic                                               alu_store_wr_valid;
  fau_bank_wr_t                                       alu_store_wr;
  logic                                               alu_store_watch_valid;
  fau_loc_t                                           alu_store_watch;
  fau_loc_t                                           alu_store_watchq_loc;
  logic                                               store_alu_watched;
  logic                                               alu_egress_rsp_valid;
  fau_rsp_t                                           alu_egress_rsp;
  logic                                               alu_sched_slot_ret;
  logic                                               alu_sched_done_valid;
  logic           [      REGION_W-1:0]                alu_sched_done_region;
  logic                                               alu_sync_evt_valid;
  fau_sync_evt_t                                      alu_sync_evt;
  logic           [     NUM_BANKS-1:0]                snp_gnt;
  logic           [     NUM_BANKS-1:0]                fill_gnt;
  logic           [     NUM_BANKS-1:0]                wb_gnt;
  logic           [     NUM_BANKS-1:0]                fold_gnt;
  logic           [     NUM_BANKS-1:0][    ROW_W-1:0] bank_rdata;
  logic           [     NUM_BANKS-1:0]                bank_hold;

  logic                                               started_q = 1'b0;
  logic           [     NUM_BANKS-1:0]                alu_rd_req;
  logic           [     NUM_BANKS-1:0]                alu_rd_gnt;
  logic           [    REQUESTERS-1:0][NUM_BANKS-1:0] req;
  logic           [    REQUESTERS-1:0][NUM_BANKS-1:0] gnt;
  logic           [        WAIT_W-1:0]                wait_q;
  logic                                               watch_wait;
  logic                                               issue_held_q;
  fau_issue_t                                         issue_q;
  logic                                               issue_stall_q;
  fau_bank_addr_t                                     issue_bank;

  assign store_alu_watched = 1'b0;

  fau_alu u_alu (
      .clk                  (clk),
      .rst_n                (rst_n),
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

  fau_store_banks u_banks (
      .clk         (clk),
      .rst_n       (rst_n),
      .alu_wr_valid(alu_store_wr_valid),
      .alu_wr_addr (alu_store_wr.addr),
      .alu_wr_data (alu_store_wr.data),
      .alu_rd_valid(alu_store_rd_valid),
      .alu_rd_addr (alu_store_rd_addr),
      .alu_rd_gnt  (store_alu_rd_gnt),
      .alu_rd_block(store_alu_rd_block),
      .alu_rd_data (store_alu_rd_data),
      .snp_next_req(snp_next_req),
      .snp_req     (snp_req),
      .snp_row     (snp_row),
      .snp_gnt     (snp_gnt),
      .snp_hold    (snp_hold),
      .fill_req    (fill_req),
      .fill_row    (fill_row),
      .fill_wdata  (fill_wdata),
      .fill_gnt    (fill_gnt),
      .wb_req      (wb_req),
      .wb_row      (wb_row),
      .wb_gnt      (wb_gnt),
      .fold_req    (fold_req),
      .fold_we     (fold_we),
      .fold_row    (fold_row),
      .fold_wdata  (fold_wdata),
      .fold_gnt    (fold_gnt),
      .bank_rdata  (bank_rdata),
      .bank_hold   (bank_hold)
  );

  // reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // stage I holds while stalled, and a new op skips a bank held in its pick cycle
  assign issue_bank = fau_bank_of(sched_alu_issue.loc, sched_alu_issue.wordpair);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_held_q  <= 1'b0;
      issue_stall_q <= 1'b0;
    end else begin
      issue_held_q  <= sched_alu_issue_valid;
      issue_stall_q <= sched_alu_issue_valid && alu_sched_stall;
    end
  end

  always_ff @(posedge clk) begin
    issue_q <= sched_alu_issue;
  end

  logic [NUM_BANKS-1:0] hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_q <= '0;
    else hold_q <= bank_hold;
  end

  always_comb begin
    if (rst_n && started_q) begin
      if (issue_stall_q)
        assume (sched_alu_issue_valid && sched_alu_issue == issue_q);
        else if (sched_alu_issue_valid) assume (!hold_q[issue_bank.bank]);
    end
    if (sched_alu_issue_valid) assume (ingress_alu_rd_flit.hdr.opcode <= OP_WAITNE);
  end

  // the outbound path announces its snoop read one cycle ahead
  logic [NUM_BANKS-1:0] snp_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snp_next_q <= '0;
    else snp_next_q <= snp_next_req;
  end

  always_comb begin
    if (rst_n && started_q) assume (snp_req == snp_next_q);
  end

  // one requester and bank are watched, any of them
  always_ff @(posedge clk) begin
    if (started_q) assume (watch_req == $past(watch_req) && watch_bank == $past(watch_bank));
  end

  always_comb begin
    assume (watch_req < REQUESTERS);
  end

  always_comb begin
    alu_rd_req = '0;
    alu_rd_gnt = '0;
    if (alu_store_rd_valid) alu_rd_req[alu_store_rd_addr.bank] = 1'b1;
    if (store_alu_rd_gnt) alu_rd_gnt[alu_store_rd_addr.bank] = 1'b1;
    req[SNP]    = snp_req;
    gnt[SNP]    = snp_gnt;
    req[ALU_RD] = alu_rd_req;
    gnt[ALU_RD] = alu_rd_gnt;
    req[FILL]   = fill_req;
    gnt[FILL]   = fill_gnt;
    req[WB]     = wb_req;
    gnt[WB]     = wb_gnt;
    req[FOLD]   = fold_req;
    gnt[FOLD]   = fold_gnt;
  end

  // store requesters keep a refused request, and those ranked above the
  // watched one leave its bank alone
  logic [REQUESTERS-1:0][NUM_BANKS-1:0] refused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) refused_q <= '0;
    else for (int r = 0; r < REQUESTERS; r++) refused_q[r] <= req[r] & ~gnt[r];
  end

  always_comb begin
    if (rst_n && started_q) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (r != ALU_RD && refused_q[r][b]) assume (req[r][b]);
        end
        if (r != ALU_RD && r < int'(watch_req)) assume (!req[r][watch_bank]);
      end
    end
  end

  // refused cycles in a row
  assign watch_wait = req[watch_req][watch_bank] && !gnt[watch_req][watch_bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= '0;
    else if (!watch_wait) wait_q <= '0;
    else if (wait_q != '1) wait_q <= wait_q + 1'b1;
  end

  always_comb begin
    if (rst_n) assert (wait_q <= bound_of(watch_req));
  end

  // the alu stalls exactly when the arbiter refuses its read
  always_comb begin
    if (rst_n) assert (alu_sched_stall == (alu_store_rd_valid && !store_alu_rd_gnt));
  end

endmodule
