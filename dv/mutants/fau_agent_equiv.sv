module fau_agent_equiv
  import fau_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic home_fau_req_ready,
    input logic home_fau_ack_ready,
    input logic home_fau_fill_valid,
    input fau_fill_t home_fau_fill,
    input logic home_fau_wb_ready,
    input logic home_fau_snp_valid,
    input fau_snp_t home_fau_snp,
    input logic home_fau_snprsp_ready,
    input logic sched_agent_readown_valid,
    input fau_readown_t sched_agent_readown,
    input logic sched_agent_compack_valid,
    input fau_compack_t sched_agent_compack,
    input logic sched_agent_snoop_ready,
    input logic sched_agent_snoop_res_valid,
    input fau_snp_res_e sched_agent_snoop_res,
    input logic store_agent_fill_ready,
    input logic store_agent_wb_valid,
    input fau_wb_t store_agent_wb,
    input logic store_agent_snp_valid,
    input fau_line_beat_t store_agent_snp
);

  logic                        design_fau_home_req_valid;
  logic                        mutant_fau_home_req_valid;
  fau_home_req_t               design_fau_home_req;
  fau_home_req_t               mutant_fau_home_req;
  logic                        design_fau_home_ack_valid;
  logic                        mutant_fau_home_ack_valid;
  logic           [LINE_W-1:0] design_fau_home_ack_line;
  logic           [LINE_W-1:0] mutant_fau_home_ack_line;
  logic                        design_fau_home_fill_ready;
  logic                        mutant_fau_home_fill_ready;
  logic                        design_fau_home_wb_valid;
  logic                        mutant_fau_home_wb_valid;
  fau_wb_t                     design_fau_home_wb;
  fau_wb_t                     mutant_fau_home_wb;
  logic                        design_fau_home_snp_ready;
  logic                        mutant_fau_home_snp_ready;
  logic                        design_fau_home_snprsp_valid;
  logic                        mutant_fau_home_snprsp_valid;
  fau_snprsp_t                 design_fau_home_snprsp;
  fau_snprsp_t                 mutant_fau_home_snprsp;
  logic                        design_agent_sched_readown_ready;
  logic                        mutant_agent_sched_readown_ready;
  logic                        design_agent_sched_compack_ready;
  logic                        mutant_agent_sched_compack_ready;
  logic                        design_agent_sched_ack_done_valid;
  logic                        mutant_agent_sched_ack_done_valid;
  logic           [ LTE_W-1:0] design_agent_sched_ack_done_lte;
  logic           [ LTE_W-1:0] mutant_agent_sched_ack_done_lte;
  logic                        design_agent_sched_snoop_valid;
  logic                        mutant_agent_sched_snoop_valid;
  logic           [LINE_W-1:0] design_agent_sched_snoop_line;
  logic           [LINE_W-1:0] mutant_agent_sched_snoop_line;
  logic                        design_agent_store_fill_valid;
  logic                        mutant_agent_store_fill_valid;
  fau_fill_beat_t              design_agent_store_fill;
  fau_fill_beat_t              mutant_agent_store_fill;
  logic                        design_agent_store_wb_ready;
  logic                        mutant_agent_store_wb_ready;
  logic                        design_agent_store_snp_ready;
  logic                        mutant_agent_store_snp_ready;
  logic                        design_agent_regs_log_valid;
  logic                        mutant_agent_regs_log_valid;
  fau_log_t                    design_agent_regs_log;
  fau_log_t                    mutant_agent_regs_log;
  logic                        started_q = 1'b0;

  fau_agent u_design (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .home_fau_req_ready(home_fau_req_ready),
      .home_fau_ack_ready(home_fau_ack_ready),
      .home_fau_fill_valid(home_fau_fill_valid),
      .home_fau_fill(home_fau_fill),
      .home_fau_wb_ready(home_fau_wb_ready),
      .home_fau_snp_valid(home_fau_snp_valid),
      .home_fau_snp(home_fau_snp),
      .home_fau_snprsp_ready(home_fau_snprsp_ready),
      .sched_agent_readown_valid(sched_agent_readown_valid),
      .sched_agent_readown(sched_agent_readown),
      .sched_agent_compack_valid(sched_agent_compack_valid),
      .sched_agent_compack(sched_agent_compack),
      .sched_agent_snoop_ready(sched_agent_snoop_ready),
      .sched_agent_snoop_res_valid(sched_agent_snoop_res_valid),
      .sched_agent_snoop_res(sched_agent_snoop_res),
      .store_agent_fill_ready(store_agent_fill_ready),
      .store_agent_wb_valid(store_agent_wb_valid),
      .store_agent_wb(store_agent_wb),
      .store_agent_snp_valid(store_agent_snp_valid),
      .store_agent_snp(store_agent_snp),
      .fau_home_req_valid(design_fau_home_req_valid),
      .fau_home_req(design_fau_home_req),
      .fau_home_ack_valid(design_fau_home_ack_valid),
      .fau_home_ack_line(design_fau_home_ack_line),
      .fau_home_fill_ready(design_fau_home_fill_ready),
      .fau_home_wb_valid(design_fau_home_wb_valid),
      .fau_home_wb(design_fau_home_wb),
      .fau_home_snp_ready(design_fau_home_snp_ready),
      .fau_home_snprsp_valid(design_fau_home_snprsp_valid),
      .fau_home_snprsp(design_fau_home_snprsp),
      .agent_sched_readown_ready(design_agent_sched_readown_ready),
      .agent_sched_compack_ready(design_agent_sched_compack_ready),
      .agent_sched_ack_done_valid(design_agent_sched_ack_done_valid),
      .agent_sched_ack_done_lte(design_agent_sched_ack_done_lte),
      .agent_sched_snoop_valid(design_agent_sched_snoop_valid),
      .agent_sched_snoop_line(design_agent_sched_snoop_line),
      .agent_store_fill_valid(design_agent_store_fill_valid),
      .agent_store_fill(design_agent_store_fill),
      .agent_store_wb_ready(design_agent_store_wb_ready),
      .agent_store_snp_ready(design_agent_store_snp_ready),
      .agent_regs_log_valid(design_agent_regs_log_valid),
      .agent_regs_log(design_agent_regs_log)
  );

  fau_agent_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .home_fau_req_ready(home_fau_req_ready),
      .home_fau_ack_ready(home_fau_ack_ready),
      .home_fau_fill_valid(home_fau_fill_valid),
      .home_fau_fill(home_fau_fill),
      .home_fau_wb_ready(home_fau_wb_ready),
      .home_fau_snp_valid(home_fau_snp_valid),
      .home_fau_snp(home_fau_snp),
      .home_fau_snprsp_ready(home_fau_snprsp_ready),
      .sched_agent_readown_valid(sched_agent_readown_valid),
      .sched_agent_readown(sched_agent_readown),
      .sched_agent_compack_valid(sched_agent_compack_valid),
      .sched_agent_compack(sched_agent_compack),
      .sched_agent_snoop_ready(sched_agent_snoop_ready),
      .sched_agent_snoop_res_valid(sched_agent_snoop_res_valid),
      .sched_agent_snoop_res(sched_agent_snoop_res),
      .store_agent_fill_ready(store_agent_fill_ready),
      .store_agent_wb_valid(store_agent_wb_valid),
      .store_agent_wb(store_agent_wb),
      .store_agent_snp_valid(store_agent_snp_valid),
      .store_agent_snp(store_agent_snp),
      .fau_home_req_valid(mutant_fau_home_req_valid),
      .fau_home_req(mutant_fau_home_req),
      .fau_home_ack_valid(mutant_fau_home_ack_valid),
      .fau_home_ack_line(mutant_fau_home_ack_line),
      .fau_home_fill_ready(mutant_fau_home_fill_ready),
      .fau_home_wb_valid(mutant_fau_home_wb_valid),
      .fau_home_wb(mutant_fau_home_wb),
      .fau_home_snp_ready(mutant_fau_home_snp_ready),
      .fau_home_snprsp_valid(mutant_fau_home_snprsp_valid),
      .fau_home_snprsp(mutant_fau_home_snprsp),
      .agent_sched_readown_ready(mutant_agent_sched_readown_ready),
      .agent_sched_compack_ready(mutant_agent_sched_compack_ready),
      .agent_sched_ack_done_valid(mutant_agent_sched_ack_done_valid),
      .agent_sched_ack_done_lte(mutant_agent_sched_ack_done_lte),
      .agent_sched_snoop_valid(mutant_agent_sched_snoop_valid),
      .agent_sched_snoop_line(mutant_agent_sched_snoop_line),
      .agent_store_fill_valid(mutant_agent_store_fill_valid),
      .agent_store_fill(mutant_agent_store_fill),
      .agent_store_wb_ready(mutant_agent_store_wb_ready),
      .agent_store_snp_ready(mutant_agent_store_snp_ready),
      .agent_regs_log_valid(mutant_agent_regs_log_valid),
      .agent_regs_log(mutant_agent_regs_log)
  );

  // reset in the first cycle, free afterwards
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // both copies start from one state, and stay in one state
  logic same;

  always_comb begin
    same = 1'b1;
    same = same && (u_design.tracker_busy_q == u_mutant.tracker_busy_q);
    same = same && (u_design.tracker_sent_q == u_mutant.tracker_sent_q);
    same = same && (u_design.tracker_beat_q == u_mutant.tracker_beat_q);
    same = same && (u_design.home_req_valid_q == u_mutant.home_req_valid_q);
    same = same && (u_design.home_req_q == u_mutant.home_req_q);
    same = same && (u_design.log_valid_q == u_mutant.log_valid_q);
    same = same && (u_design.log_q == u_mutant.log_q);
    same = same && (u_design.ack_done_valid_q == u_mutant.ack_done_valid_q);
    same = same && (u_design.ack_done_lte_q == u_mutant.ack_done_lte_q);
    same = same && (u_design.snoop_state_q == u_mutant.snoop_state_q);
    same = same && (u_design.snoop_q == u_mutant.snoop_q);
    same = same && (u_design.u_fill_queue.wr_ptr_q == u_mutant.u_fill_queue.wr_ptr_q);
    same = same && (u_design.u_fill_queue.rd_ptr_q == u_mutant.u_fill_queue.rd_ptr_q);
    same = same && (u_design.u_fill_queue.count_q == u_mutant.u_fill_queue.count_q);
    same = same && (u_design.u_wb_queue.wr_ptr_q == u_mutant.u_wb_queue.wr_ptr_q);
    same = same && (u_design.u_wb_queue.rd_ptr_q == u_mutant.u_wb_queue.rd_ptr_q);
    same = same && (u_design.u_wb_queue.count_q == u_mutant.u_wb_queue.count_q);
    same = same && (u_design.u_snprsp_queue.wr_ptr_q == u_mutant.u_snprsp_queue.wr_ptr_q);
    same = same && (u_design.u_snprsp_queue.rd_ptr_q == u_mutant.u_snprsp_queue.rd_ptr_q);
    same = same && (u_design.u_snprsp_queue.count_q == u_mutant.u_snprsp_queue.count_q);
    for (int i = 0; i < 2; i++) begin
      same = same && (u_design.u_fill_queue.mem_q[i] == u_mutant.u_fill_queue.mem_q[i]);
      same = same && (u_design.u_wb_queue.mem_q[i] == u_mutant.u_wb_queue.mem_q[i]);
      same = same && (u_design.u_snprsp_queue.mem_q[i] == u_mutant.u_snprsp_queue.mem_q[i]);
    end
    for (int i = 0; i < NUM_TRACKERS; i++)
    same = same && (u_design.tracker_lte_q[i] == u_mutant.tracker_lte_q[i]);
    for (int i = 0; i < NUM_TRACKERS; i++)
    same = same && (u_design.tracker_loc_q[i] == u_mutant.tracker_loc_q[i]);
    for (int i = 0; i < NUM_TRACKERS; i++)
    same = same && (u_design.tracker_tag_q[i] == u_mutant.tracker_tag_q[i]);
    same = same && (u_design.u_readown_queue.wr_ptr_q == u_mutant.u_readown_queue.wr_ptr_q);
    same = same && (u_design.u_readown_queue.rd_ptr_q == u_mutant.u_readown_queue.rd_ptr_q);
    same = same && (u_design.u_readown_queue.stored_q == u_mutant.u_readown_queue.stored_q);
    same = same && (u_design.u_readown_queue.read_q == u_mutant.u_readown_queue.read_q);
    same = same && (u_design.u_readown_queue.head_count_q == u_mutant.u_readown_queue.head_count_q);
    same = same && (u_design.u_readown_queue.u_ram.rdata == u_mutant.u_readown_queue.u_ram.rdata);
    for (int i = 0; i < 2; i++)
    same = same && (u_design.u_readown_queue.head_q[i] == u_mutant.u_readown_queue.head_q[i]);
    for (int i = 0; i < NUM_LTE; i++)
    same = same && (u_design.u_readown_queue.u_ram.mem_q[i] == u_mutant.u_readown_queue.u_ram.mem_q[i]);
    same = same && (u_design.u_compack_queue.wr_ptr_q == u_mutant.u_compack_queue.wr_ptr_q);
    same = same && (u_design.u_compack_queue.rd_ptr_q == u_mutant.u_compack_queue.rd_ptr_q);
    same = same && (u_design.u_compack_queue.stored_q == u_mutant.u_compack_queue.stored_q);
    same = same && (u_design.u_compack_queue.read_q == u_mutant.u_compack_queue.read_q);
    same = same && (u_design.u_compack_queue.head_count_q == u_mutant.u_compack_queue.head_count_q);
    same = same && (u_design.u_compack_queue.u_ram.rdata == u_mutant.u_compack_queue.u_ram.rdata);
    for (int i = 0; i < 2; i++)
    same = same && (u_design.u_compack_queue.head_q[i] == u_mutant.u_compack_queue.head_q[i]);
    for (int i = 0; i < NUM_LTE; i++)
    same = same && (u_design.u_compack_queue.u_ram.mem_q[i] == u_mutant.u_compack_queue.u_ram.mem_q[i]);
  end

  always_comb begin
    if (!started_q)
      assume (same);
      else assert (same);
  end

  // trackers hold beat and sent bits only while busy
  always_comb begin
    if (started_q && rst_n) begin
      assert ((u_design.tracker_beat_q & ~u_design.tracker_busy_q) == '0);
      assert ((u_design.tracker_sent_q & ~u_design.tracker_busy_q) == '0);
      if (u_design.home_req_valid_q) begin
        assert (32'(u_design.home_req_q.trk) < NUM_TRACKERS);
        assert (u_design.tracker_busy_q[u_design.home_req_q.trk]);
        assert (!u_design.tracker_sent_q[u_design.home_req_q.trk]);
      end
    end
  end

  // every output, data while its valid is high
  always_comb begin
    if (rst_n) begin
      assert (design_fau_home_req_valid == mutant_fau_home_req_valid);
      if (design_fau_home_req_valid) assert (design_fau_home_req == mutant_fau_home_req);
      assert (design_fau_home_ack_valid == mutant_fau_home_ack_valid);
      if (design_fau_home_ack_valid) assert (design_fau_home_ack_line == mutant_fau_home_ack_line);
      assert (design_fau_home_fill_ready == mutant_fau_home_fill_ready);
      assert (design_fau_home_wb_valid == mutant_fau_home_wb_valid);
      if (design_fau_home_wb_valid) assert (design_fau_home_wb == mutant_fau_home_wb);
      assert (design_fau_home_snp_ready == mutant_fau_home_snp_ready);
      assert (design_fau_home_snprsp_valid == mutant_fau_home_snprsp_valid);
      if (design_fau_home_snprsp_valid) assert (design_fau_home_snprsp == mutant_fau_home_snprsp);
      assert (design_agent_sched_readown_ready == mutant_agent_sched_readown_ready);
      assert (design_agent_sched_compack_ready == mutant_agent_sched_compack_ready);
      assert (design_agent_sched_ack_done_valid == mutant_agent_sched_ack_done_valid);
      if (design_agent_sched_ack_done_valid)
        assert (design_agent_sched_ack_done_lte == mutant_agent_sched_ack_done_lte);
      assert (design_agent_sched_snoop_valid == mutant_agent_sched_snoop_valid);
      if (design_agent_sched_snoop_valid)
        assert (design_agent_sched_snoop_line == mutant_agent_sched_snoop_line);
      assert (design_agent_store_fill_valid == mutant_agent_store_fill_valid);
      if (design_agent_store_fill_valid)
        assert (design_agent_store_fill == mutant_agent_store_fill);
      assert (design_agent_store_wb_ready == mutant_agent_store_wb_ready);
      assert (design_agent_store_snp_ready == mutant_agent_store_snp_ready);
      assert (design_agent_regs_log_valid == mutant_agent_regs_log_valid);
      if (design_agent_regs_log_valid) assert (design_agent_regs_log == mutant_agent_regs_log);
    end
  end

endmodule
