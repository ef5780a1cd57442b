module fau_agent_wb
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

  logic                        started_q = 1'b0;
  logic                        store_take;
  logic                        home_take;
  fau_wb_t                     held_q                     [2];
  logic           [       1:0] held_count_q;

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
  end

  // the store keeps a pending beat unchanged
  always_ff @(posedge clk) begin
    if (rst_n && $past(rst_n) && $past(store_agent_wb_valid && !agent_store_wb_ready))
      assume (store_agent_wb_valid && (store_agent_wb == $past(store_agent_wb)));
  end

  // the beats between the store and the home, oldest first
  assign store_take = store_agent_wb_valid && agent_store_wb_ready;
  assign home_take  = fau_home_wb_valid && home_fau_wb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= '0;
    end else begin
      held_count_q <= held_count_q + 2'(store_take) - 2'(home_take);
    end
  end

  always_ff @(posedge clk) begin
    if (home_take) held_q[0] <= held_q[1];
    if (store_take) held_q[held_count_q-2'(home_take)] <= store_agent_wb;
  end

  // checks
  always_comb begin
    if (rst_n) begin
      assert (held_count_q <= 2'd2);
      assert (fau_home_wb_valid == (held_count_q != '0));
      if (fau_home_wb_valid) assert (fau_home_wb == held_q[0]);
      if (!ready) assert (!agent_store_wb_ready);
      if (ready && (held_count_q < 2'd2)) assert (agent_store_wb_ready);
    end
  end

  // induction strengthening, the slice holds the same beats in the same order
  always_comb begin
    if (rst_n) begin
      assert (u_dut.u_wb_queue.count_q == held_count_q);
      assert (u_dut.u_wb_queue.wr_ptr_q
          == 1'(u_dut.u_wb_queue.rd_ptr_q + u_dut.u_wb_queue.count_q));
      if (held_count_q == 2'd2) begin
        assert (u_dut.u_wb_queue.mem_q[1'(u_dut.u_wb_queue.rd_ptr_q+1'b1)] == held_q[1]);
      end
    end
  end

endmodule
