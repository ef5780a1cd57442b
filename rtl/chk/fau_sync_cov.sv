module fau_sync_cov
  import fau_pkg::*;
#(
    localparam int unsigned USED_W = $clog2(NUM_WAITERS + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [     USED_W-1:0] used_count_q,
    input logic                   bar_a_valid_q,
    input logic [      BAR_W-1:0] bar_a_id,
    input logic [BAR_COUNT_W-1:0] bar_a_count,
    input logic [BAR_COUNT_W-1:0] bar_a_context_count,
    input logic [BAR_COUNT_W-1:0] bar_a_context_arrived,
    input logic                   bar_t_valid_q,
    input logic                   bar_t_last_q,
    input logic [      BAR_W-1:0] bar_t_id_q,
    input logic                   bar_reset_valid_q,
    input logic [      BAR_W-1:0] bar_reset_id_q
);

  logic bar_a_completes;

  // the arrival in decision would complete its generation had the reset not come
  assign bar_a_completes = bar_a_context_count == bar_a_count
                        && bar_a_context_arrived + 1'b1 == bar_a_count;

  wait_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) used_count_q == USED_W'(NUM_WAITERS));

  // a reset in the decision cycle comes first and the arrival opens a new generation
  barrier_reset_with_last_arrival :
  cover property (@(posedge clk) disable iff (!rst_n)
    bar_a_valid_q && bar_reset_valid_q && bar_reset_id_q == bar_a_id && bar_a_completes);

  // a reset one cycle after the decision leaves the completed generation answered OK
  barrier_reset_after_last_arrival :
  cover property (@(posedge clk) disable iff (!rst_n)
    bar_t_valid_q && bar_t_last_q && bar_reset_valid_q && bar_reset_id_q == bar_t_id_q);

endmodule

bind fau_sync fau_sync_cov u_fau_sync_cov (
    .clk                  (clk),
    .rst_n                (rst_n),
    .used_count_q         (used_count_q),
    .bar_a_valid_q        (bar_a_valid_q),
    .bar_a_id             (bar_a_q.id),
    .bar_a_count          (bar_a_q.count),
    .bar_a_context_count  (u_barrier.context_q[bar_a_q.id].count),
    .bar_a_context_arrived(u_barrier.context_q[bar_a_q.id].arrived),
    .bar_t_valid_q        (bar_t_valid_q),
    .bar_t_last_q         (bar_t_last_q),
    .bar_t_id_q           (bar_t_id_q),
    .bar_reset_valid_q    (bar_reset_valid_q),
    .bar_reset_id_q       (bar_reset_id_q)
);
