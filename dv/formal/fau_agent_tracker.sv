module fau_agent_tracker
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

  localparam int unsigned QUEUE_RAM = NUM_LTE;
  localparam int unsigned QUEUE_SLOTS = QUEUE_RAM + 3;
  localparam int unsigned LINE_LSB = WAY_W;
  localparam int unsigned LTE_LSB = WAY_W + LINE_W;
  localparam int unsigned READOWN_W = $bits(fau_readown_t);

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

  typedef enum logic [1:0] {
    TRK_IDLE  = 2'd0,
    TRK_ALLOC = 2'd1,
    TRK_SENT  = 2'd2,
    TRK_BEAT0 = 2'd3
  } tracker_e;

  logic                       started_q = 1'b0;
  tracker_e                   tracker_q        [NUM_TRACKERS];
  logic     [     LINE_W-1:0] tracker_line_q   [NUM_TRACKERS];
  logic     [      LTE_W-1:0] tracker_lte_q    [NUM_TRACKERS];
  logic     [    NUM_LTE-1:0] lte_busy_q;
  logic     [     LINE_W-1:0] lte_line_q       [     NUM_LTE];
  logic                       push;
  logic                       req_take;
  logic                       fill_take;
  logic     [      TRK_W-1:0] fill_trk;
  logic                       fill_legal;
  logic                       store_fill_take;
  logic     [QUEUE_SLOTS-1:0] slot_valid;
  logic     [  READOWN_W-1:0] slot_data        [ QUEUE_SLOTS];
  logic     [      LTE_W-1:0] slot_lte         [ QUEUE_SLOTS];
  logic     [     LINE_W-1:0] slot_line        [ QUEUE_SLOTS];
  logic     [            4:0] held_count;
  logic     [            4:0] busy_count;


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

  // pending transfers stay unchanged
  always_ff @(posedge clk) begin
    if (rst_n && $past(rst_n)) begin
      if ($past(sched_agent_readown_valid && !agent_sched_readown_ready))
        assume (sched_agent_readown_valid && (sched_agent_readown == $past(sched_agent_readown)));
      if ($past(ready && home_fau_fill_valid && !fau_home_fill_ready))
        assume (home_fau_fill_valid && (home_fau_fill == $past(home_fau_fill)));
    end
  end

  // the scheduler asks once per line table entry until its fill, and no two entries hold a line
  assign push = sched_agent_readown_valid && agent_sched_readown_ready;

  always_comb begin
    if (rst_n && push) begin
      assume (!lte_busy_q[sched_agent_readown.lte]);
      for (int l = 0; l < NUM_LTE; l++) begin
        if (lte_busy_q[l]) assume (lte_line_q[l] != sched_agent_readown.line);
      end
    end
  end

  assign store_fill_take = agent_store_fill_valid && store_agent_fill_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lte_busy_q <= '0;
    end else begin
      if (store_fill_take && agent_store_fill.beat) lte_busy_q[agent_store_fill.lte] <= 1'b0;
      if (push) lte_busy_q[sched_agent_readown.lte] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) lte_line_q[sched_agent_readown.lte] <= sched_agent_readown.line;
  end

  // trackers as the home sees them, with fill beats judged as they leave the
  // agent's input slice in arrival order
  assign req_take = fau_home_req_valid && home_fau_req_ready;
  assign fill_take = u_dut.fill_take;
  assign fill_trk = u_dut.fill_head.trk;
  assign fill_legal = ((tracker_q[fill_trk] == TRK_SENT) && !u_dut.fill_head.beat)
                   || ((tracker_q[fill_trk] == TRK_BEAT0) && u_dut.fill_head.beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TRACKERS; t++) tracker_q[t] <= TRK_IDLE;
    end else begin
      if (fill_take && fill_legal) begin
        tracker_q[fill_trk] <= u_dut.fill_head.beat ? TRK_IDLE : TRK_BEAT0;
      end
      if (req_take) tracker_q[fau_home_req.trk] <= TRK_SENT;
      if (u_dut.readown_pop) tracker_q[u_dut.tracker_alloc_id] <= TRK_ALLOC;
    end
  end

  always_ff @(posedge clk) begin
    if (u_dut.readown_pop) begin
      tracker_line_q[u_dut.tracker_alloc_id] <= u_dut.readown_head.line;
      tracker_lte_q[u_dut.tracker_alloc_id]  <= u_dut.readown_head.lte;
    end
  end

  // readowns waiting in the queue
  for (genvar j = 0; j < QUEUE_RAM; j++) begin : g_ram_slot
    assign slot_valid[j] = (4'(LTE_W'(j - u_dut.u_readown_queue.rd_ptr_q)) < u_dut.u_readown_queue.stored_q);
    assign slot_data[j] = u_dut.u_readown_queue.u_ram.mem_q[j];
  end

  assign slot_valid[QUEUE_RAM] = u_dut.u_readown_queue.read_q;
  assign slot_data[QUEUE_RAM] = u_dut.u_readown_queue.ram_rdata;
  assign slot_valid[QUEUE_RAM+1] = (u_dut.u_readown_queue.head_count_q != '0);
  assign slot_data[QUEUE_RAM+1] = u_dut.u_readown_queue.head_q[0];
  assign slot_valid[QUEUE_RAM+2] = (u_dut.u_readown_queue.head_count_q == 2'd2);
  assign slot_data[QUEUE_RAM+2] = u_dut.u_readown_queue.head_q[1];

  for (genvar s = 0; s < QUEUE_SLOTS; s++) begin : g_slot_fields
    assign slot_lte[s]  = slot_data[s][LTE_LSB+:LTE_W];
    assign slot_line[s] = slot_data[s][LINE_LSB+:LINE_W];
  end

  always_comb begin
    held_count = '0;
    busy_count = '0;
    for (int s = 0; s < QUEUE_SLOTS; s++) held_count = held_count + 5'(slot_valid[s]);
    for (int t = 0; t < NUM_TRACKERS; t++) held_count = held_count + 5'(tracker_q[t] != TRK_IDLE);
    for (int l = 0; l < NUM_LTE; l++) busy_count = busy_count + 5'(lte_busy_q[l]);
  end

  // checks
  always_comb begin
    if (rst_n) begin
      if (u_dut.readown_pop) assert (tracker_q[u_dut.tracker_alloc_id] == TRK_IDLE);
      if (req_take) assert (tracker_q[fau_home_req.trk] == TRK_ALLOC);
      if (fau_home_req_valid) assert (fau_home_req.line == tracker_line_q[fau_home_req.trk]);
      if (fill_take) assert (u_dut.fill_pass == fill_legal);
      if (store_fill_take) begin
        assert (fill_take && fill_legal);
        assert (agent_store_fill.lte == tracker_lte_q[fill_trk]);
        assert (agent_store_fill.line_tag == fau_tag_of(tracker_line_q[fill_trk]));
        assert (agent_store_fill.loc.set == fau_set_of(tracker_line_q[fill_trk]));
      end
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        assert ((tracker_q[t] == TRK_ALLOC)
            == (fau_home_req_valid && (fau_home_req.trk == TRK_W'(t))));
        assert (u_dut.tracker_busy_q[t] == (tracker_q[t] != TRK_IDLE));
        assert (u_dut.tracker_sent_q[t] == ((tracker_q[t] == TRK_SENT) || (tracker_q[t] == TRK_BEAT0)));
        assert (u_dut.tracker_beat_q[t] == (tracker_q[t] == TRK_BEAT0));
        if (tracker_q[t] != TRK_IDLE) begin
          assert ({u_dut.tracker_tag_q[t], u_dut.tracker_loc_q[t].set} == tracker_line_q[t]);
          assert (u_dut.tracker_lte_q[t] == tracker_lte_q[t]);
        end
        for (int u = t + 1; u < NUM_TRACKERS; u++) begin
          if ((tracker_q[t] != TRK_IDLE) && (tracker_q[u] != TRK_IDLE))
            assert (tracker_line_q[t] != tracker_line_q[u]);
        end
      end
    end
  end

  // induction strengthening, every busy entry is in the queue or on one tracker
  always_comb begin
    if (rst_n) begin
      assert (held_count == busy_count);
      assert (u_dut.u_readown_queue.stored_q <= 4'(QUEUE_RAM));
      assert (u_dut.u_readown_queue.wr_ptr_q
          == LTE_W'(u_dut.u_readown_queue.rd_ptr_q + u_dut.u_readown_queue.stored_q));
      assert (u_dut.u_readown_queue.head_count_q + 2'(u_dut.u_readown_queue.read_q) <= 2'd2);
      if (u_dut.home_req_valid_q) assert (ready);
      assert (u_dut.u_fill_queue.count_q <= 2'd2);
      assert (u_dut.u_fill_queue.wr_ptr_q
          == 1'(u_dut.u_fill_queue.rd_ptr_q + u_dut.u_fill_queue.count_q));
      if (fill_take) assert (u_dut.fill_head_valid);
      for (int l = 0; l < NUM_LTE; l++) begin
        for (int m = l + 1; m < NUM_LTE; m++) begin
          if (lte_busy_q[l] && lte_busy_q[m]) assert (lte_line_q[l] != lte_line_q[m]);
        end
      end
      for (int s = 0; s < QUEUE_SLOTS; s++) begin
        if (slot_valid[s]) begin
          assert (lte_busy_q[slot_lte[s]] && (lte_line_q[slot_lte[s]] == slot_line[s]));
          for (int o = s + 1; o < QUEUE_SLOTS; o++) begin
            if (slot_valid[o]) assert (slot_lte[s] != slot_lte[o]);
          end
          for (int t = 0; t < NUM_TRACKERS; t++) begin
            if (tracker_q[t] != TRK_IDLE) assert (tracker_lte_q[t] != slot_lte[s]);
          end
        end
      end
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        if (tracker_q[t] != TRK_IDLE) begin
          assert (lte_busy_q[tracker_lte_q[t]] && (lte_line_q[tracker_lte_q[t]] == tracker_line_q[t]));
          for (int u = t + 1; u < NUM_TRACKERS; u++) begin
            if (tracker_q[u] != TRK_IDLE) assert (tracker_lte_q[t] != tracker_lte_q[u]);
          end
        end
      end
    end
  end

endmodule
