module fau_home_sf_waiters
  import fau_home_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   table_sf_lookup_valid,
    input home_sf_lookup_t        table_sf_lookup,
    input logic                   table_sf_update_valid,
    input home_sf_update_t        table_sf_update,
    input logic [HOME_AGENTS-1:0] ingress_sweep_mask
);

  fau_home_sf_env u_env (
      .clk                  (clk),
      .rst_n                (rst_n),
      .table_sf_lookup_valid(table_sf_lookup_valid),
      .table_sf_lookup      (table_sf_lookup),
      .table_sf_update_valid(table_sf_update_valid),
      .table_sf_update      (table_sf_update),
      .ingress_sweep_mask   (ingress_sweep_mask)
  );

  logic            [HOME_LTE-1:0][         2:0] places;
  logic                                         result_valid;
  home_sf_result_t                              result;
  logic                                         result_join;
  logic            [HOME_LTE-1:0]               waiting;

  assign result_valid = u_env.sf_table_result_valid;
  assign result       = u_env.sf_table_result;
  assign result_join  = result_valid && !u_env.result_final;

  // joined and not given its way in this cycle
  always_comb begin
    for (int e = 0; e < HOME_LTE; e++) begin
      waiting[e] = u_env.joined_q[e] && !(u_env.result_final && (result.lte == HOME_LTE_W'(e)));
    end
  end

  // places where an open lookup can be
  always_comb begin
    for (int e = 0; e < HOME_LTE; e++) begin
      places[e] = 3'(u_env.u_dut.l0_valid_q && (u_env.u_dut.l0_q.lte == HOME_LTE_W'(e)))
          + 3'(u_env.u_dut.l1_valid_q && (u_env.u_dut.l1_lte_q == HOME_LTE_W'(e)))
          + 3'(u_env.u_dut.park_valid_q && (u_env.u_dut.park_q.lte == HOME_LTE_W'(e)))
          + 3'(u_env.u_dut.l2_valid_q && (u_env.u_dut.l2_lte_q == HOME_LTE_W'(e)))
          + 3'(u_env.result_final && (result.lte == HOME_LTE_W'(e)))
          + 3'(u_env.u_dut.u_wait.valid_q[e] && !u_env.u_dut.u_wait.busy_q[e]);
    end
  end

  // checks
  always_comb begin
    if (rst_n) begin
      if (result_valid) assert (u_env.open_q[result.lte]);

      // an open lookup is in exactly one place, and a waiter stays on the list
      for (int e = 0; e < HOME_LTE; e++) begin
        assert (places[e] == 3'(u_env.open_q[e]));
        if (waiting[e]) assert (u_env.u_dut.u_wait.valid_q[e] && u_env.u_dut.u_wait.wait_q[e]);
      end
    end
  end

  // induction strengthening
  always_comb begin
    if (rst_n) begin
      if (u_env.u_dut.l0_valid_q) begin
        assert (u_env.u_dut.l0_q.line == u_env.line_q[u_env.u_dut.l0_q.lte]);
        assert (u_env.u_dut.l0_q.alloc == u_env.alloc_q[u_env.u_dut.l0_q.lte]);
        assert (!u_env.joined_q[u_env.u_dut.l0_q.lte]);
      end
      if (u_env.u_dut.park_valid_q) begin
        assert (u_env.u_dut.park_q.line == u_env.line_q[u_env.u_dut.park_q.lte]);
        assert (u_env.u_dut.park_q.alloc == u_env.alloc_q[u_env.u_dut.park_q.lte]);
        assert (u_env.u_dut.park_waiter_q == u_env.u_dut.u_wait.busy_q[u_env.u_dut.park_q.lte]);
      end
      if (u_env.u_dut.l1_valid_q) begin
        assert (u_env.u_dut.l1_line_q == u_env.line_q[u_env.u_dut.l1_lte_q]);
        assert (u_env.u_dut.l1_alloc_q == u_env.alloc_q[u_env.u_dut.l1_lte_q]);
        assert (u_env.u_dut.l1_waiter_q == u_env.u_dut.u_wait.busy_q[u_env.u_dut.l1_lte_q]);
      end
      if (u_env.u_dut.l2_valid_q) begin
        assert (u_env.u_dut.l2_line_q == u_env.line_q[u_env.u_dut.l2_lte_q]);
        assert (u_env.u_dut.l2_alloc_q == u_env.alloc_q[u_env.u_dut.l2_lte_q]);
        assert (u_env.u_dut.l2_waiter_q == u_env.u_dut.u_wait.busy_q[u_env.u_dut.l2_lte_q]);
      end
      if (result_valid) assert (result.kind != HOME_WAY_NONE || !result_join ||
          u_env.u_dut.u_wait.wait_q[result.lte]);
      for (int e = 0; e < HOME_LTE; e++) begin
        if (u_env.u_dut.u_wait.valid_q[e]) begin
          assert (u_env.u_dut.u_wait.line_q[e] == u_env.line_q[e]);
          assert (u_env.u_dut.u_wait.alloc_q[e] == u_env.alloc_q[e]);
          assert (u_env.open_q[e]);
        end
        if (u_env.u_dut.u_wait.busy_q[e]) begin
          assert (u_env.u_dut.u_wait.valid_q[e] && u_env.u_dut.u_wait.wait_q[e]);
          assert ((u_env.u_dut.park_valid_q && (u_env.u_dut.park_q.lte == HOME_LTE_W'(e))) ||
                  (u_env.u_dut.l1_valid_q && (u_env.u_dut.l1_lte_q == HOME_LTE_W'(e))) ||
                  (u_env.u_dut.l2_valid_q && (u_env.u_dut.l2_lte_q == HOME_LTE_W'(e))));
        end
        if (u_env.u_dut.u_wait.wait_q[e]) begin
          assert (u_env.u_dut.u_wait.valid_q[e] && u_env.alloc_q[e]);
          assert (u_env.joined_q[e] || (result_join && (result.lte == HOME_LTE_W'(e))));
        end
        if (u_env.joined_q[e]) assert (u_env.open_q[e] && u_env.alloc_q[e]);
        if (!u_env.open_q[e]) assert (!u_env.u_dut.u_wait.valid_q[e]);
      end
    end
  end

endmodule
