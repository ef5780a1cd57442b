module fau_alu_chk
  import fau_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                sched_alu_issue_valid,
    input logic                                alu_sched_stall,
    input fau_alu_occ_t   [ALU_OCC_STAGES-1:0] alu_occ,
    input logic                                alu_store_rd_valid,
    input logic           [        BANK_W-1:0] alu_store_rd_bank,
    input logic                                store_alu_rd_gnt,
    input logic                                alu_store_wr_valid,
    input logic           [        BANK_W-1:0] alu_store_wr_bank,
    input fau_loc_t                            alu_store_wr_loc,
    input fau_bank_addr_t                      alu_store_wr_addr,
    input logic           [         ROW_W-1:0] alu_store_wr_data,
    input logic                                alu_store_watch_valid,
    input fau_loc_t                            alu_store_watch,
    input logic                                alu_egress_rsp_valid,
    input fau_status_e                         alu_egress_rsp_status,
    input logic                                alu_sched_slot_ret,
    input logic                                alu_sched_done_valid,
    input logic                                alu_sync_evt_valid,
    input fau_evt_e                            alu_sync_evt_kind,
    input fau_loc_t                            alu_sync_evt_loc,
    input logic                                d_valid_q,
    input logic                                match_x_d,
    input logic                                match_w_d,
    input logic                                match_p_d,
    input logic                                x_forward_q,
    input fau_bank_addr_t                      x_row_addr,
    input logic           [         ROW_W-1:0] x_row_used,
    input logic                                w_valid_q,
    input logic                                w_write_q,
    input logic                                w_park_q,
    input fau_size_e                           w_size,
    input logic           [               5:0] w_offset
);

  localparam int unsigned SHADOW_ROWS = NUM_BANKS * BANK_ROWS;
  localparam longint unsigned SHADOW_AGE = 3;

  logic            [      ROW_W-1:0] shadow_row     [SHADOW_ROWS];
  longint unsigned                   shadow_cycle   [SHADOW_ROWS];
  logic            [SHADOW_ROWS-1:0] shadow_valid_q;
  longint unsigned                   cycle_q;
  logic                              x_row_from_w;
  logic                              x_row_checked;
  logic            [      ROW_W-1:0] x_row_expected;
  logic            [      ROW_W-1:0] w_row_read_q;
  logic            [            3:0] w_word_mask;
  logic            [      ROW_W-1:0] w_keep_mask;

  // shadow of the rows written by the ALU
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q        <= '0;
      shadow_valid_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (alu_store_wr_valid) shadow_valid_q[alu_store_wr_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alu_store_wr_valid) begin
      shadow_row[alu_store_wr_addr]   <= alu_store_wr_data;
      shadow_cycle[alu_store_wr_addr] <= cycle_q;
    end
  end

  // fills and folds also write rows but are not seen here, so the row used in
  // X is compared only when the last ALU write of that row is at most three
  // cycles old. That covers the forward, W and P bypasses and the first bank
  // read after them, and is too soon for a fold or a fill of the row.
  assign x_row_from_w = alu_store_wr_valid && (alu_store_wr_addr == x_row_addr);
  assign x_row_expected = x_row_from_w ? alu_store_wr_data : shadow_row[x_row_addr];
  assign x_row_checked = x_row_from_w || (shadow_valid_q[x_row_addr]
                                          && (cycle_q - shadow_cycle[x_row_addr] <= SHADOW_AGE));

  // target words of the op in W
  always_ff @(posedge clk) begin
    if (alu_occ[2].valid) w_row_read_q <= x_row_used;
  end

  always_comb begin
    unique case (w_size)
      SZ_Q: w_word_mask = 4'b1111;
      SZ_D: w_word_mask = w_offset[3] ? 4'b1100 : 4'b0011;
      default: w_word_mask = 4'b0001 << w_offset[3:2];
    endcase
    for (int j = 0; j < 4; j++) w_keep_mask[32*j+:32] = {32{!w_word_mask[j]}};
  end

  // read handshake
  a_stall_holds_r :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_sched_stall |=> alu_occ[0].valid && alu_occ[0] == $past(
      alu_occ[0]
  ));

  a_stall_is_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_sched_stall == (alu_store_rd_valid && !store_alu_rd_gnt));

  a_stall_makes_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) alu_sched_stall |=> !alu_occ[1].valid);

  a_issue_enters_r :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_alu_issue_valid && !alu_sched_stall |=> alu_occ[0].valid);

  // the ALU write wins its bank
  a_no_read_beside_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_store_wr_valid && alu_store_rd_valid && store_alu_rd_gnt
    |-> alu_store_wr_bank != alu_store_rd_bank);

  // stages D, X and W never stall
  for (genvar s = 1; s < ALU_OCC_STAGES; s++) begin : g_advance
    a_stage_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
      alu_occ[s-1].valid && !(s == 1 && alu_sched_stall)
      |=> alu_occ[s].valid && alu_occ[s] == $past(
        alu_occ[s-1]
    ));

    a_bubble_moves :
    assert property (@(posedge clk) disable iff (!rst_n) !alu_occ[s-1].valid |=> !alu_occ[s].valid);
  end

  // row source in D
  a_bank_data_was_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    d_valid_q && !match_x_d && !match_w_d && !match_p_d
    |-> $past(
      alu_store_rd_valid && store_alu_rd_gnt
  ));

  // row data through the bypass
  a_row_matches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_occ[2].valid && x_row_checked |-> x_row_used == x_row_expected);

  a_write_keeps_other_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_store_wr_valid |-> ((alu_store_wr_data ^ w_row_read_q) & w_keep_mask) == '0);

  a_unwritten_row_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_valid_q && !w_write_q |-> alu_store_wr_data == w_row_read_q);

  a_forward_from_w :
  assert property (@(posedge clk) disable iff (!rst_n) x_forward_q |-> w_valid_q);

  // one outcome per op in W
  a_rsp_or_park :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_sched_done_valid |-> alu_egress_rsp_valid != alu_sched_slot_ret);

  a_rsp_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_egress_rsp_valid |-> alu_sched_done_valid && alu_egress_rsp_status == ST_OK);

  a_park_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_sched_slot_ret |-> alu_store_watch_valid && alu_sync_evt_valid && alu_sync_evt_kind == EV_PARK
                           && alu_store_watch == alu_occ[3].loc && alu_sync_evt_loc == alu_occ[3].loc);

  a_write_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_sync_evt_valid && alu_sync_evt_kind == EV_WRITE
    |-> alu_store_wr_valid && alu_sync_evt_loc == alu_store_wr_loc);

  // writes come from W only, never from a park
  a_write_from_w :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_store_wr_valid |-> w_valid_q && w_write_q && !w_park_q && alu_store_wr_loc == alu_occ[3].loc);

endmodule

bind fau_alu fau_alu_chk u_fau_alu_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_alu_issue_valid(sched_alu_issue_valid),
    .alu_sched_stall      (alu_sched_stall),
    .alu_occ              (alu_occ),
    .alu_store_rd_valid   (alu_store_rd_valid),
    .alu_store_rd_bank    (alu_store_rd_addr.bank),
    .store_alu_rd_gnt     (store_alu_rd_gnt),
    .alu_store_wr_valid   (alu_store_wr_valid),
    .alu_store_wr_bank    (alu_store_wr.addr.bank),
    .alu_store_wr_loc     (alu_store_wr.loc),
    .alu_store_wr_addr    (alu_store_wr.addr),
    .alu_store_wr_data    (alu_store_wr.data),
    .alu_store_watch_valid(alu_store_watch_valid),
    .alu_store_watch      (alu_store_watch),
    .alu_egress_rsp_valid (alu_egress_rsp_valid),
    .alu_egress_rsp_status(alu_egress_rsp.status),
    .alu_sched_slot_ret   (alu_sched_slot_ret),
    .alu_sched_done_valid (alu_sched_done_valid),
    .alu_sync_evt_valid   (alu_sync_evt_valid),
    .alu_sync_evt_kind    (alu_sync_evt.kind),
    .alu_sync_evt_loc     (alu_sync_evt.loc),
    .d_valid_q            (d_valid_q),
    .match_x_d            (match_x_d),
    .match_w_d            (match_w_d),
    .match_p_d            (match_p_d),
    .x_forward_q          (x_forward_q),
    .x_row_addr           (x_op_q.row),
    .x_row_used           (u_exec.row),
    .w_valid_q            (w_valid_q),
    .w_write_q            (w_write_q),
    .w_park_q             (w_park_q),
    .w_size               (w_op_q.size),
    .w_offset             (w_op_q.offset)
);
