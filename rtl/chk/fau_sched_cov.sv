module fau_sched_cov
  import fau_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic        [NUM_LTE-1:0] free_vec,
    input logic        [NUM_LTE-1:0] lte_valid,
    input logic                      store_sched_lookup_res_valid,
    input fau_lookup_e               store_sched_lookup_kind,
    input logic                      store_sched_lookup_evicting
);

  localparam int unsigned RESERVED = NUM_LTE - 1;

  // every entry but the reserved one
  line_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) free_vec == '0);

  line_table_full_snoop_entry_taken :
  cover property (@(posedge clk) disable iff (!rst_n) free_vec == '0 && lte_valid[RESERVED]);

  snoop_to_evicting_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    store_sched_lookup_res_valid && store_sched_lookup_kind == LK_SNOOP
    && store_sched_lookup_evicting);

endmodule

bind fau_sched fau_sched_cov u_fau_sched_cov (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .free_vec                    (u_table.free_vec),
    .lte_valid                   (lte_valid),
    .store_sched_lookup_res_valid(store_sched_lookup_res_valid),
    .store_sched_lookup_kind     (store_sched_lookup_res.kind),
    .store_sched_lookup_evicting (store_sched_lookup_res.evicting)
);
