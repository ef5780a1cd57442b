module fau_ingress
  import fau_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ready,
    input  logic                            fab_fau_req_valid,
    input  fau_req_flit_t                   fab_fau_req_flit,
    output logic                            fau_fab_req_credit,
    input  fau_region_t   [NUM_REGIONS-1:0] regs_ingress_region,
    input  logic                            regs_ingress_hold,
    output logic          [NUM_REGIONS-1:0] ingress_regs_region_busy,
    output logic                            ingress_regs_unchecked,
    output logic                            ingress_sched_disp_valid,
    output fau_disp_t                       ingress_sched_disp,
    input  logic                            sched_ingress_disp_ready,
    output logic                            ingress_sync_bar_valid,
    output fau_bar_req_t                    ingress_sync_bar,
    input  logic                            sync_ingress_bar_ready,
    output logic                            ingress_egress_rsp_valid,
    output fau_rsp_t                        ingress_egress_rsp,
    input  logic                            egress_ingress_rsp_ready,
    output logic                            ingress_regs_log_valid,
    output fau_log_t                        ingress_regs_log,
    input  logic                            sched_ingress_rd_valid,
    input  logic          [    ENTRY_W-1:0] sched_ingress_rd_entry,
    output fau_req_flit_t                   ingress_alu_rd_flit,
    input  logic                            sched_ingress_free_valid,
    input  logic          [    ENTRY_W-1:0] sched_ingress_free_entry,
    input  logic                            sched_ingress_merge_free_valid,
    input  logic          [    ENTRY_W-1:0] sched_ingress_merge_free_entry
);

  localparam int unsigned CREDIT_W = $clog2(NUM_ENTRIES + 1);
  localparam int unsigned PREFETCH_DEPTH = 3;
  localparam int unsigned PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned PAGE_LSB = ADDR_W - PAGE_W;
  localparam int unsigned BAR_COUNT_LSB = 8;
  localparam int unsigned BAR_COUNT_MAX = 256;

  typedef struct packed {
    fau_req_hdr_t       hdr;
    logic [ENTRY_W-1:0] entry;
    logic [63:0]        addend;
  } arrival_t;

  localparam int unsigned ARRIVAL_W = $bits(arrival_t);

  typedef struct packed {
    arrival_t    arrival;
    fau_status_e status;
    logic        barrier;
  } check_t;

  typedef enum logic [1:0] {
    ROUTE_DISP = 2'd0,
    ROUTE_BAR  = 2'd1,
    ROUTE_ERR  = 2'd2
  } route_e;

  typedef struct packed {
    route_e              route;
    arrival_t            arrival;
    fau_status_e         status;
    logic [REGION_W-1:0] region;
    fau_mode_e           mode;
  } route_t;

  // stage A, registered arrival
  logic                               a_valid_q;
  fau_req_flit_t                      a_flit_q;
  logic                               a_accept;
  logic                               a_drop;
  logic                               credit_d_q;
  logic          [      CREDIT_W-1:0] fab_credit_q;
  logic          [      CREDIT_W-1:0] owed_q;
  logic          [   NUM_ENTRIES-1:0] free_q;
  logic          [   NUM_ENTRIES-1:0] free_set;
  logic          [   NUM_ENTRIES-1:0] free_clr;
  logic                               alloc_found;
  logic          [       ENTRY_W-1:0] alloc_entry;
  logic                               own_free_valid;
  logic          [       ENTRY_W-1:0] own_free_entry;
  logic          [               1:0] free_count;

  // arrival queue and prefetch
  logic          [       ENTRY_W-1:0] aq_wr_ptr_q;
  logic          [       ENTRY_W-1:0] aq_rd_ptr_q;
  logic          [      CREDIT_W-1:0] aq_count_q;
  logic                               aq_read;
  logic                               aq_inflight_q;
  arrival_t                           aq_wdata;
  logic          [     ARRIVAL_W-1:0] aq_rdata;
  logic                               pf_push_ready;
  logic                               pf_valid;
  logic          [     ARRIVAL_W-1:0] pf_data;
  logic          [PREFETCH_CNT_W-1:0] pf_count;

  // stage D, decode and alignment
  arrival_t                           pf_arrival;
  logic                               pf_opcode_ok;
  logic                               pf_size_ok;
  logic                               pf_nr_ok;
  logic                               pf_aligned;
  logic                               pf_barrier;
  logic          [   BAR_COUNT_W-1:0] pf_bar_count;
  logic                               pf_bar_count_ok;
  fau_status_e                        pf_status;
  logic                               d_valid_q;
  check_t                             d_q;
  logic                               d_take;
  logic                               d_move;
  logic                               d_hold;
  logic          [        PAGE_W-1:0] d_page;

  // requests ahead of the region compare
  logic          [      CREDIT_W-1:0] unchecked_count_q;
  logic          [      CREDIT_W-1:0] unchecked_count_next;
  logic          [      CREDIT_W-1:0] early_count_q;

  // stage R, region compare
  logic                               r_valid_q;
  check_t                             r_q;
  logic          [   NUM_REGIONS-1:0] r_match_q;
  logic          [   NUM_REGIONS-1:0] r_passthru_q;
  logic                               r_in_ready;
  logic                               r_move;
  logic          [   NUM_REGIONS-1:0] r_winner;
  logic          [      REGION_W-1:0] r_region;
  route_t                             r_route;
  logic                               r_fail;

  // stage T, route with skid
  logic                               t_valid_q;
  route_t                             t_q;
  logic                               t_skid_valid_q;
  route_t                             t_skid_q;
  logic                               t_in_ready;
  logic                               t_out_ready;
  logic                               t_fire;
  logic                               t_main_load;

  logic                               log_valid_q;
  fau_log_t                           log_q;

  // arrival register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q  <= 1'b0;
      credit_d_q <= 1'b0;
    end else begin
      a_valid_q  <= fab_fau_req_valid;
      credit_d_q <= fau_fab_req_credit;
    end
  end

  always_ff @(posedge clk) begin
    if (fab_fau_req_valid) a_flit_q <= fab_fau_req_flit;
  end

  // the fabric count takes the credit pulse one cycle late, so that it matches
  // the count the fabric held when it sent the flit now in stage A
  assign a_accept = a_valid_q && (fab_credit_q != '0) && alloc_found;
  assign a_drop   = a_valid_q && !a_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fab_credit_q <= '0;
    else if (credit_d_q != a_accept)
      fab_credit_q <= credit_d_q ? fab_credit_q + 1'b1 : fab_credit_q - 1'b1;
  end

  // credit return
  assign fau_fab_req_credit = ready && (owed_q != '0);
  assign free_count = 2'(sched_ingress_free_valid) + 2'(sched_ingress_merge_free_valid) + 2'(own_free_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed_q <= CREDIT_W'(NUM_ENTRIES);
    else if ((free_count != '0) || fau_fab_req_credit)
      owed_q <= owed_q + CREDIT_W'(free_count) - CREDIT_W'(fau_fab_req_credit);
  end

  // free entry search, a binary tree of lowest-index picks
  for (genvar l = 0; l < ENTRY_W; l++) begin : g_find
    localparam int unsigned NODES = NUM_ENTRIES >> (l + 1);
    logic [NODES-1:0] found;
    logic [      l:0] index [NODES];
    for (genvar n = 0; n < NODES; n++) begin : g_node
      if (l == 0) begin : g_leaf
        assign found[n] = free_q[2*n] || free_q[2*n+1];
        assign index[n] = !free_q[2*n];
      end else begin : g_inner
        assign found[n] = g_find[l-1].found[2*n] || g_find[l-1].found[2*n+1];
        assign index[n] = g_find[l-1].found[2*n] ? {1'b0, g_find[l-1].index[2*n]} : {1'b1, g_find[l-1].index[2*n+1]};
      end
    end
  end

  assign alloc_found = g_find[ENTRY_W-1].found[0];
  assign alloc_entry = g_find[ENTRY_W-1].index[0];

  // free bitmap
  assign free_set = (NUM_ENTRIES'(sched_ingress_free_valid) << sched_ingress_free_entry)
                  | (NUM_ENTRIES'(sched_ingress_merge_free_valid) << sched_ingress_merge_free_entry)
                  | (NUM_ENTRIES'(own_free_valid) << own_free_entry);
  assign free_clr = NUM_ENTRIES'(a_accept) << alloc_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_q <= '1;
    else if (a_accept || (free_count != '0)) free_q <= (free_q & ~free_clr) | free_set;
  end

  // request buffer
  fau_ram_1r1w #(
      .DEPTH(NUM_ENTRIES),
      .WIDTH(REQ_FLIT_W)
  ) u_req_buf (
      .clk  (clk),
      .re   (sched_ingress_rd_valid),
      .raddr(sched_ingress_rd_entry),
      .rdata(ingress_alu_rd_flit),
      .we   (a_accept),
      .waddr(alloc_entry),
      .wdata(a_flit_q)
  );

  // arrival queue
  assign aq_wdata.hdr    = a_flit_q.hdr;
  assign aq_wdata.entry  = alloc_entry;
  assign aq_wdata.addend = a_flit_q.payload[63:0];

  fau_ram_1r1w #(
      .DEPTH(NUM_ENTRIES),
      .WIDTH(ARRIVAL_W)
  ) u_arrival_queue (
      .clk  (clk),
      .re   (aq_read),
      .raddr(aq_rd_ptr_q),
      .rdata(aq_rdata),
      .we   (a_accept),
      .waddr(aq_wr_ptr_q),
      .wdata(aq_wdata)
  );

  // reads are issued ahead so that the prefetch buffer never overflows, it
  // must have room for the read in flight as well as the one issued now.
  assign aq_read = (aq_count_q != '0) && pf_push_ready && !(aq_inflight_q && (pf_count == PREFETCH_CNT_W'(PREFETCH_DEPTH - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aq_wr_ptr_q   <= '0;
      aq_rd_ptr_q   <= '0;
      aq_count_q    <= '0;
      aq_inflight_q <= 1'b0;
    end else begin
      if (a_accept) aq_wr_ptr_q <= aq_wr_ptr_q + 1'b1;
      if (aq_read) aq_rd_ptr_q <= aq_rd_ptr_q + 1'b1;
      if (a_accept != aq_read) aq_count_q <= a_accept ? aq_count_q + 1'b1 : aq_count_q - 1'b1;
      aq_inflight_q <= aq_read;
    end
  end

  fau_fifo #(
      .DEPTH(PREFETCH_DEPTH),
      .WIDTH(ARRIVAL_W)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aq_inflight_q),
      .push_ready(pf_push_ready),
      .push_data (aq_rdata),
      .pop_valid (pf_valid),
      .pop_ready (d_take),
      .pop_data  (pf_data),
      .count     (pf_count)
  );

  // opcode, size and alignment checks
  assign pf_arrival = arrival_t'(pf_data);
  assign pf_barrier = (pf_arrival.hdr.opcode == OP_BARRIER);
  assign pf_opcode_ok = (pf_arrival.hdr.opcode <= OP_BARRIER);
  assign pf_nr_ok = !pf_arrival.hdr.nr || fau_is_amo(pf_arrival.hdr.opcode);

  always_comb begin
    unique case (pf_arrival.hdr.opcode)
      OP_CAS: pf_size_ok = (pf_arrival.hdr.size == SZ_D) || (pf_arrival.hdr.size == SZ_Q);
      OP_BARRIER: pf_size_ok = (pf_arrival.hdr.size != 2'd3);
      default: pf_size_ok = (pf_arrival.hdr.size == SZ_W) || (pf_arrival.hdr.size == SZ_D);
    endcase
  end

  always_comb begin
    unique case (pf_arrival.hdr.size)
      SZ_W: pf_aligned = (pf_arrival.hdr.addr[1:0] == '0);
      SZ_D: pf_aligned = (pf_arrival.hdr.addr[2:0] == '0);
      SZ_Q: pf_aligned = (pf_arrival.hdr.addr[3:0] == '0);
      default: pf_aligned = 1'b0;
    endcase
  end

  // barrier counts outside 1 to 256 are refused here, because such a
  // generation could never complete in the synchronization unit.
  assign pf_bar_count = pf_arrival.hdr.aux[BAR_COUNT_LSB+:BAR_COUNT_W];
  assign pf_bar_count_ok = (pf_bar_count != '0) && (pf_bar_count <= BAR_COUNT_W'(BAR_COUNT_MAX));

  always_comb begin
    if (!pf_opcode_ok || !pf_size_ok || !pf_nr_ok) pf_status = ST_ERR_OPCODE;
    else if (pf_barrier && !pf_bar_count_ok) pf_status = ST_ERR_BARRIER;
    else if (!pf_barrier && !pf_aligned) pf_status = ST_ERR_ALIGN;
    else pf_status = ST_OK;
  end

  // stage D
  assign d_hold = regs_ingress_hold && (early_count_q == '0);
  assign d_move = d_valid_q && r_in_ready && !d_hold;
  assign d_take = pf_valid && (!d_valid_q || d_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) d_valid_q <= 1'b0;
    else if (d_take || d_move) d_valid_q <= d_take;
  end

  always_ff @(posedge clk) begin
    if (d_take) begin
      d_q.arrival <= pf_arrival;
      d_q.status  <= pf_status;
      d_q.barrier <= pf_barrier;
    end
  end

  // apply boundary
  // the hold stops only requests accepted under it. Those accepted before it rose leave
  // stage D first, because the queue keeps arrival order, so their count marks the boundary.
  assign unchecked_count_next = unchecked_count_q + CREDIT_W'(a_accept) - CREDIT_W'(d_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unchecked_count_q <= '0;
      early_count_q     <= '0;
    end else begin
      if (a_accept != d_move) unchecked_count_q <= unchecked_count_next;
      if (!regs_ingress_hold) early_count_q <= unchecked_count_next;
      else if (d_move) early_count_q <= early_count_q - 1'b1;
    end
  end

  assign ingress_regs_unchecked = (early_count_q != '0);

  // stage R, all regions compared in parallel
  assign d_page = d_q.arrival.hdr.addr[ADDR_W-1:PAGE_LSB];
  assign r_in_ready = !r_valid_q || r_move;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r_valid_q <= 1'b0;
    else if (d_move || r_move) r_valid_q <= d_move;
  end

  always_ff @(posedge clk) begin
    if (d_move) begin
      r_q <= d_q;
      for (int i = 0; i < NUM_REGIONS; i++) begin
        r_match_q[i] <= regs_ingress_region[i].en
                      && (regs_ingress_region[i].base <= d_page)
                      && (d_page <= regs_ingress_region[i].limit);
        r_passthru_q[i] <= (regs_ingress_region[i].mode == MODE_PASSTHRU);
      end
    end
  end

  // lowest matching region
  assign r_winner = r_match_q & ~(r_match_q - 1'b1);

  always_comb begin
    r_region = '0;
    for (int i = 0; i < NUM_REGIONS; i++) begin
      if (r_winner[i]) r_region = REGION_W'(i);
    end
  end

  always_comb begin
    r_route.arrival = r_q.arrival;
    r_route.status  = r_q.status;
    r_route.region  = r_region;
    r_route.mode    = r_passthru_q[r_region] ? MODE_PASSTHRU : MODE_OWNED;
    if (r_q.status != ST_OK) begin
      r_route.route = ROUTE_ERR;
    end else if (r_q.barrier) begin
      r_route.route = ROUTE_BAR;
    end else if (r_match_q == '0) begin
      r_route.route  = ROUTE_ERR;
      r_route.status = ST_ERR_REGION;
    end else begin
      r_route.route = ROUTE_DISP;
    end
  end

  // a failure leaves R only in a cycle without a credit drop, because both
  // write the one log register.
  assign r_fail = (r_route.route == ROUTE_ERR);
  assign r_move = r_valid_q && t_in_ready && !(r_fail && a_drop);

  // stage T, the skid register keeps the upstream ready a flop
  always_comb begin
    unique case (t_q.route)
      ROUTE_DISP: t_out_ready = sched_ingress_disp_ready;
      ROUTE_BAR: t_out_ready = sync_ingress_bar_ready;
      default: t_out_ready = egress_ingress_rsp_ready;
    endcase
  end

  assign t_fire      = t_valid_q && t_out_ready;
  assign t_in_ready  = !t_skid_valid_q;
  assign t_main_load = !t_valid_q || t_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid_q      <= 1'b0;
      t_skid_valid_q <= 1'b0;
    end else begin
      if (t_main_load) t_valid_q <= t_skid_valid_q || r_move;
      if (t_skid_valid_q) t_skid_valid_q <= !t_main_load;
      else t_skid_valid_q <= r_move && !t_main_load;
    end
  end

  always_ff @(posedge clk) begin
    if (t_main_load) t_q <= t_skid_valid_q ? t_skid_q : r_route;
    if (!t_skid_valid_q && r_move && !t_main_load) t_skid_q <= r_route;
  end

  // outputs
  assign ingress_sched_disp_valid  = t_valid_q && (t_q.route == ROUTE_DISP);
  assign ingress_sync_bar_valid    = t_valid_q && (t_q.route == ROUTE_BAR);
  assign ingress_egress_rsp_valid  = t_valid_q && (t_q.route == ROUTE_ERR);

  assign ingress_sched_disp.entry  = t_q.arrival.entry;
  assign ingress_sched_disp.line   = t_q.arrival.hdr.addr[ADDR_W-1:ADDR_W-LINE_W];
  assign ingress_sched_disp.region = t_q.region;
  assign ingress_sched_disp.mode   = t_q.mode;
  assign ingress_sched_disp.opcode = t_q.arrival.hdr.opcode;
  assign ingress_sched_disp.size   = t_q.arrival.hdr.size;
  assign ingress_sched_disp.nr     = t_q.arrival.hdr.nr;
  assign ingress_sched_disp.offset = t_q.arrival.hdr.addr[ADDR_W-LINE_W-1:0];
  assign ingress_sched_disp.rid    = t_q.arrival.hdr.rid;
  assign ingress_sched_disp.tag    = t_q.arrival.hdr.tag;
  assign ingress_sched_disp.addend = t_q.arrival.addend;

  assign ingress_sync_bar.rid      = t_q.arrival.hdr.rid;
  assign ingress_sync_bar.tag      = t_q.arrival.hdr.tag;
  assign ingress_sync_bar.id       = t_q.arrival.hdr.aux[BAR_W-1:0];
  assign ingress_sync_bar.count    = t_q.arrival.hdr.aux[BAR_COUNT_LSB+:BAR_COUNT_W];

  assign ingress_egress_rsp.rid    = t_q.arrival.hdr.rid;
  assign ingress_egress_rsp.tag    = t_q.arrival.hdr.tag;
  assign ingress_egress_rsp.status = t_q.status;
  assign ingress_egress_rsp.data   = '0;

  // barriers and failures free their entry at hand-off
  assign own_free_valid            = t_fire && (t_q.route != ROUTE_DISP);
  assign own_free_entry            = t_q.arrival.entry;

  // region busy from compare to dispatch
  always_comb begin
    ingress_regs_region_busy = '0;
    if (r_valid_q && (r_route.route == ROUTE_DISP)) ingress_regs_region_busy = r_winner;
    if (t_valid_q && (t_q.route == ROUTE_DISP)) ingress_regs_region_busy[t_q.region] = 1'b1;
    if (t_skid_valid_q && (t_skid_q.route == ROUTE_DISP))
      ingress_regs_region_busy[t_skid_q.region] = 1'b1;
  end

  // error log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_valid_q <= 1'b0;
    else log_valid_q <= a_drop || (r_move && r_fail);
  end

  always_ff @(posedge clk) begin
    if (a_drop) begin
      log_q.code   <= ST_LOG_CREDIT;
      log_q.opcode <= a_flit_q.hdr.opcode;
      log_q.size   <= a_flit_q.hdr.size;
      log_q.rid    <= a_flit_q.hdr.rid;
      log_q.tag    <= a_flit_q.hdr.tag;
      log_q.addr   <= a_flit_q.hdr.addr;
    end else if (r_move && r_fail) begin
      log_q.code   <= r_route.status;
      log_q.opcode <= r_q.arrival.hdr.opcode;
      log_q.size   <= r_q.arrival.hdr.size;
      log_q.rid    <= r_q.arrival.hdr.rid;
      log_q.tag    <= r_q.arrival.hdr.tag;
      log_q.addr   <= r_q.arrival.hdr.addr;
    end
  end

  assign ingress_regs_log_valid = log_valid_q;
  assign ingress_regs_log       = log_q;

endmodule
