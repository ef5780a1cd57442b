module fau_home_tb_race
  import fau_home_pkg::*;
(
    input  logic                   clk,
    input  logic [HOME_AGENTS-1:0] agent_home_ready,
    output logic [HOME_AGENTS-1:0] fall_hold
);

  logic    [HOME_AGENTS-1:0] ready_seen;
  realtime                   rise_time;
  realtime                   hold_time;

  initial begin
    ready_seen = '0;
    fall_hold  = '0;
    rise_time  = 0;
    hold_time  = 0;
  end

  always @(posedge clk) rise_time = $realtime;

  // This models a race. A ready bit that falls between two rising edges of clk is taken by
  // agent_ready_q at the next edge, while the flops behind agent_fell miss it. The testbench
  // holds agent_fell of the agents in fall_hold at 0 until that edge has passed.
  function automatic void hold(logic [HOME_AGENTS-1:0] fell);
    fall_hold = fall_hold | fell;
    hold_time = $realtime;
    $display("INFO  agent ready %h fell at %0t between rising edges of clk, agent_fell held at 0",
             fell, $realtime);
  endfunction

  // A fall while clk is high is judged a picosecond later, after the rising edge of its own time
  // step has been recorded, which is still half a cycle before the next edge.
  always @(agent_home_ready) begin
    automatic logic [HOME_AGENTS-1:0] fell = ready_seen & ~agent_home_ready;
    automatic realtime fall_time = $realtime;
    ready_seen = agent_home_ready;
    if (fell != '0 && fall_time > 0) begin
      if (!clk) begin
        hold(fell);
      end else begin
        fork
          begin
            #1ps;
            if (rise_time != fall_time) hold(fell);
          end
        join_none
      end
    end
  end

  always @(negedge clk) begin
    if (fall_hold != '0 && rise_time > hold_time) fall_hold = '0;
  end

endmodule
