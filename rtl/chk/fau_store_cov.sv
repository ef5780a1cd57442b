module fau_store_cov
  import fau_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic     [   NUM_BANKS-1:0] refusal_hold,
    input logic     [NUM_PARTIALS-1:0] partial_valid,
    input fau_loc_t                    partial_loc            [NUM_PARTIALS],
    input logic                        victim_valid,
    input fau_loc_t                    victim_loc,
    input logic                        sched_store_snoop_valid,
    input fau_loc_t                    snoop_loc
);

  logic [NUM_PARTIALS-1:0] victim_partial;
  logic [NUM_PARTIALS-1:0] snoop_partial;

  always_comb begin
    for (int s = 0; s < NUM_PARTIALS; s++) begin
      victim_partial[s] = partial_valid[s] && partial_loc[s] == victim_loc;
      snoop_partial[s]  = partial_valid[s] && partial_loc[s] == snoop_loc;
    end
  end

  bank_hold :
  cover property (@(posedge clk) disable iff (!rst_n) refusal_hold != '0);

  every_partial_slot_taken :
  cover property (@(posedge clk) disable iff (!rst_n) partial_valid == '1);

  eviction_of_merged_line :
  cover property (@(posedge clk) disable iff (!rst_n) victim_valid && victim_partial != '0);

  snoop_of_merged_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    sched_store_snoop_valid && snoop_partial != '0);

endmodule

bind fau_store fau_store_cov u_fau_store_cov (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .refusal_hold           (u_banks.refusal_hold),
    .partial_valid          (u_partial.valid_q),
    .partial_loc            (u_partial.loc_q),
    .victim_valid           (victim_valid),
    .victim_loc             (victim_loc),
    .sched_store_snoop_valid(sched_store_snoop_valid),
    .snoop_loc              (sched_store_snoop.loc)
);
