module fau_home_table_cam
  import fau_home_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [HOME_LTE-1:0]                  lte_active,
    input logic [HOME_LTE-1:0][HOME_LINE_W-1:0] lte_line,

    input logic                   search_load,
    input logic [HOME_LINE_W-1:0] search_line,
    input logic                   search_hold,

    input logic                   alloc_valid,
    input logic [ HOME_LTE_W-1:0] alloc_lte,
    input logic [HOME_LINE_W-1:0] alloc_line,

    output logic [HOME_LTE-1:0] match,
    output logic                hit
);

  logic [HOME_LINE_W-1:0] key_q;
  logic [   HOME_LTE-1:0] match_q;
  logic [   HOME_LTE-1:0] compare;
  logic                   alloc_hit;

  always_comb begin
    for (int i = 0; i < HOME_LTE; i++) begin
      compare[i] = lte_active[i] && (lte_line[i] == search_line);
    end
  end

  // the registered compare misses entries retired or allocated since, so both are patched here
  assign alloc_hit = alloc_valid && (alloc_line == key_q);
  assign match = (match_q & lte_active) | (alloc_hit ? (HOME_LTE'(1) << alloc_lte) : '0);

  // any match without the decode of the allocated index, for the allocation decision
  assign hit = ((match_q & lte_active) != '0) || alloc_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q   <= '0;
      match_q <= '0;
    end else if (search_load) begin
      key_q   <= search_line;
      match_q <= compare;
    end else if (search_hold) begin
      match_q <= match;
    end
  end

endmodule
