module fau_sched_state
  import fau_pkg::*;
  import fau_sched_fv_pkg::*;
(
    input logic            clk,
    input fau_sched_free_t free
);

  // encodings of the line table and snoop sequencer states
  localparam logic [3:0] S_READY = 4'd4;
  localparam logic [3:0] S_SNOOPED = 4'd5;
  localparam logic [2:0] SN_DRAIN = 3'd5;
  localparam logic [2:0] SN_DATA = 3'd6;

  fau_sched_env u_env (
      .clk (clk),
      .free(free)
  );

  logic         [     NUM_LTE-1:0][3:0] state;
  fau_loc_t     [     NUM_LTE-1:0]      lte_loc;
  logic         [             2:0]      snoop_state;
  logic         [       LTE_W-1:0]      snoop_target;
  fau_alu_occ_t [ALU_OCC_STAGES:0]      ops;

  assign state        = u_env.u_dut.u_table.state_q;
  assign lte_loc      = u_env.u_dut.u_table.lte_loc;
  assign snoop_state  = u_env.u_dut.u_snoop.state_q;
  assign snoop_target = u_env.u_dut.u_snoop.target_q;

  // stage I and the alu stages R, D, X, W
  always_comb begin
    ops[0] = '{
        valid: u_env.sched_alu_issue_valid,
        lte: u_env.sched_alu_issue.lte,
        loc: u_env.sched_alu_issue.loc
    };
    for (int s = 0; s < ALU_OCC_STAGES; s++) ops[s+1] = u_env.alu_occ[s];
  end

  // an issued line is ready, and it stays ready or snooped and draining with
  // the same location until its ops have left
  always_comb begin
    if (u_env.rst_n) begin
      if (u_env.u_dut.commit) assert (state[u_env.u_dut.commit_lte] == S_READY);

      // in DATA the snooped line has no op left
      if (snoop_state == SN_DATA) begin
        for (int s = 0; s <= ALU_OCC_STAGES; s++) begin
          if (ops[s].valid) assert (ops[s].lte != snoop_target);
        end
      end
      for (int s = 0; s <= ALU_OCC_STAGES; s++) begin
        if (ops[s].valid) begin
          assert ((state[ops[s].lte] == S_READY) || (state[ops[s].lte] == S_SNOOPED));
          assert (lte_loc[ops[s].lte] == ops[s].loc);
          if (state[ops[s].lte] == S_SNOOPED) begin
            assert ((snoop_state == SN_DRAIN) && (snoop_target == ops[s].lte));
          end
        end
      end
    end
  end

endmodule
