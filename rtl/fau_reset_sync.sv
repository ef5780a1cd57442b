module fau_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [STAGES-1:0] sync_q;

  // Both edges of rst_n pass the stages, and these flops have no reset of their own. The block
  // then enters reset just after a rising edge of clk, like any other change of its outputs,
  // and clk must run while rst_n is asserted.
  always_ff @(posedge clk) begin
    sync_q <= {sync_q[STAGES-2:0], rst_n};
  end

  assign rst_sync_n = sync_q[STAGES-1];

endmodule
