module fau_sync_evq
  import fau_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned THROTTLE_AT = 10,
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
    output logic          head_lost,
    output fau_sync_evt_t head_evt,
    input  logic          pop,
    input  fau_loc_t      park_query_loc,
    output logic          park_query_hit,
    input  fau_loc_t      write_query_loc,
    output logic          write_query_hit,
    output logic          throttle
);

  fau_sync_evt_t             evt_q      [DEPTH];
  logic          [DEPTH-1:0] busy_q;
  logic          [DEPTH-1:0] lost_q;
  logic          [DEPTH-1:0] park_slot;
  logic          [DEPTH-1:0] write_slot;
  logic          [PTR_W-1:0] wr_ptr_q;
  logic          [PTR_W-1:0] rd_ptr_q;
  logic          [CNT_W-1:0] count_q;
  logic                      throttle_q;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign head_valid = (count_q != '0);
  assign head_evt   = evt_q[rd_ptr_q];
  assign head_lost  = lost_q[rd_ptr_q];
  assign throttle   = throttle_q;

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      park_slot[slot]  = busy_q[slot] && (evt_q[slot].kind == EV_PARK);
      write_slot[slot] = busy_q[slot] && (evt_q[slot].kind == EV_WRITE);
    end
  end

  always_ff @(posedge clk) begin
    if (alu_evt_valid) evt_q[wr_ptr_q] <= alu_evt;
  end

  // a loss marks the parks still queued for its location
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= '0;
      lost_q     <= '0;
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      throttle_q <= 1'b0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (loss_valid && park_slot[slot] && (evt_q[slot].loc == loss_loc)) lost_q[slot] <= 1'b1;
      end
      if (pop) begin
        busy_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q         <= next_ptr(rd_ptr_q);
      end
      if (alu_evt_valid) begin
        busy_q[wr_ptr_q] <= 1'b1;
        lost_q[wr_ptr_q] <= 1'b0;
        wr_ptr_q         <= next_ptr(wr_ptr_q);
      end
      count_q    <= count_q + CNT_W'(alu_evt_valid) - CNT_W'(pop);
      throttle_q <= (count_q + CNT_W'(alu_evt_valid) >= CNT_W'(THROTTLE_AT));
    end
  end

  // parks still queued keep their line watched
  always_comb begin
    park_query_hit = 1'b0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (park_slot[slot] && evt_q[slot].loc == park_query_loc) park_query_hit = 1'b1;
    end
  end

  // writes still queued for a lost line
  always_comb begin
    write_query_hit = 1'b0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (write_slot[slot] && evt_q[slot].loc == write_query_loc) write_query_hit = 1'b1;
    end
  end

endmodule
