module fau_agent_cov
  import fau_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic     [NUM_TRACKERS-1:0] tracker_busy_q,
    input logic     [NUM_TRACKERS-1:0] tracker_sent_q,
    input logic     [  LINE_TAG_W-1:0] tracker_tag_q [NUM_TRACKERS],
    input fau_loc_t                    tracker_loc_q [NUM_TRACKERS],
    input logic                        snoop_take,
    input logic     [      LINE_W-1:0] snoop_line
);

  logic [NUM_TRACKERS-1:0] readown_match;

  always_comb begin
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      readown_match[t] = tracker_sent_q[t] && {tracker_tag_q[t], tracker_loc_q[t].set} == snoop_line;
    end
  end

  all_trackers_busy :
  cover property (@(posedge clk) disable iff (!rst_n) tracker_busy_q == '1);

  // the home has taken the ReadOwn and not yet sent its last fill beat
  snoop_during_rerequest :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_take && readown_match != '0);

endmodule

bind fau_agent fau_agent_cov u_fau_agent_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .tracker_busy_q(tracker_busy_q),
    .tracker_sent_q(tracker_sent_q),
    .tracker_tag_q (tracker_tag_q),
    .tracker_loc_q (tracker_loc_q),
    .snoop_take    (snoop_take),
    .snoop_line    (home_fau_snp.line)
);
