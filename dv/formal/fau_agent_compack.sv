module fau_agent_compack
  import fau_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           ready,
    input logic           home_fau_req_ready,
    input logic           home_fau_ack_ready,
    input logic           home_fau_fill_valid,
    input fau_fill_t      home_fau_fill,
    input logic           home_fau_wb_ready,
    input logic           home_fau_snp_valid,
    input logic           home_fau_snprsp_ready,
    input fau_snp_t       home_fau_snp,
    input logic           sched_agent_readown_valid,
    input fau_readown_t   sched_agent_readown,
    input logic           sched_agent_compack_valid,
    input fau_compack_t   sched_agent_compack,
    input logic           sched_agent_snoop_ready,
    input logic           sched_agent_snoop_res_valid,
    input fau_snp_res_e   sched_agent_snoop_res,
    input logic           store_agent_fill_ready,
    input logic           store_agent_wb_valid,
    input fau_wb_t        store_agent_wb,
    input logic           store_agent_snp_valid,
    input fau_line_beat_t store_agent_snp
);

  logic                        fau_home_req_valid;
  fau_home_req_t               fau_home_req;
  logic                        fau_home_ack_valid;
  logic           [LINE_W-1:0] fau_home_ack_line;
  logic                        fau_home_fill_ready;
  logic                        fau_home_wb_valid;
  fau_wb_t                     fau_home_wb;
  logic                        fau_home_snp_ready;
  logic                        fau_home_snprsp_valid;
  fau_snprsp_t                 fau_home_snprsp;
  logic                        agent_sched_readown_ready;
  logic                        agent_sched_compack_ready;
  logic                        agent_sched_ack_done_valid;
  logic           [ LTE_W-1:0] agent_sched_ack_done_lte;
  logic                        agent_sched_snoop_valid;
  logic           [LINE_W-1:0] agent_sched_snoop_line;
  logic                        agent_store_fill_valid;
  fau_fill_beat_t              agent_store_fill;
  logic                        agent_store_wb_ready;
  logic                        agent_store_snp_ready;
  logic                        agent_regs_log_valid;
  fau_log_t                    agent_regs_log;

  localparam int unsigned QUEUE_RAM = NUM_LTE;
  localparam int unsigned QUEUE_SLOTS = QUEUE_RAM + 3;

  typedef enum logic [1:0] {
    ACK_IDLE   = 2'd0,
    ACK_QUEUED = 2'd1,
    ACK_SENT   = 2'd2
  } ack_e;

  logic                           started_q = 1'b0;
  ack_e                           ack_q            [    NUM_LTE];
  logic         [     LINE_W-1:0] ack_line_q       [    NUM_LTE];
  logic                           push;
  logic                           home_take;
  logic         [QUEUE_SLOTS-1:0] slot_valid;
  fau_compack_t                   slot             [QUEUE_SLOTS];
  logic         [            4:0] queued_count;
  logic         [            4:0] slot_count;

  fau_agent u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ready                      (ready),
      .fau_home_req_valid         (fau_home_req_valid),
      .fau_home_req               (fau_home_req),
      .home_fau_req_ready         (home_fau_req_ready),
      .fau_home_ack_valid         (fau_home_ack_valid),
      .fau_home_ack_line          (fau_home_ack_line),
      .home_fau_ack_ready         (home_fau_ack_ready),
      .home_fau_fill_valid        (home_fau_fill_valid),
      .home_fau_fill              (home_fau_fill),
      .fau_home_fill_ready        (fau_home_fill_ready),
      .fau_home_wb_valid          (fau_home_wb_valid),
      .fau_home_wb                (fau_home_wb),
      .home_fau_wb_ready          (home_fau_wb_ready),
      .home_fau_snp_valid         (home_fau_snp_valid),
      .home_fau_snp               (home_fau_snp),
      .fau_home_snp_ready         (fau_home_snp_ready),
      .fau_home_snprsp_valid      (fau_home_snprsp_valid),
      .fau_home_snprsp            (fau_home_snprsp),
      .home_fau_snprsp_ready      (home_fau_snprsp_ready),
      .sched_agent_readown_valid  (sched_agent_readown_valid),
      .sched_agent_readown        (sched_agent_readown),
      .agent_sched_readown_ready  (agent_sched_readown_ready),
      .sched_agent_compack_valid  (sched_agent_compack_valid),
      .sched_agent_compack        (sched_agent_compack),
      .agent_sched_compack_ready  (agent_sched_compack_ready),
      .agent_sched_ack_done_valid (agent_sched_ack_done_valid),
      .agent_sched_ack_done_lte   (agent_sched_ack_done_lte),
      .agent_sched_snoop_valid    (agent_sched_snoop_valid),
      .agent_sched_snoop_line     (agent_sched_snoop_line),
      .sched_agent_snoop_ready    (sched_agent_snoop_ready),
      .sched_agent_snoop_res_valid(sched_agent_snoop_res_valid),
      .sched_agent_snoop_res      (sched_agent_snoop_res),
      .agent_store_fill_valid     (agent_store_fill_valid),
      .agent_store_fill           (agent_store_fill),
      .store_agent_fill_ready     (store_agent_fill_ready),
      .store_agent_wb_valid       (store_agent_wb_valid),
      .store_agent_wb             (store_agent_wb),
      .agent_store_wb_ready       (agent_store_wb_ready),
      .store_agent_snp_valid      (store_agent_snp_valid),
      .store_agent_snp            (store_agent_snp),
      .agent_store_snp_ready      (agent_store_snp_ready),
      .agent_regs_log_valid       (agent_regs_log_valid),
      .agent_regs_log             (agent_regs_log)
  );

  // reset in the first cycle only, ready stays high once raised
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  always_ff @(posedge clk) begin
    if (started_q && $past(ready)) assume (ready);
    if (rst_n && $past(rst_n) && $past(sched_agent_compack_valid && !agent_sched_compack_ready))
      assume (sched_agent_compack_valid && (sched_agent_compack == $past(sched_agent_compack)));
  end

  // one CompAck per grant, the next one of an entry after its ack is reported
  assign push = sched_agent_compack_valid && agent_sched_compack_ready;
  assign home_take = fau_home_ack_valid && home_fau_ack_ready;

  always_comb begin
    if (rst_n && push) assume (ack_q[sched_agent_compack.lte] == ACK_IDLE);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NUM_LTE; l++) ack_q[l] <= ACK_IDLE;
    end else begin
      if (agent_sched_ack_done_valid) ack_q[agent_sched_ack_done_lte] <= ACK_IDLE;
      if (home_take) ack_q[u_dut.compack_head.lte] <= ACK_SENT;
      if (push) ack_q[sched_agent_compack.lte] <= ACK_QUEUED;
    end
  end

  always_ff @(posedge clk) begin
    if (push) ack_line_q[sched_agent_compack.lte] <= sched_agent_compack.line;
  end

  // requests waiting in the queue
  for (genvar j = 0; j < QUEUE_RAM; j++) begin : g_ram_slot
    assign slot_valid[j] = (4'(LTE_W'(j - u_dut.u_compack_queue.rd_ptr_q))
        < u_dut.u_compack_queue.stored_q);
    assign slot[j] = u_dut.u_compack_queue.u_ram.mem_q[j];
  end

  assign slot_valid[QUEUE_RAM] = u_dut.u_compack_queue.read_q;
  assign slot[QUEUE_RAM] = u_dut.u_compack_queue.ram_rdata;
  assign slot_valid[QUEUE_RAM+1] = (u_dut.u_compack_queue.head_count_q != '0);
  assign slot[QUEUE_RAM+1] = u_dut.u_compack_queue.head_q[0];
  assign slot_valid[QUEUE_RAM+2] = (u_dut.u_compack_queue.head_count_q == 2'd2);
  assign slot[QUEUE_RAM+2] = u_dut.u_compack_queue.head_q[1];

  always_comb begin
    queued_count = '0;
    slot_count   = '0;
    for (int l = 0; l < NUM_LTE; l++) queued_count = queued_count + 5'(ack_q[l] == ACK_QUEUED);
    for (int s = 0; s < QUEUE_SLOTS; s++) slot_count = slot_count + 5'(slot_valid[s]);
  end

  // checks
  always_comb begin
    if (rst_n) begin
      if (home_take) begin
        assert (ack_q[u_dut.compack_head.lte] == ACK_QUEUED);
        assert (fau_home_ack_line == ack_line_q[u_dut.compack_head.lte]);
      end
      if (agent_sched_ack_done_valid) assert (ack_q[agent_sched_ack_done_lte] == ACK_SENT);
      for (int l = 0; l < NUM_LTE; l++) begin
        assert ((ack_q[l] == ACK_SENT)
            == (agent_sched_ack_done_valid && (agent_sched_ack_done_lte == LTE_W'(l))));
      end
      if (!ready) assert (!fau_home_ack_valid && !agent_sched_compack_ready);
    end
  end

  // induction strengthening
  always_comb begin
    if (rst_n) begin
      assert (queued_count == slot_count);
      assert (u_dut.u_compack_queue.stored_q <= 4'(QUEUE_RAM));
      assert (u_dut.u_compack_queue.wr_ptr_q
          == LTE_W'(u_dut.u_compack_queue.rd_ptr_q + u_dut.u_compack_queue.stored_q));
      assert (u_dut.u_compack_queue.head_count_q + 2'(u_dut.u_compack_queue.read_q) <= 2'd2);
      for (int s = 0; s < QUEUE_SLOTS; s++) begin
        if (slot_valid[s]) begin
          assert (ack_q[slot[s].lte] == ACK_QUEUED);
          assert (ack_line_q[slot[s].lte] == slot[s].line);
          for (int o = s + 1; o < QUEUE_SLOTS; o++) begin
            if (slot_valid[o]) assert (slot[s].lte != slot[o].lte);
          end
        end
      end
    end
  end

endmodule
