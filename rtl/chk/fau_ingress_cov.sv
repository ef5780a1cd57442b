module fau_ingress_cov
  import fau_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ready,
    input logic                        fab_fau_req_valid,
    input logic                        a_accept,
    input logic      [NUM_ENTRIES-1:0] free_q,
    input logic                        handoff,
    input fau_op_e                     handoff_opcode,
    input fau_size_e                   handoff_size,
    input logic                        handoff_nr
);

  // requests that passed every check, by kind
  covergroup dispatched_request;
    opcode: coverpoint handoff_opcode {
      bins SWAP = {OP_SWAP};
      bins ADD = {OP_ADD};
      bins AND = {OP_AND};
      bins OR = {OP_OR};
      bins XOR = {OP_XOR};
      bins MIN = {OP_MIN};
      bins MAX = {OP_MAX};
      bins MINU = {OP_MINU};
      bins MAXU = {OP_MAXU};
      bins CAS = {OP_CAS};
      bins WAITNE = {OP_WAITNE};
      bins BARRIER = {OP_BARRIER};
    }
    size: coverpoint handoff_size {bins word = {SZ_W}; bins double = {SZ_D}; bins quad = {SZ_Q};}
    returning: coverpoint handoff_nr {bins returning = {1'b0}; bins non_returning = {1'b1};}
    kind: cross opcode, size, returning;
  endgroup

  dispatched_request dispatched_request_cover = new();

  // The reset synchronizer has no reset of its own, so the block runs from its unknown power-up
  // state until its first reset, and nothing is counted before that.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && reset_seen && handoff) dispatched_request_cover.sample();
  end

  request_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) free_q == '0);

  // the first credit leaves as ready rises, so a flit can arrive one cycle later
  first_request_after_ready :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      ready
  ) ##1 fab_fau_req_valid ##1 a_accept);

endmodule

bind fau_ingress fau_ingress_cov u_fau_ingress_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .ready            (ready),
    .fab_fau_req_valid(fab_fau_req_valid),
    .a_accept         (a_accept),
    .free_q           (free_q),
    .handoff          (t_fire && (t_q.route != ROUTE_ERR)),
    .handoff_opcode   (t_q.arrival.hdr.opcode),
    .handoff_size     (t_q.arrival.hdr.size),
    .handoff_nr       (t_q.arrival.hdr.nr)
);
