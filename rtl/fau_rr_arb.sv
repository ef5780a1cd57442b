module fau_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] gnt
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req & mask_q;
  assign masked_gnt = masked_req & ~(masked_req - 1'b1);
  assign plain_gnt  = req & ~(req - 1'b1);
  assign gnt        = (masked_req != '0) ? masked_gnt : plain_gnt;

  // requests above the last grant go first next time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask_q <= '1;
    else if (advance && (gnt != '0)) mask_q <= ~((gnt << 1) - 1'b1);
  end

endmodule
