module fau_sched_order
  import fau_pkg::*;
  import fau_sched_fv_pkg::*;
(
    input logic            clk,
    input fau_sched_free_t free
);

  localparam int unsigned NUM_LINES = 2 ** FV_LINE_W;
  localparam logic [3:0] S_FREE = 4'd0;

  typedef logic [FV_LINE_W-1:0] fv_line_t;
  typedef logic [ENTRY_W-1:0] entry_t;

  fau_sched_env u_env (
      .clk (clk),
      .free(free)
  );

  // Pending requests of each line in arrival order, kept as a list with a
  // head, a tail and a successor per request, the way the line table keeps
  // them. A request is pending from its dispatch to its issue or merge.
  logic      [NUM_ENTRIES-1:0]             pend_q = '0;
  fv_line_t  [NUM_ENTRIES-1:0]             line_q = '0;
  entry_t    [NUM_ENTRIES-1:0]             succ_q = '0;
  logic      [  NUM_LINES-1:0]             any_q = '0;
  entry_t    [  NUM_LINES-1:0]             first_q = '0;
  entry_t    [  NUM_LINES-1:0]             last_q = '0;

  logic      [NUM_ENTRIES-1:0]             pend_d;
  fv_line_t  [NUM_ENTRIES-1:0]             line_d;
  entry_t    [NUM_ENTRIES-1:0]             succ_d;
  logic      [  NUM_LINES-1:0]             any_d;
  entry_t    [  NUM_LINES-1:0]             first_d;
  entry_t    [  NUM_LINES-1:0]             last_d;

  logic                                    disp_take;
  entry_t                                  disp_entry;
  fv_line_t                                disp_line;
  logic                                    commit;
  logic      [      LTE_W-1:0]             commit_lte;
  entry_t                                  commit_entry;
  logic                                    merge;
  logic      [      LTE_W-1:0]             merge_lte;
  entry_t                                  merge_entry;
  logic      [    NUM_LTE-1:0][       3:0] state;
  logic      [    NUM_LTE-1:0]             queued;
  logic      [    NUM_LTE-1:0][LINE_W-1:0] lte_line;
  entry_t    [    NUM_LTE-1:0]             head;
  entry_t    [    NUM_LTE-1:0]             tail;
  entry_t    [    NUM_LTE-1:0]             head_next;
  entry_t    [NUM_ENTRIES-1:0]             next;
  logic                                    req_valid;
  fau_disp_t                               req;
  fv_line_t                                req_line;
  logic      [NUM_ENTRIES-1:0]             listed;

  assign disp_take    = u_env.disp_take;
  assign disp_entry   = u_env.ingress_sched_disp.entry;
  assign disp_line    = fv_line_t'(u_env.ingress_sched_disp.line);
  assign commit       = u_env.u_dut.commit;
  assign commit_lte   = u_env.u_dut.commit_lte;
  assign commit_entry = u_env.u_dut.head_entry[commit_lte];
  assign merge        = u_env.sched_ingress_merge_free_valid;
  assign merge_lte    = u_env.store_sched_lookup_res.lte;
  assign merge_entry  = u_env.sched_ingress_merge_free_entry;
  assign state        = u_env.u_dut.u_table.state_q;
  assign queued       = u_env.u_dut.u_table.queued_q;
  assign lte_line     = u_env.u_dut.u_table.line_q;
  assign head         = u_env.u_dut.u_table.head_q;
  assign tail         = u_env.u_dut.u_table.tail_q;
  assign head_next    = u_env.u_dut.u_table.head_next_q;
  assign next         = u_env.u_dut.u_table.next_q;
  assign req_valid    = u_env.u_dut.req_valid;
  assign req          = u_env.u_dut.req;
  assign req_line     = fv_line_t'(req.line);

  // requests already on a list, that is pending and past the cam stage
  always_comb begin
    for (int x = 0; x < NUM_ENTRIES; x++) begin
      listed[x] = pend_q[x] && !(req_valid && (req.entry == entry_t'(x)));
    end
  end

  function automatic logic pop_in_order(entry_t entry, logic [LINE_W-1:0] line);
    return pend_q[entry] && (LINE_W'(line_q[entry]) == line) && (first_q[line_q[entry]] == entry);
  endfunction

  function automatic logic on_entry(fv_line_t line);
    on_entry = 1'b0;
    for (int e = 0; e < NUM_LTE - 1; e++) begin
      if ((state[e] != S_FREE) && queued[e] && (lte_line[e] == LINE_W'(line))) on_entry = 1'b1;
    end
  endfunction

  // pops, then the arrival of this cycle
  always_comb begin
    pend_d  = pend_q;
    line_d  = line_q;
    succ_d  = succ_q;
    any_d   = any_q;
    first_d = first_q;
    last_d  = last_q;
    for (int p = 0; p < 2; p++) begin
      if ((p == 0) ? commit : merge) begin
        automatic entry_t x = (p == 0) ? commit_entry : merge_entry;
        pend_d[x] = 1'b0;
        if (last_d[line_q[x]] == x) any_d[line_q[x]] = 1'b0;
        else first_d[line_q[x]] = succ_q[x];
      end
    end
    if (disp_take) begin
      pend_d[disp_entry] = 1'b1;
      line_d[disp_entry] = disp_line;
      if (any_d[disp_line]) begin
        succ_d[last_d[disp_line]] = disp_entry;
      end else begin
        any_d[disp_line]   = 1'b1;
        first_d[disp_line] = disp_entry;
      end
      last_d[disp_line] = disp_entry;
    end
  end

  always_ff @(posedge clk) begin
    pend_q  <= pend_d;
    line_q  <= line_d;
    succ_q  <= succ_d;
    any_q   <= any_d;
    first_q <= first_d;
    last_q  <= last_d;
  end

  always_comb begin
    if (u_env.rst_n) begin
      // every pop takes the oldest pending request of its line
      if (commit) assert (pop_in_order(commit_entry, lte_line[commit_lte]));
      if (merge) assert (pop_in_order(merge_entry, lte_line[merge_lte]));

      // a pending request is queued on the one entry of its line
      for (int x = 0; x < NUM_ENTRIES; x++) begin
        if (listed[x]) assert (on_entry(line_q[x]));
      end
    end
  end

endmodule
