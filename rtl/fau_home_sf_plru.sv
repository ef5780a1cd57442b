module fau_home_sf_plru
  import fau_home_pkg::*;
#(
    parameter int unsigned TREE_W = HOME_SF_WAYS - 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [HOME_SET_W-1:0] read_set,
    output logic [    TREE_W-1:0] read_tree,

    input logic                  write_valid,
    input logic [HOME_SET_W-1:0] write_set,
    input logic [    TREE_W-1:0] write_tree
);

  logic [HOME_SF_SETS-1:0][TREE_W-1:0] tree_q;

  // a write of the same set in this cycle is forwarded
  assign read_tree = (write_valid && (write_set == read_set)) ? write_tree : tree_q[read_set];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tree_q <= '0;
    else if (write_valid) tree_q[write_set] <= write_tree;
  end

endmodule
