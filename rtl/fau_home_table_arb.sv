module fau_home_table_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] gnt
);

  // Grants as fau_rr_arb does. The lowest request is found with a prefix OR of log depth,
  // because the borrow chain of a subtraction grows with the 64 entries of the line table.
  function automatic logic [N-1:0] below(logic [N-1:0] vector);
    logic [N-1:0] seen;
    seen = vector << 1;
    for (int shift = 1; shift < N; shift = shift * 2) seen = seen | (seen << shift);
    return seen;
  endfunction

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req & mask_q;
  assign masked_gnt = masked_req & ~below(masked_req);
  assign plain_gnt  = req & ~below(req);
  assign gnt        = (masked_req != '0) ? masked_gnt : plain_gnt;

  // requests above the last grant go first next time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask_q <= '1;
    else if (advance && (gnt != '0)) mask_q <= below(gnt);
  end

endmodule
