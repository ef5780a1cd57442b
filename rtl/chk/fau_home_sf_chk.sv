module fau_home_sf_chk
  import fau_home_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            table_sf_lookup_valid,
    input home_sf_lookup_t table_sf_lookup,
    input logic            sf_table_lookup_ready,
    input logic            sf_table_result_valid,
    input home_way_e       sf_table_result_kind,
    input home_sf_state_e  sf_table_result_state,
    input logic            table_sf_update_valid,
    input home_sf_update_t table_sf_update,
    input logic            sf_table_update_ready,
    input logic            sf_ingress_sweep_done_valid,
    input logic            sf_regs_sweep_busy,
    input logic            sf_regs_init_done,

    input logic                                       l2_valid_q,
    input logic                                       l2_replay,
    input logic                                       l2_join,
    input logic                                       l2_fail,
    input logic                                       l2_done,
    input logic                                       l2_claim,
    input logic [   HOME_WAY_W-1:0]                   l2_way,
    input logic [ HOME_SF_WAYS-1:0]                   way_hit,
    input logic [ HOME_SF_WAYS-1:0]                   way_claimed,
    input logic [HOME_SF_BANKS-1:0]                   bank_read,
    input logic [HOME_SF_BANKS-1:0][HOME_SF_WAYS-1:0] bank_tag_write,
    input logic [HOME_SF_BANKS-1:0][HOME_SF_WAYS-1:0] bank_vec_write
);

  // line table side of the handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      table_sf_lookup_valid && !sf_table_lookup_ready |=>
      table_sf_lookup_valid && $stable(
      table_sf_lookup
  ))
  else $error("lookup changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      table_sf_update_valid && !sf_table_update_ready |=>
      table_sf_update_valid && $stable(
      table_sf_update
  ))
  else $error("update changed before it was taken");

  // clearing
  assert property (@(posedge clk) disable iff (!rst_n)
      !sf_regs_init_done |-> !sf_table_lookup_ready && !sf_table_update_ready)
  else $error("snoop filter ready while clearing");

  assert property (@(posedge clk) disable iff (!rst_n) sf_regs_init_done |=> sf_regs_init_done)
  else $error("clearing ran twice");

  assert property (@(posedge clk) disable iff (!rst_n)
      !sf_regs_init_done |-> !sf_table_result_valid && !sf_regs_sweep_busy)
  else $error("lookup or sweep while clearing");

  // compare stage
  assert property (@(posedge clk) disable iff (!rst_n) l2_valid_q |-> $onehot0(way_hit))
  else $error("a line is held in two ways of its set");

  assert property (@(posedge clk) disable iff (!rst_n) l2_valid_q |-> $onehot(
      {l2_replay, l2_join, l2_fail, l2_done}
  ))
  else $error("compare stage without exactly one outcome");

  assert property (@(posedge clk) disable iff (!rst_n) l2_claim |-> !way_claimed[l2_way])
  else $error("a way claimed by another entry was chosen");

  assert property (@(posedge clk) disable iff (!rst_n)
      sf_table_result_valid && (sf_table_result_kind == HOME_WAY_FREE) |->
      (sf_table_result_state == HOME_SF_INVALID))
  else $error("a free way came with holders");

  // one-port banks
  for (genvar b = 0; b < HOME_SF_BANKS; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        !(bank_read[b] && ((bank_tag_write[b] | bank_vec_write[b]) != '0)))
    else $error("bank %0d read and written in one cycle", b);
  end

  // sweep
  assert property (@(posedge clk) disable iff (!rst_n) sf_ingress_sweep_done_valid |-> $past(
      sf_regs_sweep_busy
  ) && !sf_regs_sweep_busy)
  else $error("sweep done without a sweep");

endmodule

bind fau_home_sf fau_home_sf_chk u_fau_home_sf_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .table_sf_lookup_valid      (table_sf_lookup_valid),
    .table_sf_lookup            (table_sf_lookup),
    .sf_table_lookup_ready      (sf_table_lookup_ready),
    .sf_table_result_valid      (sf_table_result_valid),
    .sf_table_result_kind       (sf_table_result.kind),
    .sf_table_result_state      (sf_table_result.entry.state),
    .table_sf_update_valid      (table_sf_update_valid),
    .table_sf_update            (table_sf_update),
    .sf_table_update_ready      (sf_table_update_ready),
    .sf_ingress_sweep_done_valid(sf_ingress_sweep_done_valid),
    .sf_regs_sweep_busy         (sf_regs_sweep_busy),
    .sf_regs_init_done          (sf_regs_init_done),
    .l2_valid_q                 (l2_valid_q),
    .l2_replay                  (l2_replay),
    .l2_join                    (l2_join),
    .l2_fail                    (l2_fail),
    .l2_done                    (l2_done),
    .l2_claim                   (l2_claim),
    .l2_way                     (l2_way),
    .way_hit                    (way_hit),
    .way_claimed                (way_claimed),
    .bank_read                  (bank_read),
    .bank_tag_write             (bank_tag_write),
    .bank_vec_write             (bank_vec_write)
);
