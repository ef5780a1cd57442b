module fau_store_tags_chk
  import fau_pkg::*;
#(
    parameter int unsigned NUM_LOCS = NUM_SETS * NUM_WAYS
) (
    input logic clk,
    input logic rst_n,

    input logic                    alu_wr_valid,
    input fau_loc_t                alu_wr_loc,
    input logic     [NUM_LOCS-1:0] valid_q,
    input logic     [NUM_LOCS-1:0] dirty_q,
    input logic     [NUM_LOCS-1:0] evicting_q,
    input logic     [   SET_W-1:0] query_set,
    input logic     [NUM_WAYS-1:0] query_partial
);

  // executes only on owned lines
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_wr_valid |-> valid_q[{alu_wr_loc.set, alu_wr_loc.way}]
                     && !evicting_q[{alu_wr_loc.set, alu_wr_loc.way}]);

  // a line with a partial is written back dirty
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_partial
    assert property (@(posedge clk) disable iff (!rst_n)
      query_partial[w] |-> valid_q[{query_set, WAY_W'(w)}] && dirty_q[{query_set, WAY_W'(w)}]);
  end

endmodule

bind fau_store_tags fau_store_tags_chk u_store_tags_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alu_wr_valid(alu_wr_valid),
    .alu_wr_loc(alu_wr_loc),
    .valid_q(valid_q),
    .dirty_q(dirty_q),
    .evicting_q(evicting_q),
    .query_set(query_set),
    .query_partial(query_partial)
);
