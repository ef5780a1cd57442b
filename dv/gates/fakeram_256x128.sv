module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] mem_q[256];

  // an unknown enable or address spoils what it may have touched, so X from an unknown state is not hidden
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= $isunknown(addr_in) ? 'x : mem_q[addr_in];
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        for (int row = 0; row < 256; row++) mem_q[row] <= 'x;
      end
      if (we_in !== 1'b1) rd_out <= 'x;
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
    end
  end

endmodule
