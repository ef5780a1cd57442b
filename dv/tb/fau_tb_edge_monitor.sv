module fau_tb_edge_monitor #(
    parameter int unsigned FLOP_W     = 1,
    parameter int unsigned COMB_W     = 1,
    parameter int unsigned COMB_IN_W  = 1,
    parameter string       BLOCK_NAME = "block"
) (
    input logic                 clk,
    input logic [   FLOP_W-1:0] flop_outputs,
    input logic [   COMB_W-1:0] comb_outputs,
    input logic [COMB_IN_W-1:0] comb_inputs
);

  localparam int unsigned REPORT_LIMIT = 10;

  realtime     rise_times  [$];
  realtime     cause_times [$];
  realtime     flop_changes[$];
  realtime     comb_changes[$];
  int unsigned violations;

  always @(posedge clk) rise_times.push_back($realtime);
  always @(comb_inputs) cause_times.push_back($realtime);

  // time zero is the settling of the initial values
  always @(flop_outputs) if ($realtime > 0) flop_changes.push_back($realtime);
  always @(comb_outputs) if ($realtime > 0) comb_changes.push_back($realtime);

  function automatic bit listed(realtime when, const ref realtime times[$]);
    foreach (times[i]) if (times[i] == when) return 1;
    return 0;
  endfunction

  function automatic void violation(realtime when, string what);
    violations++;
    if (violations <= REPORT_LIMIT)
      $display("ERROR %s output changed at %0t, %s", BLOCK_NAME, when, what);
  endfunction

  // Changes are judged only once their time step is over, because the processes of one time
  // step run in no fixed order.
  function automatic void judge(realtime now);
    while (flop_changes.size() > 0 && flop_changes[0] < now) begin
      if (!listed(flop_changes[0], rise_times))
        violation(flop_changes[0], "which is not a rising edge of clk");
      void'(flop_changes.pop_front());
    end
    while (comb_changes.size() > 0 && comb_changes[0] < now) begin
      if (!listed(comb_changes[0], rise_times) && !listed(comb_changes[0], cause_times))
        violation(comb_changes[0],
                  "which is neither a rising edge of clk nor a change of its inputs");
      void'(comb_changes.pop_front());
    end
    while (rise_times.size() > 0 && rise_times[0] < now) void'(rise_times.pop_front());
    while (cause_times.size() > 0 && cause_times[0] < now) void'(cause_times.pop_front());
  endfunction

  always @(clk) judge($realtime);

  final begin
    judge($realtime + 1.0);
    if (violations > REPORT_LIMIT)
      $display(
          "ERROR %s output changed away from a rising edge of clk %0d times", BLOCK_NAME, violations
      );
  end

endmodule
