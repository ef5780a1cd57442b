module fau_home_ingress
  import fau_home_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           home_ready,
    input  logic                           agent_home_req_valid,
    input  home_req_t                      agent_home_req,
    output logic                           home_agent_req_ready,
    input  logic                           agent_home_ack_valid,
    input  home_ack_t                      agent_home_ack,
    output logic                           home_agent_ack_ready,
    input  logic                           agent_home_wb_valid,
    input  home_wb_t                       agent_home_wb,
    output logic                           home_agent_wb_ready,
    input  logic         [HOME_AGENTS-1:0] agent_home_ready,
    output logic                           ingress_table_req_valid,
    output home_newreq_t                   ingress_table_req,
    input  logic                           table_ingress_req_ready,
    input  logic         [ HOME_REQ_W-1:0] table_ingress_rb_rd_entry,
    output home_rb_t                       ingress_table_rb_rd,
    input  logic                           table_ingress_rb_free_valid,
    input  logic         [ HOME_REQ_W-1:0] table_ingress_rb_free_entry,
    output logic                           ingress_table_ack_valid,
    output home_ack_t                      ingress_table_ack,
    output logic                           ingress_table_ack_gone,
    output logic         [HOME_AGENTS-1:0] ingress_table_ack_agents,
    input  logic                           table_ingress_ack_ready,
    output logic                           ingress_data_wb_valid,
    output home_wb_t                       ingress_data_wb,
    input  logic                           data_ingress_wb_ready,
    input  logic                           data_table_wb_valid,
    input  logic                           table_data_wb_ready,
    input  logic         [  HOME_WBUF_W:0] data_ingress_wbuf_free,
    output logic         [HOME_AGENTS-1:0] ingress_agent_ready,
    output logic         [HOME_AGENTS-1:0] ingress_sweep_mask,
    output logic         [HOME_AGENTS-1:0] ingress_table_wb_agents,
    input  logic                           sf_ingress_sweep_done_valid,
    input  logic         [HOME_AGENTS-1:0] sf_ingress_sweep_done_mask,
    output logic                           ingress_regs_err_valid,
    output home_err_t                      ingress_regs_err,
    output logic                           ingress_regs_req_event
);

  localparam int unsigned WB_DEPTH = 2;
  localparam int unsigned WB_FLIGHT = 2;

  typedef struct packed {
    home_wb_t  wb;
    logic      bad;
    home_err_e code;
  } wb_beat_t;

  // request checks and buffer
  logic                                           req_room;
  logic                                           req_take;
  logic                                           req_valid;
  logic                                           req_waiting;
  logic      [HOME_AGENT_W-1:0]                   req_wait_agent;
  logic      [ HOME_AGENTS-1:0]                   agent_open;
  logic                                           req_in_ok;
  logic                                           req_wait_ok;
  logic                                           req_wait_live;
  // verilator lint_off UNUSEDSIGNAL
  // only the opcode of the waiting request is needed early
  home_req_t                                      req_wait;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           req_pass;
  home_req_t                                      req;
  logic                                           req_live;
  logic                                           req_gone;
  logic                                           req_gone_held;
  logic                                           req_done;
  logic                                           req_reserved;
  logic                                           req_bad;
  logic                                           req_err;
  logic                                           req_accept;
  logic                                           req_take_ready;
  home_err_e                                      req_code;
  home_rb_t                                       rb_q              [HOME_REQS];
  logic      [   HOME_REQS-1:0]                   rb_gone_q;
  logic      [   HOME_REQS-1:0]                   free_q;
  logic      [   HOME_REQS-1:0]                   free_set;
  logic      [   HOME_REQS-1:0]                   free_clr;
  logic                                           alloc_found;
  logic      [  HOME_REQ_W-1:0]                   alloc_entry;

  // CompAck
  logic                                           ack_room;
  logic                                           ack_take;
  logic                                           ack_valid;
  home_ack_t                                      ack;
  logic                                           ack_live;
  logic                                           ack_gone_held;
  logic                                           ack_done;
  logic                                           ack_err;

  // write-back beats, judged at the channel and queued
  logic                                           wb_room;
  logic                                           wb_take;
  logic                                           wb_agent_live;
  logic                                           wb_match;
  logic                                           wb_bad;
  home_err_e                                      wb_code;
  logic                                           open_q;
  logic      [HOME_AGENT_W-1:0]                   open_agent_q;
  logic      [ HOME_LINE_W-1:0]                   open_line_q;
  logic                                           open_abandon;
  logic                                           open_await;
  logic      [   HOME_WBUF_W:0]                   wb_need_q;
  logic                                           wb_need_up;
  logic                                           wb_need_down;
  logic                                           wb_out_beat0;
  logic                                           wb_short;
  logic      [             1:0]                   wb_flight_q;
  logic      [   WB_FLIGHT-1:0][HOME_AGENT_W-1:0] flight_agent_q;
  logic      [   WB_FLIGHT-1:0][HOME_AGENT_W-1:0] flight_agent_next;
  logic                                           wb_flight_up;
  logic                                           wb_flight_down;
  wb_beat_t                                       wb_in;
  logic                                           wb_valid;
  wb_beat_t                                       wb_head;
  logic                                           wb_pop;
  logic                                           wb_err;
  logic                                           wb_hold;
  logic                                           hold_send;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  logic                                           hold_valid_q;
  // verilator lint_on UNUSEDSIGNAL
  home_wb_t                                       hold_q;
  logic                                           beat1_valid_q;
  home_wb_t                                       beat1_q;
  logic                                           beat1_sent;

  // agent ready and sweep
  logic      [ HOME_AGENTS-1:0]                   agent_ready_q;
  logic      [ HOME_AGENTS-1:0]                   sweep_mask_q;
  logic      [ HOME_AGENTS-1:0]                   refall_q;
  logic      [ HOME_AGENTS-1:0]                   agent_fell;
  logic      [ HOME_AGENTS-1:0]                   sweep_clear;

  // error report
  logic                                           err_valid_q;
  home_err_t                                      err_q;
  home_err_t                                      err_next;

  // The channel readies come from flops only, because a ready that waited for the checks,
  // the table or the data path would run from the input ports to the output ports in the same
  // cycle. Requests and CompAcks are decided straight from the channel when nothing waits.
  assign home_agent_req_ready = home_ready && req_room;
  assign home_agent_ack_ready = home_ready && ack_room;
  assign home_agent_wb_ready  = home_ready && wb_room && !(open_q && wb_short);
  assign req_take             = agent_home_req_valid && home_agent_req_ready;
  assign ack_take             = agent_home_ack_valid && home_agent_ack_ready;
  assign wb_take              = agent_home_wb_valid && home_agent_wb_ready;

  // requests
  fau_home_ingress_skid #(
      .WIDTH($bits(home_req_t))
  ) u_req_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_room       (req_room),
      .in_take       (req_take),
      .in_data       (agent_home_req),
      .in_agent      (agent_home_req.agent),
      .in_live       (agent_home_ready[agent_home_req.agent]),
      .out_valid     (req_valid),
      .out_waiting   (req_waiting),
      .out_wait_agent(req_wait_agent),
      .out_wait_live (req_wait_live),
      .out_wait_data (req_wait),
      .out_data      (req),
      .out_live      (req_live),
      .out_gone      (req_gone),
      .out_gone_held (req_gone_held),
      .out_done      (req_done),
      // verilator lint_off PINCONNECTEMPTY
      .wait_agents   (),
      // verilator lint_on PINCONNECTEMPTY
      .agent_fell    (agent_fell)
  );

  // errors take the single report slot in the order request, CompAck, write-back
  assign req_reserved = req.op[1];
  assign req_bad = !req_live || req_reserved;
  assign req_code = !req_live ? HOME_ERR_NOT_READY : HOME_ERR_OPCODE;
  assign req_err = req_valid && home_ready && req_bad;

  // A request taken now is checked with the channel's agent directly and a waiting one from
  // the skid's flops, and the two are joined last, because this decision reaches the table's
  // search in the same cycle.
  assign agent_open = agent_home_ready & ~sweep_mask_q;
  assign req_in_ok = agent_open[agent_home_req.agent] && !agent_home_req.op[1];
  assign req_wait_ok = req_wait_live && !req_wait.op[1] && !sweep_mask_q[req_wait_agent];
  assign req_pass = req_waiting ? req_wait_ok : (req_take && req_in_ok);
  assign req_take_ready = alloc_found && table_ingress_req_ready;
  assign req_accept = req_pass && home_ready && req_take_ready;
  assign req_done = req_err || req_accept;

  // free entry pick, lowest index first by a tree of pairs
  for (genvar level = 0; level < HOME_REQ_W; level++) begin : g_pick
    localparam int unsigned NODES = HOME_REQS >> (level + 1);
    logic [NODES-1:0] found;
    logic [  level:0] index [NODES];
    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level == 0) begin : g_leaf
        assign found[node] = free_q[2*node] || free_q[2*node+1];
        assign index[node] = !free_q[2*node];
      end else begin : g_inner
        logic low_found;
        assign low_found = g_pick[level-1].found[2*node];
        assign found[node] = low_found || g_pick[level-1].found[2*node+1];
        assign index[node] = low_found ? {1'b0, g_pick[level-1].index[2*node]} :
            {1'b1, g_pick[level-1].index[2*node+1]};
      end
    end
  end

  assign alloc_found = g_pick[HOME_REQ_W-1].found[0];
  assign alloc_entry = g_pick[HOME_REQ_W-1].index[0];

  // free bitmap
  assign free_set = HOME_REQS'(table_ingress_rb_free_valid) << table_ingress_rb_free_entry;
  assign free_clr = HOME_REQS'(req_accept) << alloc_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_q <= '1;
    else if (table_ingress_rb_free_valid || req_accept) free_q <= (free_q & ~free_clr) | free_set;
  end

  // request buffer, written whenever a request waits because the entry picked is free anyway
  always_ff @(posedge clk) begin
    if (req_valid && alloc_found) begin
      rb_q[alloc_entry].agent <= req.agent;
      rb_q[alloc_entry].trk   <= req.trk;
      rb_q[alloc_entry].op    <= req.op;
    end
  end

  // requests of a reset agent that are still queued complete without a fill, even when the
  // agent is back by the time they reach the head of their queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < HOME_REQS; e++) rb_gone_q[e] <= 1'b0;
    end else begin
      for (int e = 0; e < HOME_REQS; e++) begin
        if (req_valid && alloc_found && (alloc_entry == HOME_REQ_W'(e))) rb_gone_q[e] <= req_gone;
        else if (agent_fell[rb_q[e].agent]) rb_gone_q[e] <= 1'b1;
      end
    end
  end

  always_comb begin
    ingress_table_rb_rd      = rb_q[table_ingress_rb_rd_entry];
    ingress_table_rb_rd.gone = rb_gone_q[table_ingress_rb_rd_entry];
  end

  // The gone flags passed to the table leave out a fall in the current cycle, because the port's
  // ready would reach the table too late. The table sees that fall in ingress_agent_ready one
  // cycle later, and the buffer entry records it at once.
  assign ingress_table_req_valid = req_accept;
  assign ingress_table_req.entry = alloc_entry;
  assign ingress_table_req.req.agent = req.agent;
  assign ingress_table_req.req.trk = req.trk;
  assign ingress_table_req.req.op = req.op;
  assign ingress_table_req.req.gone = req_gone_held;
  assign ingress_table_req.line = req.line;
  assign ingress_regs_req_event = req_accept;

  // CompAck
  fau_home_ingress_skid #(
      .WIDTH($bits(home_ack_t))
  ) u_ack_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_room       (ack_room),
      .in_take       (ack_take),
      .in_data       (agent_home_ack),
      .in_agent      (agent_home_ack.agent),
      .in_live       (agent_home_ready[agent_home_ack.agent]),
      .out_valid     (ack_valid),
      // verilator lint_off PINCONNECTEMPTY
      .out_waiting   (),
      .out_wait_agent(),
      .out_wait_live (),
      .out_wait_data (),
      // verilator lint_on PINCONNECTEMPTY
      .out_data      (ack),
      .out_live      (ack_live),
      // verilator lint_off PINCONNECTEMPTY
      .out_gone      (),
      // verilator lint_on PINCONNECTEMPTY
      .out_gone_held (ack_gone_held),
      .out_done      (ack_done),
      .wait_agents   (ingress_table_ack_agents),
      .agent_fell    (agent_fell)
  );

  // A CompAck taken before its agent went down still goes to the table, because a write-back
  // of the requester may wait for it there. It is marked so that a miss is not logged.
  assign ack_err = ack_valid && home_ready && !ack_live && !req_err;
  assign ingress_table_ack_valid = ack_valid && home_ready && ack_live;
  assign ingress_table_ack = ack;
  assign ingress_table_ack_gone = ack_gone_held;
  assign ack_done = ack_err || (ack_valid && home_ready && ack_live && table_ingress_ack_ready);

  // write-back beats
  // Beats are judged against the write-back open at the channel, so that a beat 0 whose agent
  // goes down before its beat 1 arrives is abandoned there, and a write-back whose two beats
  // were both taken is always passed on. Beat 0 waits in the hold until its beat 1 reaches the
  // head of the queue, which keeps half write-backs out of the data path.
  assign open_abandon = open_q && !agent_home_ready[open_agent_q];
  assign open_await = open_q && !open_abandon;

  assign wb_agent_live = agent_home_ready[agent_home_wb.agent];
  assign wb_match = open_await && (agent_home_wb.agent == open_agent_q) &&
      (agent_home_wb.line == open_line_q);
  assign wb_bad = !wb_agent_live || (agent_home_wb.beat ? !wb_match : open_await);
  assign wb_code = !wb_agent_live ? HOME_ERR_NOT_READY : HOME_ERR_WB_BEAT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else if ((wb_take && !wb_bad) || open_abandon)
      open_q <= wb_take && !wb_bad && !agent_home_wb.beat;
  end

  always_ff @(posedge clk) begin
    if (wb_take && !wb_bad && !agent_home_wb.beat) begin
      open_agent_q <= agent_home_wb.agent;
      open_line_q  <= agent_home_wb.line;
    end
  end

  // While a write-back is open, the channel waits until the write buffer has a line for it and
  // for every write-back ahead of it in ingress, so that a full buffer holds back beat 1. It
  // also waits while two whole write-backs have not reached the line table yet. A write-back
  // is judged against the transaction active when its header arrives there, so it must not
  // queue long after its agent could have been reset.
  assign wb_need_up = wb_take && !wb_bad && !agent_home_wb.beat;
  assign wb_out_beat0 = ingress_data_wb_valid && data_ingress_wb_ready && !ingress_data_wb.beat;
  assign wb_need_down = open_abandon || wb_out_beat0;
  assign wb_flight_up = wb_take && !wb_bad && agent_home_wb.beat;
  assign wb_flight_down = data_table_wb_valid && table_data_wb_ready;
  assign wb_short = (wb_need_q > data_ingress_wbuf_free) || (32'(wb_flight_q) >= WB_FLIGHT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_flight_q <= '0;
    else if (wb_flight_up != wb_flight_down)
      wb_flight_q <= wb_flight_up ? wb_flight_q + 2'd1 : wb_flight_q - 2'd1;
  end

  // agents of the whole write-backs on their way to the line table, oldest first
  // The line table keeps these agents out of the snoop filter's sweep, because a write-back
  // taken whole before its agent's ready fell is judged against what the agent held then.
  always_comb begin
    flight_agent_next = flight_agent_q;
    if (wb_flight_down) flight_agent_next[0] = flight_agent_q[1];
    if (wb_flight_up) begin
      if ((wb_flight_q - 2'(wb_flight_down)) == 2'd0) flight_agent_next[0] = agent_home_wb.agent;
      else flight_agent_next[1] = agent_home_wb.agent;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_flight_up || wb_flight_down) flight_agent_q <= flight_agent_next;
  end

  always_comb begin
    ingress_table_wb_agents = '0;
    for (int i = 0; i < WB_FLIGHT; i++) begin
      if (32'(wb_flight_q) > i) ingress_table_wb_agents[flight_agent_q[i]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_need_q <= '0;
    else if (wb_need_up || wb_need_down)
      wb_need_q <= wb_need_q + (HOME_WBUF_W + 1)'(wb_need_up) - (HOME_WBUF_W + 1)'(open_abandon) -
          (HOME_WBUF_W + 1)'(wb_out_beat0);
  end

  assign wb_in.wb   = agent_home_wb;
  assign wb_in.bad  = wb_bad;
  assign wb_in.code = wb_code;

  fau_fifo #(
      .DEPTH(WB_DEPTH),
      .WIDTH($bits(wb_beat_t))
  ) u_wb_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wb_take),
      .push_ready(wb_room),
      .push_data (wb_in),
      .pop_valid (wb_valid),
      .pop_ready (wb_pop),
      .pop_data  (wb_head),
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // a good beat 0 replaces a hold whose write-back was abandoned at the channel
  assign wb_err = wb_valid && wb_head.bad && !req_err && !ack_err;
  assign wb_hold = wb_valid && !wb_head.bad && !wb_head.wb.beat;
  assign hold_send = wb_valid && !wb_head.bad && wb_head.wb.beat && !beat1_valid_q;
  assign wb_pop = wb_err || wb_hold || (hold_send && data_ingress_wb_ready);
  assign beat1_sent = beat1_valid_q && data_ingress_wb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q  <= 1'b0;
      beat1_valid_q <= 1'b0;
    end else begin
      if (wb_hold) hold_valid_q <= 1'b1;
      else if (hold_send && data_ingress_wb_ready) hold_valid_q <= 1'b0;

      if (hold_send && data_ingress_wb_ready) beat1_valid_q <= 1'b1;
      else if (beat1_sent) beat1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_hold) hold_q <= wb_head.wb;
    if (hold_send && data_ingress_wb_ready) beat1_q <= wb_head.wb;
  end

  assign ingress_data_wb_valid = beat1_valid_q || hold_send;
  assign ingress_data_wb       = beat1_valid_q ? beat1_q : hold_q;

  // agent ready and sweep mask
  // a bit that falls again while it is pending is kept through the next done
  // report, because that sweep may have latched the mask before the new fall
  assign agent_fell            = agent_ready_q & ~agent_home_ready;
  assign sweep_clear           = sf_ingress_sweep_done_valid ? sf_ingress_sweep_done_mask : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agent_ready_q <= '0;
      sweep_mask_q  <= '0;
      refall_q      <= '0;
    end else begin
      agent_ready_q <= agent_home_ready;
      sweep_mask_q  <= (sweep_mask_q & ~(sweep_clear & ~refall_q)) | agent_fell;
      refall_q      <= (refall_q & ~sweep_clear) | (agent_fell & sweep_mask_q & ~sweep_clear);
    end
  end

  assign ingress_agent_ready = agent_ready_q;
  assign ingress_sweep_mask  = sweep_mask_q;

  // error report
  always_comb begin
    err_next = '0;
    if (req_err) begin
      err_next.code  = req_code;
      err_next.agent = req.agent;
      err_next.aux   = 8'(req.trk);
      err_next.line  = req.line;
    end else if (ack_err) begin
      err_next.code  = HOME_ERR_NOT_READY;
      err_next.agent = ack.agent;
      err_next.line  = ack.line;
    end else if (wb_err) begin
      err_next.code  = wb_head.code;
      err_next.agent = wb_head.wb.agent;
      err_next.line  = wb_head.wb.line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_valid_q <= 1'b0;
    else err_valid_q <= req_err || ack_err || wb_err;
  end

  always_ff @(posedge clk) begin
    if (req_err || ack_err || wb_err) err_q <= err_next;
  end

  assign ingress_regs_err_valid = err_valid_q;
  assign ingress_regs_err       = err_q;

endmodule
