module fau_alu
  import fau_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                sched_alu_issue_valid,
    input  fau_issue_t                          sched_alu_issue,
    output logic                                alu_sched_stall,
    // line address bits and the high auxiliary bits are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fau_req_flit_t                       ingress_alu_rd_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output fau_alu_occ_t   [ALU_OCC_STAGES-1:0] alu_occ,
    output logic                                alu_store_rd_valid,
    output fau_bank_addr_t                      alu_store_rd_addr,
    // the grant is decided from the same registered terms as the stall below
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                store_alu_rd_gnt,
    /* verilator lint_on UNUSEDSIGNAL */
    // banks that refuse this cycle's read
    input  logic           [     NUM_BANKS-1:0] store_alu_rd_block,
    input  logic           [         ROW_W-1:0] store_alu_rd_data,
    output logic                                alu_store_wr_valid,
    output fau_bank_wr_t                        alu_store_wr,
    output logic                                alu_store_watch_valid,
    output fau_loc_t                            alu_store_watch,
    output fau_loc_t                            alu_store_watchq_loc,
    input  logic                                store_alu_watched,
    output logic                                alu_egress_rsp_valid,
    output fau_rsp_t                            alu_egress_rsp,
    output logic                                alu_sched_slot_ret,
    output logic                                alu_sched_done_valid,
    output logic           [      REGION_W-1:0] alu_sched_done_region,
    output logic                                alu_sync_evt_valid,
    output fau_sync_evt_t                       alu_sync_evt
);

  typedef struct packed {
    logic [LTE_W-1:0]     lte;
    fau_loc_t             loc;
    fau_bank_addr_t       row;
    logic [REGION_W-1:0]  region;
    fau_op_e              opcode;
    fau_size_e            size;
    logic [5:0]           offset;
    logic                 nr;
    logic [RID_W-1:0]     rid;
    logic [TAG_W-1:0]     tag;
    logic [TIMEOUT_W-1:0] timeout;
  } alu_op_t;

  typedef struct packed {
    logic       split;
    logic       quad;
    logic       subtract;
    logic       sel_swap;
    logic       sel_add;
    logic       sel_and;
    logic       sel_or;
    logic       sel_xor;
    logic       sel_min;
    logic       sel_max;
    logic       cmp_signed;
    logic       is_cas;
    logic       is_amo;
    logic       is_wait;
    logic [3:0] word_mask;
  } alu_ctl_t;

  // stage R
  logic                           r_valid_q;
  logic                           r_new_q;
  // the entry index is used by the scheduler alone
  /* verilator lint_off UNUSEDSIGNAL */
  fau_issue_t                     r_issue_q;
  /* verilator lint_on UNUSEDSIGNAL */
  fau_req_flit_t                  r_flit_q;
  fau_req_flit_t                  flit_r;
  fau_bank_addr_t                 row_r;
  logic                           match_r;
  logic                           refused_r;
  logic                           advance_r;
  logic                           take_i;
  alu_op_t                        op_r;
  logic           [PAYLOAD_W-1:0] payload_r;

  // stage D
  logic                           d_valid_q;
  alu_op_t                        d_op_q;
  logic           [PAYLOAD_W-1:0] d_payload_q;
  logic                           match_x_d;
  logic                           match_w_d;
  logic                           match_p_d;
  logic           [         63:0] operand_a_d;
  logic           [         63:0] operand_b_d;
  alu_ctl_t                       ctl_d;

  // stage X
  logic                           x_valid_q;
  alu_op_t                        x_op_q;
  alu_ctl_t                       x_ctl_q;
  logic                           x_forward_q;
  logic           [    ROW_W-1:0] x_row_q;
  logic           [         63:0] x_operand_a_q;
  logic           [         63:0] x_operand_a_hi_q;
  logic           [         63:0] x_addend_q;
  logic           [    ROW_W-1:0] x_operand_b_q;
  logic           [         63:0] x_cmp_value_q;
  logic           [    ROW_W-1:0] row_new_x;
  logic           [    ROW_W-1:0] old_value_x;
  logic                           equal_x;
  logic                           write_x;
  logic                           park_x;
  logic                           watched_x;

  // stage W
  logic                           w_valid_q;
  // opcode and nr are spent by stage X
  /* verilator lint_off UNUSEDSIGNAL */
  alu_op_t                        w_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [    ROW_W-1:0] w_row_q;
  logic           [    ROW_W-1:0] w_old_row_q;
  logic           [ROW_LANES-1:0] changed_w;
  logic           [   OPND_W-1:0] w_data_q;
  logic           [         63:0] w_value_q;
  logic                           w_write_q;
  logic                           w_park_q;
  logic                           w_watched_q;

  // last row that left W
  logic                           p_valid_q;
  fau_bank_addr_t                 p_row_addr_q;
  logic           [    ROW_W-1:0] p_row_q;

  // stage R: read unless an older op of the row is still in flight
  assign flit_r = r_new_q ? ingress_alu_rd_flit : r_flit_q;
  assign row_r = fau_bank_of(r_issue_q.loc, r_issue_q.wordpair);

  assign match_r = (d_valid_q && d_op_q.row == row_r)
                || (x_valid_q && x_op_q.row == row_r)
                || (w_valid_q && w_op_q.row == row_r);

  assign alu_store_rd_valid = r_valid_q && !match_r;
  assign alu_store_rd_addr = row_r;

  // The bank refuses the read exactly when W writes it or a store access it
  // refused last cycle goes first. Both come from flops, the second from the
  // banks, which keeps the store's requests off the stall and the scheduler's issue.
  assign refused_r = (w_valid_q && w_write_q && (w_op_q.row.bank == row_r.bank))
                   || store_alu_rd_block[row_r.bank];
  assign alu_sched_stall = alu_store_rd_valid && refused_r;
  assign advance_r = r_valid_q && !alu_sched_stall;
  assign take_i = sched_alu_issue_valid && !alu_sched_stall;

  always_comb begin
    op_r.lte     = r_issue_q.lte;
    op_r.loc     = r_issue_q.loc;
    op_r.row     = row_r;
    op_r.region  = r_issue_q.region;
    op_r.opcode  = flit_r.hdr.opcode;
    op_r.size    = flit_r.hdr.size;
    op_r.offset  = flit_r.hdr.addr[5:0];
    op_r.nr      = flit_r.hdr.nr;
    op_r.rid     = flit_r.hdr.rid;
    op_r.tag     = flit_r.hdr.tag;
    op_r.timeout = flit_r.hdr.aux[TIMEOUT_W-1:0];
  end

  assign payload_r = flit_r.payload;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_new_q   <= 1'b0;
    end else begin
      if (!alu_sched_stall) r_valid_q <= sched_alu_issue_valid;
      r_new_q <= take_i;
    end
  end

  always_ff @(posedge clk) begin
    if (take_i) r_issue_q <= sched_alu_issue;
    if (r_new_q) r_flit_q <= ingress_alu_rd_flit;
  end

  // stage D: newest older writer of the row, else the bank data
  assign match_x_d   = x_valid_q && x_op_q.row == d_op_q.row;
  assign match_w_d   = w_valid_q && w_op_q.row == d_op_q.row;
  assign match_p_d   = p_valid_q && p_row_addr_q == d_op_q.row;

  assign operand_a_d = (d_op_q.size == SZ_W) ? {2{d_payload_q[31:0]}} : d_payload_q[63:0];
  assign operand_b_d = d_payload_q[191:128];

  always_comb begin
    ctl_d            = '0;
    ctl_d.split      = (d_op_q.size == SZ_W);
    ctl_d.quad       = (d_op_q.size == SZ_Q);
    ctl_d.sel_swap   = (d_op_q.opcode == OP_SWAP);
    ctl_d.sel_add    = (d_op_q.opcode == OP_ADD);
    ctl_d.sel_and    = (d_op_q.opcode == OP_AND);
    ctl_d.sel_or     = (d_op_q.opcode == OP_OR);
    ctl_d.sel_xor    = (d_op_q.opcode == OP_XOR);
    ctl_d.sel_min    = (d_op_q.opcode == OP_MIN) || (d_op_q.opcode == OP_MINU);
    ctl_d.sel_max    = (d_op_q.opcode == OP_MAX) || (d_op_q.opcode == OP_MAXU);
    ctl_d.cmp_signed = (d_op_q.opcode == OP_MIN) || (d_op_q.opcode == OP_MAX);
    ctl_d.subtract   = ctl_d.sel_min || ctl_d.sel_max;
    ctl_d.is_cas     = (d_op_q.opcode == OP_CAS);
    ctl_d.is_amo     = fau_is_amo(d_op_q.opcode);
    ctl_d.is_wait    = (d_op_q.opcode == OP_WAITNE);
    if (!ctl_d.is_wait) begin
      unique case (d_op_q.size)
        SZ_Q:    ctl_d.word_mask = 4'b1111;
        SZ_D:    ctl_d.word_mask = d_op_q.offset[3] ? 4'b1100 : 4'b0011;
        default: ctl_d.word_mask = 4'b0001 << d_op_q.offset[3:2];
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (advance_r) begin
      d_op_q      <= op_r;
      d_payload_q <= payload_r;
    end
  end

  // stage X operands, decoded controls and row
  always_ff @(posedge clk) begin
    if (d_valid_q) begin
      x_op_q           <= d_op_q;
      x_ctl_q          <= ctl_d;
      x_operand_a_q    <= operand_a_d;
      x_operand_a_hi_q <= d_payload_q[127:64];
      x_addend_q       <= ctl_d.subtract ? ~operand_a_d : operand_a_d;
      x_operand_b_q    <= (d_op_q.size == SZ_Q) ? d_payload_q[255:128] : {2{operand_b_d}};
      x_cmp_value_q    <= (d_op_q.size == SZ_W) ? 64'(d_payload_q[31:0]) : d_payload_q[63:0];
      x_row_q          <= match_w_d ? w_row_q : (match_p_d ? p_row_q : store_alu_rd_data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q   <= 1'b0;
      x_valid_q   <= 1'b0;
      x_forward_q <= 1'b0;
      w_valid_q   <= 1'b0;
      w_write_q   <= 1'b0;
      w_park_q    <= 1'b0;
      w_watched_q <= 1'b0;
      p_valid_q   <= 1'b0;
    end else begin
      d_valid_q   <= advance_r;
      x_valid_q   <= d_valid_q;
      x_forward_q <= d_valid_q && match_x_d;
      w_valid_q   <= x_valid_q;
      p_valid_q   <= w_valid_q;
      if (x_valid_q) begin
        w_write_q   <= write_x;
        w_park_q    <= park_x;
        w_watched_q <= write_x && watched_x;
      end
    end
  end

  // stage X: the forwarding loop runs through here from w_row_q
  fau_alu_exec u_exec (
      .row_read    (x_row_q),
      .row_forward (w_row_q),
      .forward     (x_forward_q),
      .half        (x_op_q.offset[3]),
      .lane        (x_op_q.offset[2]),
      .split       (x_ctl_q.split),
      .quad        (x_ctl_q.quad),
      .operand_a   (x_operand_a_q),
      .operand_a_hi(x_operand_a_hi_q),
      .addend      (x_addend_q),
      .subtract    (x_ctl_q.subtract),
      .operand_b   (x_operand_b_q),
      .word_mask   (x_ctl_q.word_mask),
      .sel_swap    (x_ctl_q.sel_swap),
      .sel_add     (x_ctl_q.sel_add),
      .sel_and     (x_ctl_q.sel_and),
      .sel_or      (x_ctl_q.sel_or),
      .sel_xor     (x_ctl_q.sel_xor),
      .sel_min     (x_ctl_q.sel_min),
      .sel_max     (x_ctl_q.sel_max),
      .cmp_signed  (x_ctl_q.cmp_signed),
      .is_cas      (x_ctl_q.is_cas),
      .row_new     (row_new_x),
      .old_value   (old_value_x),
      .equal       (equal_x)
  );

  // a park now in W counts as watched, the store bit is set one cycle later
  assign alu_store_watchq_loc = x_op_q.loc;
  assign watched_x = store_alu_watched || (w_valid_q && w_park_q && w_op_q.loc == x_op_q.loc);
  assign write_x = x_ctl_q.is_amo || (x_ctl_q.is_cas && equal_x);
  assign park_x = x_ctl_q.is_wait && equal_x;

  always_ff @(posedge clk) begin
    if (x_valid_q) begin
      w_op_q      <= x_op_q;
      w_row_q     <= row_new_x;
      w_old_row_q <= x_forward_q ? w_row_q : x_row_q;
      w_data_q    <= x_op_q.nr ? '0 : old_value_x;
      w_value_q   <= x_cmp_value_q;
    end
    if (w_valid_q) begin
      p_row_addr_q <= w_op_q.row;
      p_row_q      <= w_row_q;
    end
  end

  // stage W outputs
  assign alu_store_wr_valid = w_valid_q && w_write_q;
  assign alu_store_wr.addr = w_op_q.row;
  assign alu_store_wr.loc = w_op_q.loc;
  assign alu_store_wr.data = w_row_q;

  assign alu_store_watch_valid = w_valid_q && w_park_q;
  assign alu_store_watch = w_op_q.loc;

  assign alu_egress_rsp_valid = w_valid_q && !w_park_q;
  assign alu_egress_rsp.rid = w_op_q.rid;
  assign alu_egress_rsp.tag = w_op_q.tag;
  assign alu_egress_rsp.status = ST_OK;
  assign alu_egress_rsp.data = w_data_q;

  assign alu_sched_slot_ret = w_valid_q && w_park_q;
  assign alu_sched_done_valid = w_valid_q;
  assign alu_sched_done_region = w_op_q.region;

  // the old row is compared in W, which keeps the compare out of the forwarding loop
  for (genvar lane = 0; lane < ROW_LANES; lane++) begin : g_changed
    assign changed_w[lane] = (w_row_q[32*lane+:32] != w_old_row_q[32*lane+:32]);
  end

  assign alu_sync_evt_valid = w_valid_q && (w_park_q || w_watched_q);
  assign alu_sync_evt.kind = w_park_q ? EV_PARK : EV_WRITE;
  assign alu_sync_evt.loc = w_op_q.loc;
  assign alu_sync_evt.rid = w_op_q.rid;
  assign alu_sync_evt.tag = w_op_q.tag;
  assign alu_sync_evt.size = w_op_q.size;
  assign alu_sync_evt.offset = w_op_q.offset;
  assign alu_sync_evt.changed = changed_w;
  assign alu_sync_evt.value = w_write_q ? w_row_q : ROW_W'(w_value_q);
  assign alu_sync_evt.timeout = w_op_q.timeout;

  // occupancy of R, D, X and W
  assign alu_occ[0] = '{valid: r_valid_q, lte: r_issue_q.lte, loc: r_issue_q.loc};
  assign alu_occ[1] = '{valid: d_valid_q, lte: d_op_q.lte, loc: d_op_q.loc};
  assign alu_occ[2] = '{valid: x_valid_q, lte: x_op_q.lte, loc: x_op_q.loc};
  assign alu_occ[3] = '{valid: w_valid_q, lte: w_op_q.lte, loc: w_op_q.loc};

endmodule
