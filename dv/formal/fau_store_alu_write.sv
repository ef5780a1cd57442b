module fau_store_alu_write
  import fau_pkg::*;
#(
    parameter int unsigned NUM_LOCS = NUM_SETS * NUM_WAYS
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    alu_wr_valid,
    input fau_loc_t                                alu_wr_loc,
    input logic     [  LINE_W-1:0]                 alu_wr_line,
    input logic     [NUM_LOCS-1:0][LINE_TAG_W-1:0] loc_tag,
    input logic     [NUM_LOCS-1:0]                 valid_q,
    input logic     [NUM_LOCS-1:0]                 pinned_q,
    input logic     [NUM_LOCS-1:0]                 evicting_q
);

  function automatic logic [SET_W+WAY_W-1:0] index_of(fau_loc_t loc);
    return {loc.set, loc.way};
  endfunction

  // the written way holds the line of the op's entry, pinned and not evicting
  always_comb begin
    if (rst_n && alu_wr_valid) begin
      assert (valid_q[index_of(
          alu_wr_loc
      )] && pinned_q[index_of(
          alu_wr_loc
      )] && !evicting_q[index_of(
          alu_wr_loc
      )]);
      assert (alu_wr_loc.set == fau_set_of(
          alu_wr_line
      ) && loc_tag[index_of(
          alu_wr_loc
      )] == fau_tag_of(
          alu_wr_line
      ));
    end
  end

endmodule

bind fau_store_env fau_store_alu_write u_alu_write (
    .clk         (clk),
    .rst_n       (rst_n),
    .alu_wr_valid(alu_wr_valid),
    .alu_wr_loc  (alu_wr_loc),
    .alu_wr_line (alu_wr_line),
    .loc_tag     (loc_tag),
    .valid_q     (loc_valid),
    .pinned_q    (loc_pinned),
    .evicting_q  (loc_evicting)
);
