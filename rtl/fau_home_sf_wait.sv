module fau_home_sf_wait
  import fau_home_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // issue of a parked lookup, ahead of new lookups
    input  logic                   issue_ready,
    output logic                   issue_valid,
    output logic [ HOME_LTE_W-1:0] issue_lte,
    output logic [HOME_LINE_W-1:0] issue_line,
    output logic                   issue_alloc,
    output logic                   issue_waiter,

    // lookup in the compare stage and its outcome
    input  logic [ HOME_LTE_W-1:0] compare_lte,
    input  logic [HOME_LINE_W-1:0] compare_line,
    input  logic                   compare_alloc,
    input  logic                   compare_waiter,
    output logic                   compare_waiters,
    input  logic                   compare_replay,
    input  logic                   compare_join,
    input  logic                   compare_done,
    input  logic                   compare_fail,

    // a way of this set was given back
    input logic                  free_valid,
    input logic [HOME_SET_W-1:0] free_set
);

  // one slot per line table entry, holding a replayed lookup or a waiter
  logic [  HOME_LTE-1:0]                  valid_q;
  logic [  HOME_LTE-1:0]                  wait_q;
  logic [  HOME_LTE-1:0]                  head_q;
  logic [  HOME_LTE-1:0]                  woken_q;
  logic [  HOME_LTE-1:0]                  busy_q;
  logic [  HOME_LTE-1:0]                  linked_q;
  logic [  HOME_LTE-1:0][ HOME_LTE_W-1:0] next_q;
  logic [  HOME_LTE-1:0][HOME_LINE_W-1:0] line_q;
  logic [  HOME_LTE-1:0]                  alloc_q;

  logic [  HOME_LTE-1:0]                  runnable;
  logic [  HOME_LTE-1:0]                  issue_gnt;
  logic [  HOME_LTE-1:0]                  compare_match;
  logic [  HOME_LTE-1:0]                  tail_match;
  logic [  HOME_LTE-1:0]                  free_match;
  logic [HOME_LTE_W-1:0]                  tail_lte;
  logic                                   successor_valid;
  logic [HOME_LTE_W-1:0]                  successor_lte;

  // runnable slots
  // The pick is made from flops alone and issue_ready only gates its effect, because the ready
  // depends on the update port and would otherwise run through the arbiter.
  always_comb begin
    for (int e = 0; e < HOME_LTE; e++) begin
      runnable[e] = valid_q[e] && !busy_q[e] && (!wait_q[e] || (head_q[e] && woken_q[e]));
    end
  end

  fau_rr_arb #(
      .N(HOME_LTE)
  ) u_issue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (runnable),
      .advance(issue_valid),
      .gnt    (issue_gnt)
  );

  always_comb begin
    issue_lte = '0;
    for (int e = 0; e < HOME_LTE; e++) begin
      if (issue_gnt[e]) issue_lte = HOME_LTE_W'(e);
    end
  end

  assign issue_valid  = (runnable != '0) && issue_ready;
  assign issue_line   = line_q[issue_lte];
  assign issue_alloc  = alloc_q[issue_lte];
  assign issue_waiter = wait_q[issue_lte];

  // waiters of the compared set
  always_comb begin
    for (int e = 0; e < HOME_LTE; e++) begin
      compare_match[e] = valid_q[e] && wait_q[e] &&
          (home_set(line_q[e]) == home_set(compare_line)) && (HOME_LTE_W'(e) != compare_lte);
      free_match[e] = valid_q[e] && wait_q[e] && head_q[e] && (home_set(line_q[e]) == free_set);
    end
  end

  assign compare_waiters = (compare_match != '0);

  // the joining lookup hangs behind the last waiter of its set
  always_comb begin
    tail_match = compare_match & ~linked_q;
    tail_lte   = '0;
    for (int e = 0; e < HOME_LTE; e++) begin
      if (tail_match[e]) tail_lte = HOME_LTE_W'(e);
    end
  end

  assign successor_valid = compare_done && compare_waiter && linked_q[compare_lte];
  assign successor_lte   = next_q[compare_lte];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      wait_q   <= '0;
      head_q   <= '0;
      woken_q  <= '0;
      busy_q   <= '0;
      linked_q <= '0;
    end else begin
      // issue
      for (int e = 0; e < HOME_LTE; e++) begin
        if (issue_ready && issue_gnt[e]) begin
          if (wait_q[e]) begin
            busy_q[e]  <= 1'b1;
            woken_q[e] <= 1'b0;
          end else begin
            valid_q[e] <= 1'b0;
          end
        end
      end

      // a freed way wakes the oldest waiter of its set
      for (int e = 0; e < HOME_LTE; e++) begin
        if (free_valid && free_match[e]) woken_q[e] <= 1'b1;
      end

      // compare outcome
      if (compare_replay) begin
        valid_q[compare_lte] <= 1'b1;
        busy_q[compare_lte]  <= 1'b0;
        if (compare_waiter) woken_q[compare_lte] <= 1'b1;
        else wait_q[compare_lte] <= 1'b0;
      end
      if (compare_fail) busy_q[compare_lte] <= 1'b0;
      if (compare_join) begin
        valid_q[compare_lte]  <= 1'b1;
        wait_q[compare_lte]   <= 1'b1;
        head_q[compare_lte]   <= !compare_waiters;
        woken_q[compare_lte]  <= 1'b0;
        busy_q[compare_lte]   <= 1'b0;
        linked_q[compare_lte] <= 1'b0;
        if (compare_waiters) linked_q[tail_lte] <= 1'b1;
      end
      if (compare_done && compare_waiter) begin
        valid_q[compare_lte]  <= 1'b0;
        wait_q[compare_lte]   <= 1'b0;
        head_q[compare_lte]   <= 1'b0;
        busy_q[compare_lte]   <= 1'b0;
        linked_q[compare_lte] <= 1'b0;
      end

      // the next waiter runs at once, because a second way freed while the head was in
      // flight would otherwise stay unused
      if (successor_valid) begin
        head_q[successor_lte]  <= 1'b1;
        woken_q[successor_lte] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (compare_replay || compare_join) begin
      line_q[compare_lte]  <= compare_line;
      alloc_q[compare_lte] <= compare_alloc;
    end
    if (compare_join && compare_waiters) next_q[tail_lte] <= compare_lte;
  end

endmodule
