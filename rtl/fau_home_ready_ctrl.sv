module fau_home_ready_ctrl
  import fau_home_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,
    output logic home_ready
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned COUNT_LAST = HOME_READY_DELAY - SYNC_STAGES - 1;
  localparam int unsigned COUNT_W = $clog2(COUNT_LAST + 1);

  logic [COUNT_W-1:0] delay_q;
  logic               delay_done;

  fau_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // the synchronizer stages count towards the delay, and the output flop adds the last cycle
  assign delay_done = (delay_q == COUNT_W'(COUNT_LAST));

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) delay_q <= '0;
    else if (!delay_done) delay_q <= delay_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) home_ready <= 1'b0;
    else if (delay_done) home_ready <= 1'b1;
  end

endmodule
