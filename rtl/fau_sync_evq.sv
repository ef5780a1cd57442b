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
    input  logic          loss_valid_q,
    input  fau_loc_t      loss_loc_q,
    output logic          loss_now,
    output logic          head_valid,
    output logic          head_recheck,
    output logic          head_resolve,
    output fau_sync_evt_t head_evt,
    input  logic          pop,
    input  fau_loc_t      park_query_loc,
    output logic          park_query_hit,
    output logic          throttle
);

  fau_sync_evt_t             evt_q          [DEPTH];
  logic          [DEPTH-1:0] busy_q;
  logic          [DEPTH-1:0] recheck_q;
  logic          [DEPTH-1:0] resolve_q;
  logic          [DEPTH-1:0] park_slot;
  logic          [DEPTH-1:0] loss_park;
  logic          [DEPTH-1:0] loss_write;
  logic          [DEPTH-1:0] loss_recheck;
  logic          [DEPTH-1:0] loss_resolve;
  logic                      loss_write_any;
  logic          [PTR_W-1:0] wr_ptr_q;
  logic          [PTR_W-1:0] rd_ptr_q;
  logic          [CNT_W-1:0] count_q;
  logic                      throttle_q;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [PTR_W-1:0] ptr_plus(logic [PTR_W-1:0] ptr, int unsigned offset);
    int unsigned sum;
    sum = int'(ptr) + offset;
    return PTR_W'((sum >= DEPTH) ? sum - DEPTH : sum);
  endfunction

  assign head_valid = (count_q != '0);
  assign head_evt   = evt_q[rd_ptr_q];
  assign throttle   = throttle_q;

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      park_slot[slot] = busy_q[slot] && (evt_q[slot].kind == EV_PARK);
    end
  end

  // A loss is marked one cycle after it was taken, so the events queued by then were sent before
  // it and those written now after it. Its waiters are answered when the youngest write of its
  // location leaves the queue, or at once when none is queued. Parks behind that write, or every
  // park when there is none, are answered RECHECK as they leave.
  always_comb begin
    logic [PTR_W-1:0] slot;
    logic [PTR_W-1:0] youngest;
    for (int index = 0; index < DEPTH; index++) begin
      loss_park[index]  = loss_valid_q && busy_q[index] && (evt_q[index].loc == loss_loc_q) &&
                          (evt_q[index].kind == EV_PARK);
      loss_write[index] = loss_valid_q && busy_q[index] && (evt_q[index].loc == loss_loc_q) &&
                          (evt_q[index].kind == EV_WRITE);
    end

    // oldest first from the head
    loss_write_any = 1'b0;
    youngest       = rd_ptr_q;
    loss_recheck   = '0;
    for (int age = 0; age < DEPTH; age++) begin
      slot = ptr_plus(rd_ptr_q, age);
      if (loss_write[slot]) begin
        loss_write_any = 1'b1;
        youngest       = slot;
        loss_recheck   = '0;
      end
      if (loss_park[slot]) loss_recheck[slot] = 1'b1;
    end

    loss_resolve = '0;
    if (loss_write_any) loss_resolve[youngest] = 1'b1;
  end

  assign loss_now     = loss_valid_q && !loss_write_any;
  assign head_recheck = recheck_q[rd_ptr_q] || loss_recheck[rd_ptr_q];
  assign head_resolve = resolve_q[rd_ptr_q] || loss_resolve[rd_ptr_q];

  always_ff @(posedge clk) begin
    if (alu_evt_valid) evt_q[wr_ptr_q] <= alu_evt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= '0;
      recheck_q  <= '0;
      resolve_q  <= '0;
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      throttle_q <= 1'b0;
    end else begin
      recheck_q <= recheck_q | loss_recheck;
      resolve_q <= resolve_q | loss_resolve;
      if (pop) begin
        recheck_q[rd_ptr_q] <= 1'b0;
        resolve_q[rd_ptr_q] <= 1'b0;
        busy_q[rd_ptr_q]    <= 1'b0;
        rd_ptr_q            <= next_ptr(rd_ptr_q);
      end
      if (alu_evt_valid) begin
        busy_q[wr_ptr_q]    <= 1'b1;
        recheck_q[wr_ptr_q] <= 1'b0;
        resolve_q[wr_ptr_q] <= 1'b0;
        wr_ptr_q            <= next_ptr(wr_ptr_q);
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

endmodule
