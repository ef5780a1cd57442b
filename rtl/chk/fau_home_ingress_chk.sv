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

  logic     req_take;
  logic     ack_take;
  logic     wb_take;
  logic     wb_out_take;
  logic     req_live;
  logic     ack_live;
  logic     wb_live;
  logic     out_beat1_q;
  home_wb_t out_beat0_q;
  logic     in_beat1_q;
  home_wb_t in_beat0_q;
  logic     wb_error_expected;
  logic     error_expected;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  assign req_take    = agent_home_req_valid && home_agent_req_ready;
  assign ack_take    = agent_home_ack_valid && home_agent_ack_ready;
  assign wb_take     = agent_home_wb_valid && home_agent_wb_ready;
  assign wb_out_take = ingress_data_wb_valid && data_ingress_wb_ready;
  assign req_live    = agent_home_ready[agent_home_req.agent];
  assign ack_live    = agent_home_ready[agent_home_ack.agent];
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

  assign error_expected = (req_take && (!req_live || agent_home_req.op[1])) ||
      (ack_take && !ack_live) || (wb_take && wb_error_expected);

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

  // requests
  a_req_valid_only_when_ready :
  assert property (ingress_table_req_valid |-> table_ingress_req_ready);

  a_req_entry_free :
  assert property (ingress_table_req_valid |-> free_q[ingress_table_req.entry]);

  a_req_forwarded_unchanged :
  assert property (ingress_table_req_valid |-> req_take && ingress_table_req.line ==
      agent_home_req.line && ingress_table_req.req.agent == agent_home_req.agent &&
      ingress_table_req.req.trk == agent_home_req.trk && ingress_table_req.req.op ==
      agent_home_req.op);

  a_req_checked :
  assert property (ingress_table_req_valid |-> req_live && !agent_home_req.op[1] &&
      !ingress_sweep_mask[agent_home_req.agent]);

  a_req_swept_waits :
  assert property (agent_home_req_valid && req_live && !agent_home_req.op[1] &&
      ingress_sweep_mask[agent_home_req.agent] |-> !home_agent_req_ready);

  a_req_event :
  assert property (ingress_regs_req_event == ingress_table_req_valid);

  a_free_of_busy_entry :
  assert property (table_ingress_rb_free_valid |-> !free_q[table_ingress_rb_free_entry]);

  // CompAcks
  a_ack_live :
  assert property (ingress_table_ack_valid |-> ack_live && ingress_table_ack == agent_home_ack);

  a_ack_taken_once :
  assert property (ingress_table_ack_valid && table_ingress_ack_ready |-> ack_take);

  // write-back beats to the data path
  // beat 0 is offered only beside its beat 1 at the channel, and may be
  // withdrawn with it when the agent goes down, so only beat 1 must hold still
  a_wb_out_beat1_stable :
  assert property (ingress_data_wb_valid && ingress_data_wb.beat && !data_ingress_wb_ready |=>
      ingress_data_wb_valid && $stable(
      ingress_data_wb
  ));

  a_wb_out_beat_order :
  assert property (wb_out_take |-> ingress_data_wb.beat == out_beat1_q);

  a_wb_out_same_line :
  assert property (wb_out_take && ingress_data_wb.beat |-> ingress_data_wb.agent ==
      out_beat0_q.agent && ingress_data_wb.line == out_beat0_q.line);

  a_wb_out_beat0_with_beat1 :
  assert property (wb_out_take && !ingress_data_wb.beat |-> wb_take && agent_home_wb.beat &&
      !wb_error_expected);

  a_wb_beat1_with_beat0 :
  assert property (wb_take && agent_home_wb.beat && !wb_error_expected |-> wb_out_take &&
      !ingress_data_wb.beat);

  a_wb_out_beat0_alone :
  assert property (ingress_data_wb_valid && !ingress_data_wb.beat |-> !beat1_valid_q);

  // errors, one report a cycle for every message taken and dropped
  a_error_reported :
  assert property (error_expected |=> ingress_regs_err_valid);

  a_error_only_when_expected :
  assert property (ingress_regs_err_valid |-> $past(error_expected));

  a_error_one_per_cycle :
  assert property (32'(req_take && (!req_live || agent_home_req.op[1])) +
      32'(ack_take && !ack_live) + 32'(wb_take && wb_error_expected) <= 1);

  a_error_code :
  assert property (ingress_regs_err_valid |-> ingress_regs_err.code inside
      {HOME_ERR_OPCODE, HOME_ERR_NOT_READY, HOME_ERR_WB_BEAT});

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
