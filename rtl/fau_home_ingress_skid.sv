module fau_home_ingress_skid
  import fau_home_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    // channel side, taken whenever there is room
    output logic                    in_room,
    input  logic                    in_take,
    input  logic [       WIDTH-1:0] in_data,
    input  logic [HOME_AGENT_W-1:0] in_agent,
    input  logic                    in_live,

    // oldest transfer, straight from the channel when nothing waits
    output logic                    out_valid,
    output logic                    out_waiting,
    output logic [HOME_AGENT_W-1:0] out_wait_agent,
    output logic                    out_wait_live,
    output logic [       WIDTH-1:0] out_wait_data,
    output logic [       WIDTH-1:0] out_data,
    output logic                    out_live,
    output logic                    out_gone,
    output logic                    out_gone_held,
    input  logic                    out_done,
    output logic [ HOME_AGENTS-1:0] wait_agents,

    input logic [HOME_AGENTS-1:0] agent_fell
);

  localparam int unsigned DEPTH = 2;

  typedef struct packed {
    logic [WIDTH-1:0]        data;
    logic [HOME_AGENT_W-1:0] agent;
    logic                    live;
  } skid_entry_t;

  skid_entry_t             entry_q   [DEPTH];
  skid_entry_t             entry_d   [DEPTH];
  skid_entry_t             in_entry;
  logic        [DEPTH-1:0] gone_q;
  logic        [DEPTH-1:0] gone_now;
  logic        [DEPTH-1:0] gone_d;
  logic        [      1:0] count_q;
  logic                    waiting;
  logic                    pop;
  logic                    push;
  logic                    push_slot;

  assign in_entry.data = in_data;
  assign in_entry.agent = in_agent;
  assign in_entry.live = in_live;

  assign in_room = (count_q != 2'(DEPTH));
  assign waiting = (count_q != '0);

  // a request held here loses its agent like one in the request buffer
  always_comb begin
    for (int i = 0; i < DEPTH; i++) gone_now[i] = gone_q[i] || agent_fell[entry_q[i].agent];
  end

  assign out_valid      = waiting || in_take;
  assign out_waiting    = waiting;
  assign out_wait_agent = entry_q[0].agent;
  assign out_wait_live  = entry_q[0].live;
  assign out_wait_data  = entry_q[0].data;
  assign out_data       = waiting ? entry_q[0].data : in_data;
  assign out_live       = waiting ? entry_q[0].live : in_live;
  assign out_gone       = waiting && gone_now[0];
  assign out_gone_held  = waiting && gone_q[0];

  // agents of the transfers waiting here that were taken live
  always_comb begin
    wait_agents = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if ((32'(count_q) > i) && entry_q[i].live) wait_agents[entry_q[i].agent] = 1'b1;
    end
  end

  assign pop       = waiting && out_done;
  assign push      = in_take && !(!waiting && out_done);
  assign push_slot = (count_q == 2'd1) && !pop;

  always_comb begin
    entry_d = entry_q;
    for (int i = 0; i < DEPTH; i++) gone_d[i] = gone_now[i] && (32'(count_q) > i);
    if (pop) begin
      entry_d[0] = entry_q[1];
      gone_d[0]  = gone_d[1];
      gone_d[1]  = 1'b0;
    end
    if (push) begin
      entry_d[push_slot] = in_entry;
      gone_d[push_slot]  = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (push || pop) begin
      for (int i = 0; i < DEPTH; i++) entry_q[i] <= entry_d[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      gone_q  <= '0;
    end else begin
      if (push != pop) count_q <= push ? count_q + 2'd1 : count_q - 2'd1;
      gone_q <= gone_d;
    end
  end

endmodule
