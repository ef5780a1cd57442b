module fau_ready_ctrl
  import fau_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,
    output logic fau_ready
);

  localparam int unsigned CNT_W = $clog2(READY_DELAY);

  logic [CNT_W-1:0] delay_q;
  logic             delay_done;

  fau_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // the count stops one short of the delay because the output flop adds the last cycle
  assign delay_done = (delay_q == CNT_W'(READY_DELAY - 1));

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) delay_q <= '0;
    else if (!delay_done) delay_q <= delay_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) fau_ready <= 1'b0;
    else if (delay_done) fau_ready <= 1'b1;
  end

endmodule
