module fau_sched_env
  import fau_pkg::*;
  import fau_sched_fv_pkg::*;
(
    input logic            clk,
    input fau_sched_free_t free
);

  localparam int unsigned SLOT_W = $clog2(ALU_RSP_SLOTS + 1);

  logic                                               rst_n = 1'b0;
  fau_sched_free_t                                    choice;

  // dut ports
  logic                                               ingress_sched_disp_valid;
  fau_disp_t                                          ingress_sched_disp;
  logic                                               sched_ingress_disp_ready;
  logic                                               sched_ingress_rd_valid;
  logic            [       ENTRY_W-1:0]               sched_ingress_rd_entry;
  logic                                               sched_ingress_free_valid;
  logic            [       ENTRY_W-1:0]               sched_ingress_free_entry;
  logic                                               sched_ingress_merge_free_valid;
  logic            [       ENTRY_W-1:0]               sched_ingress_merge_free_entry;
  logic                                               sched_store_lookup_valid;
  fau_lookup_t                                        sched_store_lookup;
  logic                                               store_sched_lookup_res_valid;
  fau_lookup_res_t                                    store_sched_lookup_res;
  logic                                               sched_store_unpin_valid;
  fau_loc_t                                           sched_store_unpin;
  logic                                               sched_store_snoop_valid;
  fau_lte_loc_t                                       sched_store_snoop;
  logic                                               store_sched_snoop_done;
  logic                                               sched_store_release_valid;
  fau_lte_loc_t                                       sched_store_release;
  logic                                               store_sched_release_done_valid;
  logic            [         LTE_W-1:0]               store_sched_release_done_lte;
  logic                                               sched_store_fold_valid;
  fau_loc_t                                           sched_store_fold;
  logic                                               store_sched_fold_done;
  logic                                               store_sched_filled_valid;
  logic            [         LTE_W-1:0]               store_sched_filled_lte;
  logic            [     NUM_BANKS-1:0]               store_sched_bank_hold;
  logic                                               sched_alu_issue_valid;
  fau_issue_t                                         sched_alu_issue;
  logic                                               alu_sched_stall;
  fau_alu_occ_t    [ALU_OCC_STAGES-1:0]               alu_occ;
  logic                                               alu_sched_slot_ret;
  logic                                               alu_sched_done_valid;
  logic            [      REGION_W-1:0]               alu_sched_done_region;
  logic                                               egress_sched_slot_ret;
  logic                                               sched_egress_rsp_valid;
  fau_rsp_t                                           sched_egress_rsp;
  logic                                               egress_sched_rsp_ready;
  logic                                               sched_agent_readown_valid;
  fau_readown_t                                       sched_agent_readown;
  logic                                               agent_sched_readown_ready;
  logic                                               sched_agent_compack_valid;
  fau_compack_t                                       sched_agent_compack;
  logic                                               agent_sched_compack_ready;
  logic                                               agent_sched_ack_done_valid;
  logic            [         LTE_W-1:0]               agent_sched_ack_done_lte;
  logic                                               agent_sched_snoop_valid;
  logic            [        LINE_W-1:0]               agent_sched_snoop_line;
  logic                                               sched_agent_snoop_ready;
  logic                                               sched_agent_snoop_res_valid;
  fau_snp_res_e                                       sched_agent_snoop_res;
  logic                                               sync_sched_throttle;
  logic            [   NUM_REGIONS-1:0]               sched_regs_region_busy;

  // neighbour state
  logic            [   NUM_ENTRIES-1:0]               held_q = '0;
  logic                                               disp_wait_q = 1'b0;
  fau_disp_t                                          disp_q = '0;
  logic                                               snoop_wait_q = 1'b0;
  logic                                               snoop_open_q = 1'b0;
  logic            [        LINE_W-1:0]               snoop_line_q = '0;
  logic            [               2:0]               lookup_valid_q = '0;
  fau_lookup_e     [               2:0]               lookup_kind_q = '{default: LK_ACTIVATE};
  logic            [               2:0][   LTE_W-1:0] lookup_lte_q = '0;
  logic                                               snoop_read_q = 1'b0;
  logic            [       NUM_LTE-1:0]               release_open_q = '0;
  logic                                               fold_open_q = 1'b0;
  logic            [       NUM_LTE-1:0]               readown_open_q = '0;
  logic            [       NUM_LTE-1:0]               granted_q = '0;
  logic            [       NUM_LTE-1:0]               ack_window_q = '0;
  logic            [       NUM_LTE-1:0]               ack_open_q = '0;
  logic            [       NUM_LTE-1:0][  LINE_W-1:0] readown_line_q = '0;
  logic                                               filled_q = 1'b0;
  fau_alu_occ_t    [ALU_OCC_STAGES-1:0]               occ_q = '0;
  logic            [ALU_OCC_STAGES-1:0][REGION_W-1:0] occ_region_q = '0;
  logic            [        SLOT_W-1:0]               owed_q = '0;

  logic                                               disp_take;
  logic                                               snoop_take;
  logic                                               readown_take;
  logic                                               compack_take;
  logic                                               i_leave;
  logic                                               w_done;
  fau_disp_t                                          disp_new;
  fau_lookup_e                                        res_kind;

  fau_sched u_dut (.*);

  always_ff @(posedge clk) rst_n <= 1'b1;

  // nothing is offered while the scheduler is in reset
  assign choice = rst_n ? free : '0;

  // ingress: a request stays offered until taken, on a free buffer entry
  always_comb begin
    disp_new        = '0;
    disp_new.entry  = choice.disp_entry;
    disp_new.line   = LINE_W'(choice.disp_line);
    disp_new.region = REGION_W'(choice.disp_region);
    disp_new.mode   = fau_mode_e'(choice.disp_mode);
    disp_new.opcode = choice.disp_add ? OP_ADD : OP_SWAP;
    disp_new.nr     = choice.disp_nr;
    disp_new.size   = SZ_D;
    disp_new.offset = {choice.disp_wordpair, 4'd0};
  end

  assign ingress_sched_disp_valid = disp_wait_q || choice.disp_valid;
  assign ingress_sched_disp = disp_wait_q ? disp_q : disp_new;
  assign disp_take = ingress_sched_disp_valid && sched_ingress_disp_ready;

  always_comb begin
    if (!disp_wait_q && choice.disp_valid) assume (!held_q[choice.disp_entry]);
  end

  always_ff @(posedge clk) begin
    disp_wait_q <= ingress_sched_disp_valid && !sched_ingress_disp_ready;
    disp_q      <= ingress_sched_disp;
    for (int x = 0; x < NUM_ENTRIES; x++) begin
      if (disp_take && (ingress_sched_disp.entry == ENTRY_W'(x))) held_q[x] <= 1'b1;
      else if ((sched_ingress_free_valid && (sched_ingress_free_entry == ENTRY_W'(x)))
               || (sched_ingress_merge_free_valid
                   && (sched_ingress_merge_free_entry == ENTRY_W'(x)))) begin
        held_q[x] <= 1'b0;
      end
    end
  end

  // agent: one snoop at a time, none for a granted line before its compack is accepted
  assign agent_sched_snoop_valid = snoop_wait_q || (choice.snoop_valid && !snoop_open_q);
  assign agent_sched_snoop_line = snoop_wait_q ? snoop_line_q : LINE_W'(choice.snoop_line);
  assign snoop_take = agent_sched_snoop_valid && sched_agent_snoop_ready;

  always_comb begin
    if (!snoop_wait_q && choice.snoop_valid && !snoop_open_q) begin
      for (int e = 0; e < NUM_LTE; e++) begin
        assume (!(ack_window_q[e] && (readown_line_q[e] == LINE_W'(choice.snoop_line))));
      end
    end
  end

  always_ff @(posedge clk) begin
    snoop_wait_q <= agent_sched_snoop_valid && !sched_agent_snoop_ready;
    if (agent_sched_snoop_valid && !snoop_wait_q) snoop_line_q <= agent_sched_snoop_line;
    if (snoop_take) snoop_open_q <= 1'b1;
    else if (sched_agent_snoop_res_valid) snoop_open_q <= 1'b0;
  end

  // store tag pipeline: results in order three cycles after the lookup
  assign res_kind = lookup_kind_q[2];
  always_comb begin
    store_sched_lookup_res_valid = lookup_valid_q[2];
    store_sched_lookup_res       = '0;
    store_sched_lookup_res.kind  = res_kind;
    store_sched_lookup_res.lte   = lookup_lte_q[2];
    store_sched_lookup_res.way   = choice.res_way;
    if (res_kind == LK_SNOOP) begin
      store_sched_lookup_res.hit      = choice.res_hit;
      store_sched_lookup_res.evicting = !choice.res_hit && choice.res_evicting;
    end else begin
      store_sched_lookup_res.merged = (res_kind == LK_MERGE) && choice.res_merged;
      store_sched_lookup_res.no_way = !store_sched_lookup_res.merged && choice.res_no_way;
      store_sched_lookup_res.hit     = !store_sched_lookup_res.merged
                                       && !store_sched_lookup_res.no_way && choice.res_hit;
      store_sched_lookup_res.partial = store_sched_lookup_res.hit && choice.res_partial;
    end
  end

  always_ff @(posedge clk) begin
    lookup_valid_q <= {lookup_valid_q[1:0], sched_store_lookup_valid};
    lookup_kind_q  <= {lookup_kind_q[1:0], sched_store_lookup.kind};
    lookup_lte_q   <= {lookup_lte_q[1:0], sched_store_lookup.lte};
  end

  // store: snoop read, release, fold, each done some cycles after its request
  assign store_sched_snoop_done = snoop_read_q && choice.snoop_done;
  assign store_sched_release_done_valid = choice.release_done && release_open_q[choice.release_lte];
  assign store_sched_release_done_lte = choice.release_lte;
  assign store_sched_fold_done = fold_open_q && choice.fold_done;
  assign store_sched_bank_hold = choice.bank_hold;

  always_ff @(posedge clk) begin
    if (sched_store_snoop_valid) snoop_read_q <= 1'b1;
    else if (store_sched_snoop_done) snoop_read_q <= 1'b0;
    if (sched_store_fold_valid) fold_open_q <= 1'b1;
    else if (store_sched_fold_done) fold_open_q <= 1'b0;
    for (int e = 0; e < NUM_LTE; e++) begin
      if (sched_store_release_valid && (sched_store_release.lte == LTE_W'(e))) begin
        release_open_q[e] <= 1'b1;
      end else if (store_sched_release_done_valid && (store_sched_release_done_lte == LTE_W'(e))) begin
        release_open_q[e] <= 1'b0;
      end
    end
  end

  // home and agent: grant after readown, install after grant, at most one line
  // every other cycle because a fill is two beats; no grant while a snoop of
  // the line is open
  assign readown_take = sched_agent_readown_valid && agent_sched_readown_ready;
  assign compack_take = sched_agent_compack_valid && agent_sched_compack_ready;
  assign agent_sched_readown_ready = choice.readown_ready;
  assign agent_sched_compack_ready = choice.compack_ready;
  assign store_sched_filled_valid = choice.fill && granted_q[choice.fill_lte] && !filled_q;
  assign store_sched_filled_lte = choice.fill_lte;
  assign agent_sched_ack_done_valid = choice.ack_done && ack_open_q[choice.ack_lte];
  assign agent_sched_ack_done_lte = choice.ack_lte;

  always_ff @(posedge clk) begin
    filled_q <= store_sched_filled_valid;
    for (int e = 0; e < NUM_LTE; e++) begin
      if (readown_take && (sched_agent_readown.lte == LTE_W'(e))) begin
        readown_open_q[e] <= 1'b1;
        readown_line_q[e] <= sched_agent_readown.line;
      end
      if (choice.grant && (choice.grant_lte == LTE_W'(e)) && readown_open_q[e] && !granted_q[e]
          && !((snoop_open_q || snoop_wait_q) && (snoop_line_q == readown_line_q[e]))
          && !(agent_sched_snoop_valid && (agent_sched_snoop_line == readown_line_q[e]))) begin
        granted_q[e]    <= 1'b1;
        ack_window_q[e] <= 1'b1;
      end
      if (store_sched_filled_valid && (store_sched_filled_lte == LTE_W'(e))) begin
        readown_open_q[e] <= 1'b0;
        granted_q[e]      <= 1'b0;
      end
      if (compack_take && (sched_agent_compack.lte == LTE_W'(e))) ack_open_q[e] <= 1'b1;
      if (agent_sched_ack_done_valid && (agent_sched_ack_done_lte == LTE_W'(e))) begin
        ack_open_q[e]   <= 1'b0;
        ack_window_q[e] <= 1'b0;
      end
    end
  end

  // alu: stages R, D, X, W; a refused bank read holds R and I
  assign alu_sched_stall = choice.stall && occ_q[0].valid;
  assign alu_occ = occ_q;
  assign i_leave = sched_alu_issue_valid && !alu_sched_stall;
  assign w_done = occ_q[3].valid;
  assign alu_sched_done_valid = w_done;
  assign alu_sched_done_region = occ_region_q[3];
  assign alu_sched_slot_ret = w_done && choice.no_response;
  assign egress_sched_slot_ret = choice.egress_ret && (owed_q != '0);
  assign egress_sched_rsp_ready = choice.rsp_ready;

  always_ff @(posedge clk) begin
    occ_q[3]        <= occ_q[2];
    occ_q[2]        <= occ_q[1];
    occ_region_q[3] <= occ_region_q[2];
    occ_region_q[2] <= occ_region_q[1];
    if (alu_sched_stall) begin
      occ_q[1] <= '0;
    end else begin
      occ_q[1] <= occ_q[0];
      occ_region_q[1] <= occ_region_q[0];
      occ_q[0] <= '{valid: i_leave, lte: sched_alu_issue.lte, loc: sched_alu_issue.loc};
      occ_region_q[0] <= sched_alu_issue.region;
    end
    owed_q <= owed_q + SLOT_W'(w_done && !choice.no_response) - SLOT_W'(egress_sched_slot_ret);
  end

  // synchronization unit
  assign sync_sched_throttle = choice.throttle;

  // line table and snoop sequencer states
  localparam int unsigned RESERVED = NUM_LTE - 1;
  localparam logic [3:0] S_FREE = 4'd0;
  localparam logic [3:0] S_LOOKUP = 4'd1;
  localparam logic [3:0] S_WAIT_WAY = 4'd2;
  localparam logic [3:0] S_FILL = 4'd3;
  localparam logic [3:0] S_SNOOPED = 4'd5;
  localparam logic [3:0] S_RELEASE = 4'd6;
  localparam logic [3:0] S_GONE = 4'd7;
  localparam logic [3:0] S_RETIRE = 4'd8;
  localparam logic [2:0] SN_IDLE = 3'd0;
  localparam logic [2:0] SN_ACT = 3'd1;
  localparam logic [2:0] SN_LOOK = 3'd2;
  localparam logic [2:0] SN_RES = 3'd3;
  localparam logic [2:0] SN_STOP = 3'd4;
  localparam logic [2:0] SN_DRAIN = 3'd5;
  localparam logic [2:0] SN_DATA = 3'd6;

  typedef logic [FV_LINE_W-1:0] fv_line_t;

  logic [NUM_LTE-1:0][3:0] state;
  logic [NUM_LTE-1:0] queued;
  logic [NUM_LTE-1:0][LINE_W-1:0] lte_line;
  logic [2:0] snoop_state;
  logic [LTE_W-1:0] snoop_target;

  assign state = u_dut.u_table.state_q;
  assign queued = u_dut.u_table.queued_q;
  assign lte_line = u_dut.u_table.line_q;
  assign snoop_state = u_dut.u_snoop.state_q;
  assign snoop_target = u_dut.u_snoop.target_q;

  function automatic int snoop_lookups();
    snoop_lookups = 0;
    for (int s = 0; s < 3; s++) begin
      if (lookup_valid_q[s] && (lookup_kind_q[s] == LK_SNOOP)) snoop_lookups++;
    end
  endfunction

  // Invariants of the scheduler and of this harness. They hold in every
  // reachable state and strengthen the induction of each proof.
  always_comb begin
    if (!rst_n) begin
      assert (
          (held_q == '0) && !disp_wait_q && !snoop_wait_q && !snoop_open_q
              && (lookup_valid_q == '0) && !snoop_read_q && (release_open_q == '0)
              && !fold_open_q && (readown_open_q == '0) && (granted_q == '0)
              && (ack_window_q == '0) && (ack_open_q == '0) && !filled_q && (occ_q == '0)
              && (owed_q == '0));
    end else begin
      assert (!queued[RESERVED]);
      assert (
          (state[RESERVED] == S_FREE) || (state[RESERVED] == S_LOOKUP)
              || (state[RESERVED] == S_SNOOPED));
      for (int e = 0; e < NUM_LTE; e++) assert (state[e] <= S_RETIRE);

      // the store and the home answer only what the entry asked for
      for (int e = 0; e < NUM_LTE; e++) begin
        if (release_open_q[e]) assert ((state[e] == S_RELEASE) && (e != RESERVED));
        if (state[e] == S_RELEASE) begin
          assert (
              release_open_q[e] || (sched_store_release_valid
                                        && (sched_store_release.lte == LTE_W'(e))));
        end
        if (readown_open_q[e]) assert ((state[e] == S_FILL) && (e != RESERVED));
        if (granted_q[e]) assert (readown_open_q[e]);
        if (u_dut.u_table.readown_req_q[e]) begin
          assert (
              (state[e] == S_FILL) && !readown_open_q[e]
                  && !(sched_agent_readown_valid
                       && (sched_agent_readown.lte == LTE_W'(e))));
        end
      end
      if (snoop_read_q) assert (snoop_state == SN_DATA);
      if (disp_wait_q) begin
        assert (!held_q[disp_q.entry]);
        assert (disp_q.line == LINE_W'(fv_line_t'(disp_q.line)));
      end
      if (snoop_state != SN_IDLE) begin
        assert (u_dut.snoop_line == LINE_W'(fv_line_t'(u_dut.snoop_line)));
      end
      if (snoop_wait_q || snoop_open_q) begin
        assert (snoop_line_q == LINE_W'(fv_line_t'(snoop_line_q)));
      end
      if (sched_store_release_valid) begin
        assert (
            (state[sched_store_release.lte] == S_RELEASE)
                && !release_open_q[sched_store_release.lte]);
      end
      if (sched_agent_readown_valid) begin
        assert (
            (state[sched_agent_readown.lte] == S_FILL)
                && !readown_open_q[sched_agent_readown.lte]
                && (sched_agent_readown.lte != LTE_W'(RESERVED)));
      end

      // the reserved entry lives from the snoop's claim to its end
      assert (snoop_state <= SN_DATA);
      if ((snoop_state == SN_IDLE) || (snoop_state == SN_ACT))
        assert (state[RESERVED] == S_FREE);
        else assert ((state[snoop_target] != S_FREE) && (state[snoop_target] != S_RETIRE));
      if (state[RESERVED] == S_LOOKUP) begin
        assert (
            (snoop_target == LTE_W'(RESERVED))
                && ((snoop_state == SN_LOOK) || (snoop_state == SN_RES) || (snoop_state == SN_STOP)));
      end
      for (int e = 0; e < NUM_LTE; e++) begin
        if (state[e] == S_SNOOPED) begin
          assert (
              (snoop_target == LTE_W'(e)) && ((snoop_state == SN_DRAIN) || (snoop_state == SN_DATA)));
        end
      end
      if ((snoop_state == SN_DRAIN) || (snoop_state == SN_DATA)) begin
        assert (state[snoop_target] == S_SNOOPED);
      end
      assert (snoop_lookups() == ((snoop_state == SN_RES) ? 1 : 0));
      for (int s = 0; s < 3; s++) begin
        if (lookup_valid_q[s] && (lookup_kind_q[s] == LK_SNOOP)) begin
          assert ((snoop_state == SN_RES) && (lookup_lte_q[s] == snoop_target));
        end
      end
      // held match vectors follow the table
      if (u_dut.req_valid) assert (u_dut.req.line == LINE_W'(fv_line_t'(u_dut.req.line)));
      for (int e = 0; e < NUM_LTE; e++) begin
        if (u_dut.req_valid) begin
          assert (u_dut.req_match[e] == ((state[e] != S_FREE) && (lte_line[e] == u_dut.req.line)));
        end
        if (snoop_state == SN_ACT) begin
          assert (
              u_dut.snoop_match[e] == ((state[e] != S_FREE) && (lte_line[e] == u_dut.snoop_line)));
        end
      end

      for (int e = 0; e < NUM_LTE - 1; e++) begin
        if ((state[e] == S_LOOKUP) || (state[e] == S_WAIT_WAY) || (state[e] == S_FILL)) begin
          assert (queued[e]);
        end
        if ((state[e] == S_RETIRE) || (state[e] == S_GONE)) assert (!queued[e]);
        if (state[e] != S_FREE) begin
          assert (lte_line[e] == LINE_W'(fv_line_t'(lte_line[e])));
          for (int f = 0; f < NUM_LTE - 1; f++) begin
            if ((f != e) && (state[f] != S_FREE)) assert (lte_line[f] != lte_line[e]);
          end
        end
      end

      // a lookup of an entry's own is in flight only in LOOKUP, one at a
      // time, and a merge lookup finds its request at the head
      for (int s = 0; s < 3; s++) begin
        if (lookup_valid_q[s]) assert (lookup_kind_q[s] <= LK_SNOOP);
        if (lookup_valid_q[s] && (lookup_kind_q[s] != LK_SNOOP)) begin
          assert (state[lookup_lte_q[s]] == S_LOOKUP);
          assert (lookup_lte_q[s] != LTE_W'(RESERVED));
          if (lookup_kind_q[s] == LK_MERGE) begin
            assert (queued[lookup_lte_q[s]]);
            if ((snoop_state != SN_IDLE) && (snoop_state != SN_ACT)) begin
              assert (lookup_lte_q[s] != snoop_target);
            end
          end
          for (int t = 0; t < 3; t++) begin
            if ((t != s) && lookup_valid_q[t] && (lookup_kind_q[t] != LK_SNOOP)) begin
              assert (lookup_lte_q[t] != lookup_lte_q[s]);
            end
          end
        end
      end
    end
  end

endmodule
