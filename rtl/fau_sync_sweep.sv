module fau_sync_sweep
  import fau_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 park_valid,
    input  logic [ WAITER_W-1:0] park_waiter,
    input  logic [TIMEOUT_W-1:0] park_timeout,
    output logic                 park_allowed,
    output logic                 sweep_valid_q,
    output logic [ WAITER_W-1:0] sweep_waiter_q,
    output logic                 sweep_expired
);

  logic [  TIME_W-1:0] now_q;
  logic [WAITER_W-1:0] pointer_q;
  logic [  TIME_W-1:0] deadline_wdata;
  logic [  TIME_W-1:0] deadline_rdata;
  logic [  TIME_W-1:0] overdue;
  logic [WAITER_W-1:0] deadline_addr;
  logic [         1:0] skipped_q;

  // a park may take the port once in three cycles, so a full sweep takes at most 384 cycles
  assign park_allowed   = (skipped_q == '0);
  assign deadline_wdata = now_q + TIME_W'(park_timeout);
  assign deadline_addr  = park_valid ? park_waiter : pointer_q;

  fau_ram_1p #(
      .DEPTH(NUM_WAITERS),
      .WIDTH(TIME_W)
  ) u_deadline_ram (
      .clk  (clk),
      .ce   (1'b1),
      .we   (park_valid),
      .addr (deadline_addr),
      .wdata(deadline_wdata),
      .rdata(deadline_rdata)
  );

  // wrap-safe, deadlines lie less than 2^31 cycles ahead
  assign overdue       = now_q - deadline_rdata;
  assign sweep_expired = !overdue[TIME_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q          <= '0;
      pointer_q      <= '0;
      skipped_q      <= '0;
      sweep_valid_q  <= 1'b0;
      sweep_waiter_q <= '0;
    end else begin
      now_q         <= now_q + 1'b1;
      skipped_q     <= {skipped_q[0], park_valid};
      sweep_valid_q <= !park_valid;
      if (!park_valid) begin
        sweep_waiter_q <= pointer_q;
        pointer_q      <= pointer_q + 1'b1;
      end
    end
  end

endmodule
