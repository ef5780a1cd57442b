module fau_home_sf_wait_equiv
  import fau_home_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   issue_ready,
    input logic [ HOME_LTE_W-1:0] compare_lte,
    input logic [HOME_LINE_W-1:0] compare_line,
    input logic                   compare_alloc,
    input logic                   compare_waiter,
    input logic                   compare_replay,
    input logic                   compare_join,
    input logic                   compare_done,
    input logic                   compare_fail,
    input logic                   free_valid,
    input logic [ HOME_SET_W-1:0] free_set
);

  logic                   design_issue_valid;
  logic                   mutant_issue_valid;
  logic [ HOME_LTE_W-1:0] design_issue_lte;
  logic [ HOME_LTE_W-1:0] mutant_issue_lte;
  logic [HOME_LINE_W-1:0] design_issue_line;
  logic [HOME_LINE_W-1:0] mutant_issue_line;
  logic                   design_issue_alloc;
  logic                   mutant_issue_alloc;
  logic                   design_issue_waiter;
  logic                   mutant_issue_waiter;
  logic                   design_compare_waiters;
  logic                   mutant_compare_waiters;
  logic                   outcome;
  logic [   HOME_LTE-1:0] pending_q;
  logic                   started_q = 1'b0;

  fau_home_sf_wait u_design (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue_ready    (issue_ready),
      .issue_valid    (design_issue_valid),
      .issue_lte      (design_issue_lte),
      .issue_line     (design_issue_line),
      .issue_alloc    (design_issue_alloc),
      .issue_waiter   (design_issue_waiter),
      .compare_lte    (compare_lte),
      .compare_line   (compare_line),
      .compare_alloc  (compare_alloc),
      .compare_waiter (compare_waiter),
      .compare_waiters(design_compare_waiters),
      .compare_replay (compare_replay),
      .compare_join   (compare_join),
      .compare_done   (compare_done),
      .compare_fail   (compare_fail),
      .free_valid     (free_valid),
      .free_set       (free_set)
  );

  fau_home_sf_wait_mutant u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue_ready    (issue_ready),
      .issue_valid    (mutant_issue_valid),
      .issue_lte      (mutant_issue_lte),
      .issue_line     (mutant_issue_line),
      .issue_alloc    (mutant_issue_alloc),
      .issue_waiter   (mutant_issue_waiter),
      .compare_lte    (compare_lte),
      .compare_line   (compare_line),
      .compare_alloc  (compare_alloc),
      .compare_waiter (compare_waiter),
      .compare_waiters(mutant_compare_waiters),
      .compare_replay (compare_replay),
      .compare_join   (compare_join),
      .compare_done   (compare_done),
      .compare_fail   (compare_fail),
      .free_valid     (free_valid),
      .free_set       (free_set)
  );

  // reset in the first cycle, free afterwards
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // waiter lookups in flight, by entry
  assign outcome = compare_replay || compare_join || compare_done || compare_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      if (design_issue_valid && design_issue_waiter) pending_q[design_issue_lte] <= 1'b1;
      if (outcome && compare_waiter) pending_q[compare_lte] <= 1'b0;
    end
  end

  // what fau_home_sf guarantees
  // A flagged outcome follows a waiter issue of its entry, once per issue. The clear wins over an
  // issue of the same entry in its cycle, which the filter never shows because the line table
  // keeps one lookup of an entry in the filter.
  always_comb begin
    if (rst_n && outcome && compare_waiter) assume (pending_q[compare_lte]);
  end

  // equal state, a slot's flag while it is valid or its waiter is in flight
  always_comb begin
    if (rst_n) begin
      assert (u_design.valid_q == u_mutant.valid_q);
      assert (u_design.head_q == u_mutant.head_q);
      assert (u_design.woken_q == u_mutant.woken_q);
      assert (u_design.busy_q == u_mutant.busy_q);
      assert (u_design.linked_q == u_mutant.linked_q);
      assert (u_design.u_issue_arb.mask_q == u_mutant.u_issue_arb.mask_q);
      for (int e = 0; e < HOME_LTE; e++) begin
        if (u_design.valid_q[e] || pending_q[e]) assert (u_design.wait_q[e] == u_mutant.wait_q[e]);
        if (u_design.valid_q[e]) begin
          assert (u_design.line_q[e] == u_mutant.line_q[e]);
          assert (u_design.alloc_q[e] == u_mutant.alloc_q[e]);
        end
        if (u_design.linked_q[e]) assert (u_design.next_q[e] == u_mutant.next_q[e]);
      end
    end
  end

  // every output, the issued lookup while issue_valid is high
  always_comb begin
    if (rst_n) begin
      assert (design_issue_valid == mutant_issue_valid);
      assert (design_issue_lte == mutant_issue_lte);
      if (design_issue_valid) begin
        assert (design_issue_line == mutant_issue_line);
        assert (design_issue_alloc == mutant_issue_alloc);
        assert (design_issue_waiter == mutant_issue_waiter);
      end
      assert (design_compare_waiters == mutant_compare_waiters);
    end
  end

endmodule
