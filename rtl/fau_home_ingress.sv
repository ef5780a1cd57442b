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
    input  logic                           table_ingress_ack_ready,
    output logic                           ingress_data_wb_valid,
    output home_wb_t                       ingress_data_wb,
    input  logic                           data_ingress_wb_ready,
    output logic         [HOME_AGENTS-1:0] ingress_agent_ready,
    output logic         [HOME_AGENTS-1:0] ingress_sweep_mask,
    input  logic                           sf_ingress_sweep_done_valid,
    input  logic         [HOME_AGENTS-1:0] sf_ingress_sweep_done_mask,
    output logic                           ingress_regs_err_valid,
    output home_err_t                      ingress_regs_err,
    output logic                           ingress_regs_req_event
);

  // request checks and buffer
  logic                        req_agent_live;
  logic                        req_reserved;
  logic                        req_bad;
  logic                        req_err;
  logic                        req_accept;
  logic                        req_take_ready;
  home_err_e                   req_code;
  home_rb_t                    rb_q           [HOME_REQS];
  logic      [  HOME_REQS-1:0] rb_gone_q;
  logic      [  HOME_REQS-1:0] free_q;
  logic      [  HOME_REQS-1:0] free_set;
  logic      [  HOME_REQS-1:0] free_clr;
  logic                        alloc_found;
  logic      [ HOME_REQ_W-1:0] alloc_entry;

  // CompAck
  logic                        ack_agent_live;
  logic                        ack_err;
  logic                        ack_err_grant;

  // write-back beats
  logic                        wb_agent_live;
  logic                        wb_bad;
  logic                        wb_err;
  logic                        wb_err_grant;
  logic                        wb_take;
  logic                        wb_take_beat0;
  logic                        wb_take_beat1;
  logic                        wb_match;
  home_err_e                   wb_code;
  logic                        hold_valid_q;
  home_wb_t                    hold_q;
  logic                        beat1_valid_q;
  home_wb_t                    beat1_q;
  logic                        hold_abandon;
  logic                        await_beat1;
  logic                        hold_send;
  logic                        hold_free;
  logic                        beat1_sent;

  // agent ready and sweep
  logic      [HOME_AGENTS-1:0] agent_ready_q;
  logic      [HOME_AGENTS-1:0] sweep_mask_q;
  logic      [HOME_AGENTS-1:0] refall_q;
  logic      [HOME_AGENTS-1:0] agent_fell;
  logic      [HOME_AGENTS-1:0] sweep_clear;

  // error report
  logic                        err_valid_q;
  home_err_t                   err_q;
  home_err_t                   err_next;

  // request checks
  assign req_agent_live = agent_home_ready[agent_home_req.agent];
  assign req_reserved = agent_home_req.op[1];
  assign req_bad = !req_agent_live || req_reserved;
  assign req_code = !req_agent_live ? HOME_ERR_NOT_READY : HOME_ERR_OPCODE;
  assign req_take_ready = !ingress_sweep_mask[agent_home_req.agent] && alloc_found &&
      table_ingress_req_ready;

  // errors take the single report slot in the order request, CompAck, write-back
  assign home_agent_req_ready = home_ready && (req_bad || req_take_ready);
  assign req_err = agent_home_req_valid && home_ready && req_bad;
  assign req_accept = agent_home_req_valid && home_ready && !req_bad && req_take_ready;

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

  // request buffer
  always_ff @(posedge clk) begin
    if (req_accept) begin
      rb_q[alloc_entry].agent <= agent_home_req.agent;
      rb_q[alloc_entry].trk   <= agent_home_req.trk;
      rb_q[alloc_entry].op    <= agent_home_req.op;
    end
  end

  // requests of a reset agent that are still queued complete without a fill, even when the
  // agent is back by the time they reach the head of their queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < HOME_REQS; e++) rb_gone_q[e] <= 1'b0;
    end else begin
      for (int e = 0; e < HOME_REQS; e++) begin
        if (req_accept && (alloc_entry == HOME_REQ_W'(e))) rb_gone_q[e] <= 1'b0;
        else if (agent_fell[rb_q[e].agent]) rb_gone_q[e] <= 1'b1;
      end
    end
  end

  always_comb begin
    ingress_table_rb_rd      = rb_q[table_ingress_rb_rd_entry];
    ingress_table_rb_rd.gone = rb_gone_q[table_ingress_rb_rd_entry];
  end

  assign ingress_table_req_valid = req_accept;
  assign ingress_table_req.entry = alloc_entry;
  assign ingress_table_req.req.agent = agent_home_req.agent;
  assign ingress_table_req.req.trk = agent_home_req.trk;
  assign ingress_table_req.req.op = agent_home_req.op;
  assign ingress_table_req.req.gone = 1'b0;
  assign ingress_table_req.line = agent_home_req.line;
  assign ingress_regs_req_event = req_accept;

  // CompAck
  assign ack_agent_live = agent_home_ready[agent_home_ack.agent];
  assign ack_err_grant = !req_err;
  assign home_agent_ack_ready          = home_ready &&
      (ack_agent_live ? table_ingress_ack_ready : ack_err_grant);
  assign ack_err = agent_home_ack_valid && home_ready && !ack_agent_live && ack_err_grant;
  assign ingress_table_ack_valid = agent_home_ack_valid && home_ready && ack_agent_live;
  assign ingress_table_ack = agent_home_ack;

  // write-back beats
  // beat 0 waits here until its beat 1 passes the checks, and beat 1 is taken
  // only in a cycle where the data path takes beat 0. This keeps half
  // write-backs out of the data path and leaves the write buffer as the only
  // place where taken write-backs wait.
  assign hold_abandon = hold_valid_q && !agent_home_ready[hold_q.agent];
  assign await_beat1 = hold_valid_q && !hold_abandon;
  assign hold_free = !hold_valid_q || hold_abandon;
  assign beat1_sent = beat1_valid_q && data_ingress_wb_ready;

  assign wb_agent_live = agent_home_ready[agent_home_wb.agent];
  assign wb_match = await_beat1 && (agent_home_wb.agent == hold_q.agent) &&
      (agent_home_wb.line == hold_q.line);
  assign wb_bad = !wb_agent_live || (agent_home_wb.beat ? !wb_match : await_beat1);
  assign wb_code = !wb_agent_live ? HOME_ERR_NOT_READY : HOME_ERR_WB_BEAT;
  assign wb_err_grant = !req_err && !(agent_home_ack_valid && home_ready && !ack_agent_live);

  assign hold_send = agent_home_wb_valid && home_ready && agent_home_wb.beat && !wb_bad &&
      !beat1_valid_q;

  assign home_agent_wb_ready = home_ready &&
      (wb_bad ? wb_err_grant : (agent_home_wb.beat ? (!beat1_valid_q && data_ingress_wb_ready) :
                                                     hold_free));
  assign wb_take = agent_home_wb_valid && home_agent_wb_ready;
  assign wb_err = wb_take && wb_bad;
  assign wb_take_beat0 = wb_take && !wb_bad && !agent_home_wb.beat;
  assign wb_take_beat1 = wb_take && !wb_bad && agent_home_wb.beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q  <= 1'b0;
      beat1_valid_q <= 1'b0;
    end else begin
      if (wb_take_beat0) hold_valid_q <= 1'b1;
      else if (hold_abandon || wb_take_beat1) hold_valid_q <= 1'b0;

      if (wb_take_beat1) beat1_valid_q <= 1'b1;
      else if (beat1_sent) beat1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_take_beat0) hold_q <= agent_home_wb;
    if (wb_take_beat1) beat1_q <= agent_home_wb;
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
      err_next.agent = agent_home_req.agent;
      err_next.aux   = 8'(agent_home_req.trk);
      err_next.line  = agent_home_req.line;
    end else if (ack_err) begin
      err_next.code  = HOME_ERR_NOT_READY;
      err_next.agent = agent_home_ack.agent;
      err_next.line  = agent_home_ack.line;
    end else if (wb_err) begin
      err_next.code  = wb_code;
      err_next.agent = agent_home_wb.agent;
      err_next.line  = agent_home_wb.line;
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
