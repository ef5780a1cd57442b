module fau_home_sf_wait_turn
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

  localparam int unsigned PASS_W = $clog2(HOME_LTE) + 1;

  logic                                issue_valid;
  logic [  HOME_LTE_W-1:0]             issue_lte;
  logic [ HOME_LINE_W-1:0]             issue_line;
  logic                                issue_alloc;
  logic                                issue_waiter;
  logic                                compare_waiters;

  logic                                started_q = 1'b0;
  logic [    HOME_LTE-1:0]             runnable;
  logic [    HOME_LTE-1:0]             grant;
  logic [    HOME_LTE-1:0]             mask;
  logic [    HOME_LTE-1:0][PASS_W-1:0] passed_q;
  logic [      PASS_W-1:0]             below;

  fau_home_sf_wait u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue_ready    (issue_ready),
      .issue_valid    (issue_valid),
      .issue_lte      (issue_lte),
      .issue_line     (issue_line),
      .issue_alloc    (issue_alloc),
      .issue_waiter   (issue_waiter),
      .compare_lte    (compare_lte),
      .compare_line   (compare_line),
      .compare_alloc  (compare_alloc),
      .compare_waiter (compare_waiter),
      .compare_waiters(compare_waiters),
      .compare_replay (compare_replay),
      .compare_join   (compare_join),
      .compare_done   (compare_done),
      .compare_fail   (compare_fail),
      .free_valid     (free_valid),
      .free_set       (free_set)
  );

  // reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // entries that can issue in this cycle, and the one that does
  assign runnable = issue_ready ? u_dut.runnable : '0;
  assign grant    = issue_ready ? u_dut.issue_gnt : '0;
  assign mask     = u_dut.u_issue_arb.mask_q;

  // issues of other entries while an entry stays runnable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int e = 0; e < HOME_LTE; e++) begin
        if (!runnable[e] || grant[e]) passed_q[e] <= '0;
        else passed_q[e] <= passed_q[e] + 1'b1;
      end
    end
  end

  // entries at or below the last grant
  always_comb begin
    below = '0;
    for (int e = 0; e < HOME_LTE; e++) below = below + PASS_W'(!mask[e]);
  end

  // checks
  always_comb begin
    if (rst_n) begin
      assert (issue_valid == (runnable != '0));
      if (issue_valid) assert (runnable[issue_lte] && ((grant & (grant - 1'b1)) == '0) && grant[issue_lte]);
      for (int e = 0; e < HOME_LTE; e++) assert (passed_q[e] <= PASS_W'(HOME_LTE - 1));
    end
  end

  // induction strengthening, the mask covers every entry above the last grant
  always_comb begin
    if (rst_n) begin
      assert (((mask << 1) & ~mask) == '0);
      for (int e = 0; e < HOME_LTE; e++) begin
        if (mask == '1) assert (passed_q[e] == '0);
        else if (mask[e]) assert (passed_q[e] + PASS_W'(e) + 1'b1 <= below + PASS_W'(HOME_LTE));
        else assert (passed_q[e] + PASS_W'(e) + 1'b1 <= below);
      end
    end
  end

endmodule
