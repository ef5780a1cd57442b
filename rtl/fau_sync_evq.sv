module fau_sync_evq
  import fau_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned THROTTLE_AT = 6,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          alu_evt_valid,
    input  fau_sync_evt_t alu_evt,
    input  logic          loss_valid,
    input  fau_loc_t      loss_loc,
    output logic          head_valid,
    output logic          head_loss,
    output fau_sync_evt_t head_evt,
    input  logic          pop,
    input  fau_loc_t      park_query_loc,
    output logic          park_query_hit,
    output logic          throttle
);

  fau_sync_evt_t             evt_q      [DEPTH];
  logic                      loss_q     [DEPTH];
  logic          [DEPTH-1:0] busy_q;
  logic          [PTR_W-1:0] wr_ptr_q;
  logic          [PTR_W-1:0] rd_ptr_q;
  logic          [CNT_W-1:0] count_q;
  logic          [PTR_W-1:0] second_ptr;
  logic          [      1:0] push_count;
  fau_sync_evt_t             loss_evt;
  logic                      throttle_q;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign head_valid = (count_q != '0);
  assign head_evt   = evt_q[rd_ptr_q];
  assign head_loss  = loss_q[rd_ptr_q];
  assign throttle   = throttle_q;
  assign second_ptr = alu_evt_valid ? next_ptr(wr_ptr_q) : wr_ptr_q;
  assign push_count = 2'(alu_evt_valid) + 2'(loss_valid);

  always_comb begin
    loss_evt      = '0;
    loss_evt.kind = EV_WRITE;
    loss_evt.loc  = loss_loc;
  end

  // alu event first when both arrive in one cycle
  always_ff @(posedge clk) begin
    if (alu_evt_valid) begin
      evt_q[wr_ptr_q]  <= alu_evt;
      loss_q[wr_ptr_q] <= 1'b0;
    end
    if (loss_valid) begin
      evt_q[second_ptr]  <= loss_evt;
      loss_q[second_ptr] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= '0;
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      throttle_q <= 1'b0;
    end else begin
      if (pop) begin
        busy_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q         <= next_ptr(rd_ptr_q);
      end
      if (alu_evt_valid) busy_q[wr_ptr_q] <= 1'b1;
      if (loss_valid) busy_q[second_ptr] <= 1'b1;
      if (push_count != '0) begin
        wr_ptr_q <= (push_count == 2'd2) ? next_ptr(second_ptr) : next_ptr(wr_ptr_q);
      end
      count_q    <= count_q + CNT_W'(push_count) - CNT_W'(pop);
      throttle_q <= (count_q + CNT_W'(push_count) >= CNT_W'(THROTTLE_AT));
    end
  end

  // parks still queued keep their line watched
  always_comb begin
    park_query_hit = 1'b0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (busy_q[slot] && !loss_q[slot] && evt_q[slot].kind == EV_PARK &&
          evt_q[slot].loc == park_query_loc) begin
        park_query_hit = 1'b1;
      end
    end
  end

endmodule
