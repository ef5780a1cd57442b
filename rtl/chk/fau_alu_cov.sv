module fau_alu_cov
  import fau_pkg::*;
#(
    parameter int unsigned RUN_OPS = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       x_valid_q,
    input logic       x_forward_q,
    input logic [5:0] x_offset,
    input logic [5:0] w_offset,
    input logic       x_cas,
    input logic       x_quad,
    input logic       equal_lo,
    input logic       equal_hi,
    input logic       equal_other
);

  localparam int unsigned RUN_W = $clog2(RUN_OPS + 1);

  // forwarded ops in a row on one word, the first op of a run reads the bank
  logic [RUN_W-1:0] forward_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_run_q <= '0;
    end else if (x_valid_q && x_forward_q && x_offset == w_offset) begin
      if (forward_run_q != RUN_W'(RUN_OPS)) forward_run_q <= forward_run_q + 1'b1;
    end else begin
      forward_run_q <= '0;
    end
  end

  forwarding_run_of_16 :
  cover property (@(posedge clk) disable iff (!rst_n) forward_run_q == RUN_W'(RUN_OPS - 1));

  cas_q_upper_half_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
    x_valid_q && x_cas && x_quad && equal_lo && equal_hi && !equal_other);

endmodule

bind fau_alu fau_alu_cov u_fau_alu_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .x_valid_q  (x_valid_q),
    .x_forward_q(x_forward_q),
    .x_offset   (x_op_q.offset),
    .w_offset   (w_op_q.offset),
    .x_cas      (x_ctl_q.is_cas),
    .x_quad     (x_ctl_q.quad),
    .equal_lo   (u_exec.equal_lo),
    .equal_hi   (u_exec.equal_hi),
    .equal_other(u_exec.equal_other)
);
