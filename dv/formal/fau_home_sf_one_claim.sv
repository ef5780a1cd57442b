module fau_home_sf_one_claim
  import fau_home_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   table_sf_lookup_valid,
    input home_sf_lookup_t        table_sf_lookup,
    input logic                   table_sf_update_valid,
    input home_sf_update_t        table_sf_update,
    input logic [HOME_AGENTS-1:0] ingress_sweep_mask
);

  fau_home_sf_env u_env (
      .clk                  (clk),
      .rst_n                (rst_n),
      .table_sf_lookup_valid(table_sf_lookup_valid),
      .table_sf_lookup      (table_sf_lookup),
      .table_sf_update_valid(table_sf_update_valid),
      .table_sf_update      (table_sf_update),
      .ingress_sweep_mask   (ingress_sweep_mask)
  );

  logic      [    HOME_LTE-1:0]                  claim_valid;
  logic      [    HOME_LTE-1:0][ HOME_SET_W-1:0] claim_set;
  logic      [    HOME_LTE-1:0][ HOME_WAY_W-1:0] claim_way;
  logic                                          l2_claim;
  logic      [  HOME_LTE_W-1:0]                  l2_lte;
  logic      [  HOME_SET_W-1:0]                  l2_set;
  logic      [  HOME_WAY_W-1:0]                  l2_way;
  home_way_e                                     l2_kind;
  logic      [HOME_SF_WAYS-1:0]                  way_free;
  logic      [HOME_SF_WAYS-1:0]                  way_victim;
  logic      [HOME_SF_WAYS-1:0]                  way_hit;

  assign claim_valid = u_env.u_dut.u_claims.valid_q;
  assign claim_set   = u_env.u_dut.u_claims.set_q;
  assign claim_way   = u_env.u_dut.u_claims.way_q;
  assign l2_claim    = u_env.u_dut.l2_claim;
  assign l2_lte      = u_env.u_dut.l2_lte_q;
  assign l2_set      = u_env.u_dut.l2_set;
  assign l2_way      = u_env.u_dut.l2_way;
  assign l2_kind     = u_env.u_dut.l2_kind;
  assign way_free    = u_env.u_dut.way_free;
  assign way_victim  = u_env.u_dut.way_victim;
  assign way_hit     = u_env.u_dut.way_hit;

  // checks
  always_comb begin
    if (rst_n) begin
      // at most one claim per set and way
      for (int e = 0; e < HOME_LTE; e++) begin
        for (int f = e + 1; f < HOME_LTE; f++) begin
          if (claim_valid[e] && claim_valid[f])
            assert ((claim_set[e] != claim_set[f]) || (claim_way[e] != claim_way[f]));
        end
      end

      // a new claim takes a way that no other entry holds
      if (l2_claim) begin
        for (int e = 0; e < HOME_LTE; e++) begin
          if (claim_valid[e] && (HOME_LTE_W'(e) != l2_lte))
            assert ((claim_set[e] != l2_set) || (claim_way[e] != l2_way));
        end
      end

      // the chosen way is of the kind reported
      if (l2_claim && (l2_kind == HOME_WAY_FREE)) assert (way_free[l2_way]);
      if (l2_claim && (l2_kind == HOME_WAY_VICTIM)) assert (way_victim[l2_way]);
      if (l2_claim && (l2_kind == HOME_WAY_HIT)) assert (way_hit[l2_way]);
    end
  end

endmodule
