module fau_agent_queue_chk #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned HEAD_CNT_W = 2,
    parameter int unsigned CNT_W = 7
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic                  push_ready,
    input logic                  pop_valid,
    input logic                  pop_ready,
    input logic                  read,
    input logic                  read_q,
    input logic [HEAD_CNT_W-1:0] head_left,
    input logic [     CNT_W-1:0] stored_q
);

  // disable iff samples rst_n, which lint reports as a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET

  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stored_q <= CNT_W'(DEPTH));

  a_read_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> stored_q != '0);

  a_head_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> head_left < HEAD_CNT_W'(2));

  a_pop_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> pop_valid);

  a_push_refused_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && !push_ready |-> stored_q == CNT_W'(DEPTH));

endmodule

bind fau_agent_queue fau_agent_queue_chk #(
    .DEPTH     (DEPTH),
    .HEAD_CNT_W(HEAD_CNT_W),
    .CNT_W     (CNT_W)
) u_fau_agent_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .read      (read),
    .read_q    (read_q),
    .head_left (head_left),
    .stored_q  (stored_q)
);
