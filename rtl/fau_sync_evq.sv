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
    input  logic          loss_take,
    input  fau_loc_t      loss_take_loc,
    input  logic          loss_apply,
    output logic          loss_wait,
    output logic          head_valid,
    output logic          head_lost,
    output logic          head_before_loss,
    output fau_sync_evt_t head_evt,
    input  logic          pop,
    input  fau_loc_t      park_query_loc,
    output logic          park_query_hit,
    output logic          throttle
);

  fau_sync_evt_t             evt_q        [DEPTH];
  logic          [DEPTH-1:0] busy_q;
  logic          [DEPTH-1:0] lost_q;
  logic          [DEPTH-1:0] park_slot;
  logic          [DEPTH-1:0] loss_park_q;
  logic          [DEPTH-1:0] loss_write_q;
  logic          [DEPTH-1:0] take_park;
  logic          [DEPTH-1:0] take_write;
  logic          [PTR_W-1:0] wr_ptr_q;
  logic          [PTR_W-1:0] rd_ptr_q;
  logic          [CNT_W-1:0] count_q;
  logic                      throttle_q;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign head_valid = (count_q != '0);
  assign head_evt = evt_q[rd_ptr_q];
  assign head_lost = lost_q[rd_ptr_q];

  // events of the lost location queued before the loss was taken
  assign head_before_loss = loss_park_q[rd_ptr_q] || loss_write_q[rd_ptr_q];
  assign loss_wait = (loss_write_q != '0);
  assign throttle = throttle_q;

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      park_slot[slot] = busy_q[slot] && (evt_q[slot].kind == EV_PARK);
    end
  end

  // events of the location of a loss taken now, the one written in this cycle included,
  // because it was sent before the loss
  always_comb begin
    logic     queued;
    fau_loc_t loc;
    fau_evt_e kind;
    for (int slot = 0; slot < DEPTH; slot++) begin
      queued = busy_q[slot];
      loc    = evt_q[slot].loc;
      kind   = evt_q[slot].kind;
      if (alu_evt_valid && (wr_ptr_q == PTR_W'(slot))) begin
        queued = 1'b1;
        loc    = alu_evt.loc;
        kind   = alu_evt.kind;
      end
      take_park[slot]  = queued && (loc == loss_take_loc) && (kind == EV_PARK);
      take_write[slot] = queued && (loc == loss_take_loc) && (kind == EV_WRITE);
    end
  end

  always_ff @(posedge clk) begin
    if (alu_evt_valid) evt_q[wr_ptr_q] <= alu_evt;
  end

  // A taken loss marks the parks and writes of its location queued before it. It waits for
  // those writes, and once it applies, the parks still queued are answered as lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= '0;
      lost_q       <= '0;
      loss_park_q  <= '0;
      loss_write_q <= '0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      throttle_q   <= 1'b0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (loss_apply && loss_park_q[slot]) lost_q[slot] <= 1'b1;
      end
      if (loss_take) begin
        loss_park_q  <= take_park;
        loss_write_q <= take_write;
      end else if (loss_apply) begin
        loss_park_q <= '0;
      end
      if (pop) begin
        loss_park_q[rd_ptr_q]  <= 1'b0;
        loss_write_q[rd_ptr_q] <= 1'b0;
        busy_q[rd_ptr_q]       <= 1'b0;
        rd_ptr_q               <= next_ptr(rd_ptr_q);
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

endmodule
