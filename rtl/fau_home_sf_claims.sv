module fau_home_sf_claims
  import fau_home_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // compare stage query
    input  logic [  HOME_SET_W-1:0] lookup_set,
    input  logic [  HOME_LTE_W-1:0] lookup_lte,
    output logic [HOME_SF_WAYS-1:0] lookup_claimed,

    // claim from the compare stage
    input logic                  claim_valid,
    input logic [HOME_LTE_W-1:0] claim_lte,
    input logic [HOME_SET_W-1:0] claim_set,
    input logic [HOME_WAY_W-1:0] claim_way,

    // release from an update
    input logic                  release_valid,
    input logic [HOME_LTE_W-1:0] release_lte
);

  logic [HOME_LTE-1:0]                 valid_q;
  logic [HOME_LTE-1:0][HOME_SET_W-1:0] set_q;
  logic [HOME_LTE-1:0][HOME_WAY_W-1:0] way_q;

  // claims of other entries on the compared set
  always_comb begin
    lookup_claimed = '0;
    for (int e = 0; e < HOME_LTE; e++) begin
      if (valid_q[e] && (set_q[e] == lookup_set) && (HOME_LTE_W'(e) != lookup_lte)) begin
        lookup_claimed[way_q[e]] = 1'b1;
      end
    end
  end

  // a claim made in the same cycle as its own release wins, as it is the newer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      if (release_valid) valid_q[release_lte] <= 1'b0;
      if (claim_valid) valid_q[claim_lte] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (claim_valid) begin
      set_q[claim_lte] <= claim_set;
      way_q[claim_lte] <= claim_way;
    end
  end

endmodule
