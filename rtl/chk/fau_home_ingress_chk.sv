module fau_home_ingress_chk
  import fau_home_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           home_ready,
    input logic                           agent_home_req_valid,
    input home_req_t                      agent_home_req,
    input logic                           home_agent_req_ready,
    input logic                           agent_home_ack_valid,
    input home_ack_t                      agent_home_ack,
    input logic                           home_agent_ack_ready,
    input logic                           agent_home_wb_valid,
    input home_wb_t                       agent_home_wb,
    input logic                           home_agent_wb_ready,
    input logic         [HOME_AGENTS-1:0] agent_home_ready,
    input logic                           ingress_table_req_valid,
    input home_newreq_t                   ingress_table_req,
    input logic                           table_ingress_req_ready,
    input logic                           table_ingress_rb_free_valid,
    input logic         [ HOME_REQ_W-1:0] table_ingress_rb_free_entry,
    input logic                           ingress_table_ack_valid,
    input home_ack_t                      ingress_table_ack,
    input logic                           ingress_table_ack_gone,
    input logic                           table_ingress_ack_ready,
    input logic                           ingress_data_wb_valid,
    input home_wb_t                       ingress_data_wb,
    input logic                           data_ingress_wb_ready,
    input logic         [HOME_AGENTS-1:0] ingress_agent_ready,
    input logic         [HOME_AGENTS-1:0] ingress_sweep_mask,
    input logic                           ingress_regs_err_valid,
    input home_err_t                      ingress_regs_err,
    input logic                           ingress_regs_req_event,
    input logic         [  HOME_REQS-1:0] free_q,
    input logic                           hold_valid_q,
    input logic                           beat1_valid_q,
    input logic         [HOME_AGENTS-1:0] agent_fell
);

  localparam int unsigned QUEUE = 4;
  localparam int unsigned SKID_DEPTH = 2;

  typedef struct packed {
    home_req_t req;
    logic      live;
    logic      gone;
  } req_model_t;

  typedef struct packed {
    home_ack_t ack;
    logic      live;
    logic      gone;
  } ack_model_t;

  typedef struct packed {
    home_wb_t  wb;
    logic      bad;
    home_err_e code;
  } wb_model_t;

  logic             req_take;
  logic             ack_take;
  logic             wb_take;
  logic             wb_out_take;
  logic             wb_live;
  logic             out_beat1_q;
  home_wb_t         out_beat0_q;
  logic             in_beat1_q;
  home_wb_t         in_beat0_q;
  logic             wb_error_expected;
  logic             error_expected;
  home_err_t        error_next;
  home_err_t        error_q;

  // transfers taken at the channels and not yet passed on or dropped, oldest first
  req_model_t       req_q             [QUEUE];
  ack_model_t       ack_q             [QUEUE];
  wb_model_t        wb_q              [QUEUE];
  logic       [2:0] req_count_q;
  logic       [2:0] ack_count_q;
  logic       [2:0] wb_count_q;
  req_model_t       req_in;
  ack_model_t       ack_in;
  wb_model_t        wb_in;
  logic             req_head_valid;
  req_model_t       req_head;
  logic             ack_head_valid;
  ack_model_t       ack_head;
  logic             wb_head_valid;
  wb_model_t        wb_head;
  logic             req_err;
  logic             ack_err;
  logic             wb_err;
  logic             req_done;
  logic             ack_done;
  logic             wb_done;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  assign req_take    = agent_home_req_valid && home_agent_req_ready;
  assign ack_take    = agent_home_ack_valid && home_agent_ack_ready;
  assign wb_take     = agent_home_wb_valid && home_agent_wb_ready;
  assign wb_out_take = ingress_data_wb_valid && data_ingress_wb_ready;
  assign wb_live     = agent_home_ready[agent_home_wb.agent];

  // beats seen at the write-back channel, independent of the hold registers
  // a half write-back is forgotten when its agent goes down
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat1_q <= 1'b0;
      in_beat0_q <= '0;
    end else begin
      if (in_beat1_q && !agent_home_ready[in_beat0_q.agent]) in_beat1_q <= 1'b0;
      if (wb_take && wb_live && !wb_error_expected) begin
        in_beat1_q <= !agent_home_wb.beat;
        in_beat0_q <= agent_home_wb;
      end
    end
  end

  always_comb begin
    wb_error_expected = !wb_live;
    if (in_beat1_q && agent_home_ready[in_beat0_q.agent]) begin
      wb_error_expected = wb_error_expected || !agent_home_wb.beat ||
          (agent_home_wb.agent != in_beat0_q.agent) || (agent_home_wb.line != in_beat0_q.line);
    end else begin
      wb_error_expected = wb_error_expected || agent_home_wb.beat;
    end
  end

  // the oldest waiting transfer, or the one taken now when none waits, with the falls of its
  // agent before this cycle
  assign req_in.req = agent_home_req;
  assign req_in.live = agent_home_ready[agent_home_req.agent];
  assign req_in.gone = 1'b0;
  assign ack_in.ack = agent_home_ack;
  assign ack_in.live = agent_home_ready[agent_home_ack.agent];
  assign ack_in.gone = 1'b0;
  assign wb_in.wb = agent_home_wb;
  assign wb_in.bad = wb_error_expected;
  assign wb_in.code = wb_live ? HOME_ERR_WB_BEAT : HOME_ERR_NOT_READY;

  always_comb begin
    req_head_valid = (req_count_q != '0) || req_take;
    req_head       = (req_count_q != '0) ? req_q[0] : req_in;
    ack_head_valid = (ack_count_q != '0) || ack_take;
    ack_head       = (ack_count_q != '0) ? ack_q[0] : ack_in;
    wb_head_valid = (wb_count_q != '0);
    wb_head       = wb_q[0];
  end

  // errors take one report a cycle, requests first, then CompAcks, then write-back beats
  assign req_err = req_head_valid && home_ready && (!req_head.live || req_head.req.op[1]);
  assign ack_err = ack_head_valid && home_ready && !ack_head.live && !req_err;
  assign wb_err = wb_head_valid && wb_head.bad && !req_err && !ack_err;
  assign error_expected = req_err || ack_err || wb_err;

  assign req_done = req_err || ingress_table_req_valid;
  assign ack_done = ack_err || ingress_table_ack_valid;
  assign wb_done = wb_err || (wb_head_valid && !wb_head.bad && !wb_head.wb.beat) ||
      (wb_out_take && !ingress_data_wb.beat);

  always_comb begin
    error_next = '0;
    if (req_err) begin
      error_next.code  = req_head.live ? HOME_ERR_OPCODE : HOME_ERR_NOT_READY;
      error_next.agent = req_head.req.agent;
      error_next.aux   = 8'(req_head.req.trk);
      error_next.line  = req_head.req.line;
    end else if (ack_err) begin
      error_next.code  = HOME_ERR_NOT_READY;
      error_next.agent = ack_head.ack.agent;
      error_next.line  = ack_head.ack.line;
    end else if (wb_err) begin
      error_next.code  = wb_head.code;
      error_next.agent = wb_head.wb.agent;
      error_next.line  = wb_head.wb.line;
    end
  end

  always_ff @(posedge clk) begin
    error_q <= error_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_count_q <= '0;
      ack_count_q <= '0;
      wb_count_q  <= '0;
    end else begin
      for (int i = 0; i < QUEUE; i++) begin
        req_q[i].gone <= req_q[i].gone || agent_fell[req_q[i].req.agent];
        ack_q[i].gone <= ack_q[i].gone || agent_fell[ack_q[i].ack.agent];
      end
      if (req_count_q != '0 && req_done) begin
        for (int i = 0; i < QUEUE - 1; i++) begin
          req_q[i]      <= req_q[i+1];
          req_q[i].gone <= req_q[i+1].gone || agent_fell[req_q[i+1].req.agent];
        end
      end
      if (req_take && !(req_count_q == '0 && req_done)) begin
        req_q[32'(req_count_q)-32'(req_count_q!='0&&req_done)] <= req_in;
      end
      req_count_q <= req_count_q + 3'(req_take) - 3'(req_head_valid && req_done);

      if (ack_count_q != '0 && ack_done) begin
        for (int i = 0; i < QUEUE - 1; i++) begin
          ack_q[i]      <= ack_q[i+1];
          ack_q[i].gone <= ack_q[i+1].gone || agent_fell[ack_q[i+1].ack.agent];
        end
      end
      if (ack_take && !(ack_count_q == '0 && ack_done)) begin
        ack_q[32'(ack_count_q)-32'(ack_count_q!='0&&ack_done)] <= ack_in;
      end
      ack_count_q <= ack_count_q + 3'(ack_take) - 3'(ack_head_valid && ack_done);

      if (wb_head_valid && wb_done) begin
        for (int i = 0; i < QUEUE - 1; i++) wb_q[i] <= wb_q[i+1];
      end
      if (wb_take) wb_q[32'(wb_count_q)-32'(wb_head_valid&&wb_done)] <= wb_in;
      wb_count_q <= wb_count_q + 3'(wb_take) - 3'(wb_head_valid && wb_done);
    end
  end

  // beats passed to the data path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat1_q <= 1'b0;
      out_beat0_q <= '0;
    end else if (wb_out_take) begin
      out_beat1_q <= !ingress_data_wb.beat;
      out_beat0_q <= ingress_data_wb;
    end
  end

  // quiet while the home is not ready
  a_quiet_readies :
  assert property (!home_ready |-> !home_agent_req_ready && !home_agent_ack_ready &&
      !home_agent_wb_ready);

  a_quiet_table :
  assert property (!home_ready |-> !ingress_table_req_valid && !ingress_table_ack_valid);

  // the channels hold at most the skid depth behind their readies
  a_skid_depth :
  assert property (int'(req_count_q) <= SKID_DEPTH && int'(ack_count_q) <= SKID_DEPTH &&
      int'(wb_count_q) <= SKID_DEPTH);

  // requests
  a_req_valid_only_when_ready :
  assert property (ingress_table_req_valid |-> table_ingress_req_ready);

  a_req_entry_free :
  assert property (ingress_table_req_valid |-> free_q[ingress_table_req.entry]);

  a_req_forwarded_in_order :
  assert property (ingress_table_req_valid |-> req_head_valid && ingress_table_req.line ==
      req_head.req.line && ingress_table_req.req.agent == req_head.req.agent &&
      ingress_table_req.req.trk == req_head.req.trk && ingress_table_req.req.op ==
      req_head.req.op && ingress_table_req.req.gone == req_head.gone);

  a_req_checked :
  assert property (ingress_table_req_valid |-> req_head.live && !req_head.req.op[1] &&
      !ingress_sweep_mask[req_head.req.agent]);

  a_req_swept_waits :
  assert property (req_head_valid && ingress_sweep_mask[req_head.req.agent] |->
      !ingress_table_req_valid);

  a_req_event :
  assert property (ingress_regs_req_event == ingress_table_req_valid);

  a_free_of_busy_entry :
  assert property (table_ingress_rb_free_valid |-> !free_q[table_ingress_rb_free_entry]);

  // CompAcks, also those whose agent went down while they waited
  a_ack_forwarded_in_order :
  assert property (ingress_table_ack_valid |-> ack_head_valid && ack_head.live &&
      ingress_table_ack == ack_head.ack && ingress_table_ack_gone == ack_head.gone);

  a_ack_taken :
  assert property (ack_head_valid && home_ready && ack_head.live &&
      table_ingress_ack_ready |-> ingress_table_ack_valid);

  // write-back beats to the data path
  a_wb_out_beat1_stable :
  assert property (ingress_data_wb_valid && ingress_data_wb.beat && !data_ingress_wb_ready |=>
      ingress_data_wb_valid && $stable(
      ingress_data_wb
  ));

  a_wb_out_beat0_stable :
  assert property (ingress_data_wb_valid && !ingress_data_wb.beat && !data_ingress_wb_ready |=>
      ingress_data_wb_valid && $stable(
      ingress_data_wb
  ));

  a_wb_out_beat_order :
  assert property (wb_out_take |-> ingress_data_wb.beat == out_beat1_q);

  a_wb_out_same_line :
  assert property (wb_out_take && ingress_data_wb.beat |-> ingress_data_wb.agent ==
      out_beat0_q.agent && ingress_data_wb.line == out_beat0_q.line);

  a_wb_out_beat0_with_beat1 :
  assert property (wb_out_take && !ingress_data_wb.beat |-> wb_head_valid && !wb_head.bad &&
      wb_head.wb.beat && wb_head.wb.agent == ingress_data_wb.agent &&
      wb_head.wb.line == ingress_data_wb.line);

  a_wb_beat1_hold :
  assert property (wb_head_valid && !wb_head.bad && wb_head.wb.beat |-> hold_valid_q);

  a_wb_out_beat0_alone :
  assert property (ingress_data_wb_valid && !ingress_data_wb.beat |-> !beat1_valid_q);

  // errors, one report a cycle for every message taken and dropped
  a_error_reported :
  assert property (error_expected |=> ingress_regs_err_valid && ingress_regs_err == error_q);

  a_error_only_when_expected :
  assert property (ingress_regs_err_valid |-> $past(error_expected));

  // agent ready and sweep mask
  a_agent_ready_registered :
  assert property ($past(rst_n) |-> ingress_agent_ready == $past(agent_home_ready));

  a_fall_sets_mask :
  assert property ((ingress_sweep_mask & $past(agent_fell)) == $past(agent_fell));

  a_mask_set_only_by_fall :
  assert property ((ingress_sweep_mask & ~$past(ingress_sweep_mask) & ~$past(agent_fell)) == '0);

endmodule

bind fau_home_ingress fau_home_ingress_chk u_fau_home_ingress_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .home_ready                 (home_ready),
    .agent_home_req_valid       (agent_home_req_valid),
    .agent_home_req             (agent_home_req),
    .home_agent_req_ready       (home_agent_req_ready),
    .agent_home_ack_valid       (agent_home_ack_valid),
    .agent_home_ack             (agent_home_ack),
    .home_agent_ack_ready       (home_agent_ack_ready),
    .agent_home_wb_valid        (agent_home_wb_valid),
    .agent_home_wb              (agent_home_wb),
    .home_agent_wb_ready        (home_agent_wb_ready),
    .agent_home_ready           (agent_home_ready),
    .ingress_table_req_valid    (ingress_table_req_valid),
    .ingress_table_req          (ingress_table_req),
    .table_ingress_req_ready    (table_ingress_req_ready),
    .table_ingress_rb_free_valid(table_ingress_rb_free_valid),
    .table_ingress_rb_free_entry(table_ingress_rb_free_entry),
    .ingress_table_ack_valid    (ingress_table_ack_valid),
    .ingress_table_ack          (ingress_table_ack),
    .ingress_table_ack_gone     (ingress_table_ack_gone),
    .table_ingress_ack_ready    (table_ingress_ack_ready),
    .ingress_data_wb_valid      (ingress_data_wb_valid),
    .ingress_data_wb            (ingress_data_wb),
    .data_ingress_wb_ready      (data_ingress_wb_ready),
    .ingress_agent_ready        (ingress_agent_ready),
    .ingress_sweep_mask         (ingress_sweep_mask),
    .ingress_regs_err_valid     (ingress_regs_err_valid),
    .ingress_regs_err           (ingress_regs_err),
    .ingress_regs_req_event     (ingress_regs_req_event),
    .free_q                     (free_q),
    .hold_valid_q               (hold_valid_q),
    .beat1_valid_q              (beat1_valid_q),
    .agent_fell                 (agent_fell)
);
