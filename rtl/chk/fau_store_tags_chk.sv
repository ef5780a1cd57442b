module fau_store_tags_chk
  import fau_pkg::*;
#(
    parameter int unsigned NUM_LOCS = NUM_SETS * NUM_WAYS
) (
    input logic clk,
    input logic rst_n,

    input logic                              alu_wr_valid,
    input fau_loc_t                          alu_wr_loc,
    input fau_alu_occ_t [ALU_OCC_STAGES-1:0] alu_occ,
    input logic                              install_valid,
    input fau_loc_t                          install_loc,
    input logic         [    LINE_TAG_W-1:0] install_tag,
    input logic         [    LINE_TAG_W-1:0] lte_tag_q    [NUM_LTE],
    input logic         [      NUM_LOCS-1:0] valid_q,
    input logic         [      NUM_LOCS-1:0] dirty_q,
    input logic         [      NUM_LOCS-1:0] pinned_q,
    input logic         [      NUM_LOCS-1:0] evicting_q,
    input logic                              watch_valid,
    input fau_loc_t                          watch_loc,
    input logic         [      NUM_LOCS-1:0] watched_q,
    input logic         [         SET_W-1:0] query_set,
    input logic         [      NUM_WAYS-1:0] query_partial
);

  // line tag of every way, kept from the installs
  logic [NUM_LOCS-1:0][LINE_TAG_W-1:0] loc_tag_q;

  always_ff @(posedge clk) begin
    if (install_valid) loc_tag_q[{install_loc.set, install_loc.way}] <= install_tag;
  end

  // the alu writes only a way that holds the line of the op's entry, pinned and not evicting
  a_alu_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_wr_valid |-> valid_q[{alu_wr_loc.set, alu_wr_loc.way}]
                     && pinned_q[{alu_wr_loc.set, alu_wr_loc.way}]
                     && !evicting_q[{alu_wr_loc.set, alu_wr_loc.way}]
                     && loc_tag_q[{alu_wr_loc.set, alu_wr_loc.way}] == lte_tag_q[alu_occ[3].lte]);

  // a line is never valid in two ways of its set
  function automatic logic line_twice(logic [NUM_LOCS-1:0] valid,
                                      logic [NUM_LOCS-1:0][LINE_TAG_W-1:0] tags);
    logic twice;
    twice = 1'b0;
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int a = 0; a < NUM_WAYS; a++) begin
        for (int b = a + 1; b < NUM_WAYS; b++) begin
          if (valid[s*NUM_WAYS+a] && valid[s*NUM_WAYS+b]
              && tags[s*NUM_WAYS+a] == tags[s*NUM_WAYS+b]) begin
            twice = 1'b1;
          end
        end
      end
    end
    return twice;
  endfunction

  a_line_in_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice(valid_q, loc_tag_q));

  // The synchronization unit does not hold back an unwatch for a park in stage W, so the
  // park's watch set must win over an unwatch, fill or invalidation of its cycle.
  logic [$clog2(NUM_LOCS)-1:0] watch_index_q;

  always_ff @(posedge clk) watch_index_q <= {watch_loc.set, watch_loc.way};

  a_watch_set_kept :
  assert property (@(posedge clk) disable iff (!rst_n) watch_valid |=> watched_q[watch_index_q]);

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
    .alu_occ(alu_occ),
    .install_valid(install_valid),
    .install_loc(install_loc),
    .install_tag(install_tag),
    .lte_tag_q(lte_tag_q),
    .valid_q(valid_q),
    .dirty_q(dirty_q),
    .pinned_q(pinned_q),
    .evicting_q(evicting_q),
    .watch_valid(watch_valid),
    .watch_loc(watch_loc),
    .watched_q(watched_q),
    .query_set(query_set),
    .query_partial(query_partial)
);
