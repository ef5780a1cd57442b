module fau_agent_chk
  import fau_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,

    input logic                       fau_home_req_valid,
    input fau_home_req_t              fau_home_req,
    input logic                       home_fau_req_ready,
    input logic                       fau_home_ack_valid,
    input logic          [LINE_W-1:0] fau_home_ack_line,
    input logic                       home_fau_ack_ready,
    input logic                       home_fau_fill_valid,
    input fau_fill_t                  home_fau_fill,
    input logic                       fau_home_fill_ready,
    input logic                       fau_home_wb_valid,
    input fau_wb_t                    fau_home_wb,
    input logic                       home_fau_wb_ready,
    input logic                       home_fau_snp_valid,
    input fau_snp_t                   home_fau_snp,
    input logic                       fau_home_snp_ready,
    input logic                       fau_home_snprsp_valid,
    input fau_snprsp_t                fau_home_snprsp,
    input logic                       home_fau_snprsp_ready,

    input logic                      sched_agent_readown_valid,
    input fau_readown_t              sched_agent_readown,
    input logic                      agent_sched_readown_ready,
    input logic                      sched_agent_compack_valid,
    input logic                      agent_sched_compack_ready,
    input fau_compack_t              sched_agent_compack,
    input logic                      agent_sched_ack_done_valid,
    input logic         [ LTE_W-1:0] agent_sched_ack_done_lte,
    input logic                      agent_sched_snoop_valid,
    input logic         [LINE_W-1:0] agent_sched_snoop_line,
    input logic                      sched_agent_snoop_ready,
    input logic                      sched_agent_snoop_res_valid,
    input fau_snp_res_e              sched_agent_snoop_res,

    input logic           agent_store_fill_valid,
    input fau_fill_beat_t agent_store_fill,
    input logic           store_agent_fill_ready,
    input logic           store_agent_wb_valid,
    input fau_wb_t        store_agent_wb,
    input logic           agent_store_wb_ready,
    input logic           store_agent_snp_valid,
    input fau_line_beat_t store_agent_snp,
    input logic           agent_store_snp_ready,
    input logic           agent_regs_log_valid,
    input fau_log_t       agent_regs_log,

    input logic                    fill_pop,
    input logic                    readown_pop,
    input logic [       TRK_W-1:0] tracker_alloc_id,
    input logic [NUM_TRACKERS-1:0] tracker_busy_q
);

  // readowns in scheduler order, as the agent keeps that order
  fau_readown_t                    readown_queue      [           $];
  fau_readown_t                    readown_sent;
  logic         [       LTE_W-1:0] tracker_lte_q      [NUM_TRACKERS];
  logic         [       WAY_W-1:0] tracker_way_q      [NUM_TRACKERS];

  // home-side view of the trackers
  logic         [NUM_TRACKERS-1:0] outstanding_q;
  logic         [NUM_TRACKERS-1:0] next_beat_q;
  logic         [      LINE_W-1:0] tracker_line_q     [NUM_TRACKERS];
  logic                            req_take;
  logic                            fill_take;
  logic                            fill_forward;
  logic         [       TRK_W-1:0] fill_tracker;
  logic                            fill_expected;
  logic         [      LINE_W-1:0] fill_line;
  logic         [      ADDR_W-1:0] drop_addr;
  logic                            tracker_line_clash;

  // beats taken from the home and not yet passed on or dropped, judged on arrival
  typedef struct packed {
    fau_fill_t         fill;
    logic              expected;
    logic [ADDR_W-1:0] drop_addr;
    logic [LINE_W-1:0] line;
    logic [LTE_W-1:0]  lte;
    logic [WAY_W-1:0]  way;
  } fill_held_t;

  localparam int unsigned SLICE_DEPTH = 2;
  fill_held_t                    fill_queue        [$];
  logic       [NUM_TRACKERS-1:0] slice_last_beat;
  fill_held_t                    fill_front;
  fill_held_t                    fill_arrival;

  // snoop bookkeeping
  logic                          snoop_open_q;
  logic                          snoop_at_sched_q;
  logic                          snoop_hit_beat1_q;
  logic       [  SNOOP_ID_W-1:0] snoop_id_q;
  logic                          snoop_take;
  logic                          snprsp_take;
  logic                          store_snp_take;
  logic                          store_snp_beat_q;

  // agent's own cycles on an open snoop
  localparam int unsigned SNOOP_OWN_BOUND = 4;
  logic                       snoop_data_q;
  logic                       snoop_waiting;
  logic         [        7:0] snoop_own_q;
  logic                       snoop_last_beat;

  // CompAck requests in scheduler order, and the entries waiting for one
  fau_compack_t               compack_queue       [$];
  logic         [NUM_LTE-1:0] compack_pending_q;
  logic                       compack_push;
  logic                       ack_take;
  logic                       ack_line_expected;
  logic                       ack_done_expected_q;
  logic         [  LTE_W-1:0] ack_done_lte_q;

  // write-back beats and snoop response data held between the store and the home
  logic                       wb_store_take;
  fau_wb_t                    wb_queue            [$];
  logic         [ BEAT_W-1:0] snp_data_queue      [$];

  // write-back order
  logic                       wb_take;
  logic                       wb_second_q;
  logic         [ LINE_W-1:0] wb_line_q;
  logic                       wb_dirty_q;

  assign req_take = fau_home_req_valid && home_fau_req_ready;
  assign fill_take = home_fau_fill_valid && fau_home_fill_ready;
  assign fill_forward = agent_store_fill_valid && store_agent_fill_ready;
  assign fill_tracker = home_fau_fill.trk;
  assign fill_expected = (int'(fill_tracker) < NUM_TRACKERS) && outstanding_q[fill_tracker] &&
      (next_beat_q[fill_tracker] == home_fau_fill.beat);
  assign fill_line = tracker_line_q[fill_tracker];
  assign drop_addr     = (int'(fill_tracker) < NUM_TRACKERS) && outstanding_q[fill_tracker] ?
      {fill_line, 6'b0} : '0;
  assign snoop_take = home_fau_snp_valid && fau_home_snp_ready;
  assign snprsp_take = fau_home_snprsp_valid && home_fau_snprsp_ready;
  assign store_snp_take = store_agent_snp_valid && agent_store_snp_ready;
  assign wb_take = fau_home_wb_valid && home_fau_wb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      next_beat_q   <= '0;
    end else begin
      if (req_take && (int'(fau_home_req.trk) < NUM_TRACKERS)) begin
        outstanding_q[fau_home_req.trk] <= 1'b1;
        next_beat_q[fau_home_req.trk]   <= 1'b0;
      end
      if (fill_take && fill_expected) begin
        next_beat_q[fill_tracker] <= !home_fau_fill.beat;
        if (home_fau_fill.beat) outstanding_q[fill_tracker] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readown_queue.delete();
    end else begin
      if (sched_agent_readown_valid && agent_sched_readown_ready) begin
        readown_queue.push_back(sched_agent_readown);
      end
      if (req_take && readown_queue.size() != 0) begin
        void'(readown_queue.pop_front());
      end
    end
  end

  always_comb begin
    readown_sent = '0;
    if (readown_queue.size() != 0) readown_sent = readown_queue[0];
  end

  // two trackers on one line, the pending ReadOwn included
  always_comb begin
    tracker_line_clash = 1'b0;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (outstanding_q[t] && fau_home_req_valid && (tracker_line_q[t] == fau_home_req.line))
        tracker_line_clash = 1'b1;
      for (int u = t + 1; u < NUM_TRACKERS; u++) begin
        if (outstanding_q[t] && outstanding_q[u] && (tracker_line_q[t] == tracker_line_q[u]))
          tracker_line_clash = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_take && (int'(fau_home_req.trk) < NUM_TRACKERS)) begin
      tracker_line_q[fau_home_req.trk] <= fau_home_req.line;
      tracker_lte_q[fau_home_req.trk]  <= readown_sent.lte;
      tracker_way_q[fau_home_req.trk]  <= readown_sent.way;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_open_q      <= 1'b0;
      snoop_at_sched_q  <= 1'b0;
      snoop_hit_beat1_q <= 1'b0;
      snoop_id_q        <= '0;
      store_snp_beat_q  <= 1'b0;
    end else begin
      if (snoop_take) begin
        snoop_open_q <= 1'b1;
        snoop_id_q   <= home_fau_snp.id;
      end
      if (agent_sched_snoop_valid && sched_agent_snoop_ready) snoop_at_sched_q <= 1'b1;
      if (sched_agent_snoop_res_valid) snoop_at_sched_q <= 1'b0;
      if (snprsp_take) begin
        snoop_hit_beat1_q <= fau_home_snprsp.hit && !fau_home_snprsp.beat;
        if (!fau_home_snprsp.hit || fau_home_snprsp.beat) snoop_open_q <= 1'b0;
      end
      if (store_snp_take) store_snp_beat_q <= !store_agent_snp.beat;
    end
  end

  assign wb_store_take = store_agent_wb_valid && agent_store_wb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_queue.delete();
      snp_data_queue.delete();
    end else begin
      if (wb_take && (wb_queue.size() != 0)) void'(wb_queue.pop_front());
      if (wb_store_take) wb_queue.push_back(store_agent_wb);
      if (snprsp_take && fau_home_snprsp.hit && (snp_data_queue.size() != 0)) begin
        void'(snp_data_queue.pop_front());
      end
      if (store_snp_take) snp_data_queue.push_back(store_agent_snp.data);
    end
  end

  // fill beats in the agent's input slice
  always_comb begin
    fill_arrival.fill      = home_fau_fill;
    fill_arrival.expected  = fill_expected;
    fill_arrival.drop_addr = drop_addr;
    fill_arrival.line      = fill_line;
    fill_arrival.lte       = tracker_lte_q[fill_tracker];
    fill_arrival.way       = tracker_way_q[fill_tracker];
    fill_front             = '0;
    if (fill_queue.size() != 0) fill_front = fill_queue[0];
    // a tracker stays busy until its last beat has left the slice
    slice_last_beat = '0;
    foreach (fill_queue[i]) begin
      if (fill_queue[i].expected && fill_queue[i].fill.beat) begin
        slice_last_beat[fill_queue[i].fill.trk] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_queue.delete();
    end else begin
      if (fill_pop && (fill_queue.size() != 0)) void'(fill_queue.pop_front());
      if (fill_take) fill_queue.push_back(fill_arrival);
    end
  end

  assign compack_push = sched_agent_compack_valid && agent_sched_compack_ready;
  assign ack_take = fau_home_ack_valid && home_fau_ack_ready;

  always_comb begin
    ack_line_expected = (compack_queue.size() != 0) && (compack_queue[0].line == fau_home_ack_line);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compack_queue.delete();
      compack_pending_q   <= '0;
      ack_done_expected_q <= 1'b0;
      ack_done_lte_q      <= '0;
    end else begin
      ack_done_expected_q <= ack_take;
      if (ack_take && (compack_queue.size() != 0)) begin
        ack_done_lte_q <= compack_queue[0].lte;
        void'(compack_queue.pop_front());
      end
      if (compack_push) compack_queue.push_back(sched_agent_compack);
      if (agent_sched_ack_done_valid) compack_pending_q[agent_sched_ack_done_lte] <= 1'b0;
      if (compack_push) compack_pending_q[sched_agent_compack.lte] <= 1'b1;
    end
  end

  // cycles spent waiting for the scheduler, the store or the home do not count
  assign snoop_last_beat = snprsp_take && (!fau_home_snprsp.hit || fau_home_snprsp.beat);
  assign snoop_waiting = (agent_sched_snoop_valid && !sched_agent_snoop_ready)
                      || (snoop_at_sched_q && !sched_agent_snoop_res_valid)
                      || (snoop_data_q && !store_agent_snp_valid)
                      || (fau_home_snprsp_valid && !home_fau_snprsp_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_data_q <= 1'b0;
      snoop_own_q  <= '0;
    end else begin
      if (sched_agent_snoop_res_valid && snoop_at_sched_q)
        snoop_data_q <= (sched_agent_snoop_res == SNP_HIT);
      if (store_snp_take && store_agent_snp.beat) snoop_data_q <= 1'b0;
      if (snoop_last_beat) snoop_own_q <= '0;
      else if (snoop_open_q && !snoop_waiting) snoop_own_q <= snoop_own_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_second_q <= 1'b0;
      wb_line_q   <= '0;
      wb_dirty_q  <= 1'b0;
    end else if (wb_take) begin
      wb_second_q <= !fau_home_wb.beat;
      wb_line_q   <= fau_home_wb.line;
      wb_dirty_q  <= fau_home_wb.dirty;
    end
  end

  // disable iff samples rst_n, which lint reports as a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET

  // trackers
  a_alloc_free_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
    readown_pop |-> !tracker_busy_q[tracker_alloc_id]);

  a_req_tracker_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fau_home_req_valid |-> int'(fau_home_req.trk) < NUM_TRACKERS);

  a_req_tracker_not_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_take |-> !outstanding_q[fau_home_req.trk]);

  a_tracker_alloc_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracker_busy_q == (outstanding_q | slice_last_beat
                       | ((fau_home_req_valid && (int'(fau_home_req.trk) < NUM_TRACKERS)) ?
        NUM_TRACKERS'(1) << fau_home_req.trk : '0)));

  a_one_tracker_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !tracker_line_clash);

  a_req_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_take |-> readown_queue.size() != 0 && fau_home_req.line == readown_sent.line);

  a_readown_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready && sched_agent_readown_valid |-> agent_sched_readown_ready);

  a_compack_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready && sched_agent_compack_valid |-> agent_sched_compack_ready);

  // fills pass the slice in order, the expected ones to the store
  a_fill_slice_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill_queue.size() <= SLICE_DEPTH);

  a_fill_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) fill_pop |-> fill_queue.size() != 0);

  a_fill_forward_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fill_forward |-> fill_pop && fill_front.expected);

  a_fill_expected_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) fill_pop && fill_front.expected |-> fill_forward);

  a_fill_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_forward |-> agent_store_fill.line_tag == fau_tag_of(
      fill_front.line
  ) && agent_store_fill.loc.set == fau_set_of(
      fill_front.line
  ) && agent_store_fill.loc.way == fill_front.way && agent_store_fill.lte == fill_front.lte &&
      agent_store_fill.beat == fill_front.fill.beat &&
      agent_store_fill.data == fill_front.fill.data);

  a_fill_drop_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_pop && !fill_front.expected |=> agent_regs_log_valid && agent_regs_log.code == ST_LOG_FILL &&
        agent_regs_log.tag == TAG_W'($past(
      {fill_front.fill.beat, 6'(fill_front.fill.trk)}
  )) && agent_regs_log.opcode == OP_SWAP && agent_regs_log.size == SZ_W &&
      agent_regs_log.rid == '0 && agent_regs_log.addr == $past(
      fill_front.drop_addr
  ));

  a_log_only_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n) agent_regs_log_valid |-> $past(
      fill_pop && !fill_front.expected
  ));

  // snoops
  a_snoop_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_take |-> !snoop_open_q);

  a_snoop_res_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_agent_snoop_res_valid |-> snoop_at_sched_q);

  a_snprsp_for_open_snoop :
  assert property (@(posedge clk) disable iff (!rst_n)
    fau_home_snprsp_valid |-> snoop_open_q && fau_home_snprsp.id == snoop_id_q);

  a_snprsp_miss_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    fau_home_snprsp_valid && !fau_home_snprsp.hit |->
        !fau_home_snprsp.beat && !snoop_hit_beat1_q);

  a_snprsp_hit_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fau_home_snprsp_valid && fau_home_snprsp.hit |-> fau_home_snprsp.beat == snoop_hit_beat1_q);

  a_snprsp_hit_after_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    snoop_hit_beat1_q && fau_home_snprsp_valid |-> fau_home_snprsp.hit);

  a_store_snp_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_snp_take |-> store_agent_snp.beat == store_snp_beat_q);

  a_snprsp_hit_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    fau_home_snprsp_valid && fau_home_snprsp.hit |->
        snp_data_queue.size() != 0 && fau_home_snprsp.data == snp_data_queue[0]);

  a_snprsp_hit_from_store :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_snp_take |=> fau_home_snprsp_valid && fau_home_snprsp.hit);

  a_snoop_own_bound :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_own_q <= 8'(SNOOP_OWN_BOUND));

  a_snoop_closed_before_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    snprsp_take && (!fau_home_snprsp.hit || fau_home_snprsp.beat) |=> !fau_home_snprsp_valid);

  // one CompAck per request, in order, reported once
  a_compack_one_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    compack_push |-> !compack_pending_q[sched_agent_compack.lte]);

  a_ack_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ack_take |-> ack_line_expected);

  a_ack_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    agent_sched_ack_done_valid == ack_done_expected_q);

  a_ack_done_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    agent_sched_ack_done_valid |-> agent_sched_ack_done_lte == ack_done_lte_q);

  // write-back beats pass once, in order and unchanged
  a_wb_slice_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wb_queue.size() <= SLICE_DEPTH);

  a_wb_passed_once :
  assert property (@(posedge clk) disable iff (!rst_n) fau_home_wb_valid == (wb_queue.size() != 0));

  a_wb_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    fau_home_wb_valid |-> fau_home_wb == wb_queue[0]);

  // write-back order
  a_wb_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) wb_take |-> fau_home_wb.beat == wb_second_q);

  a_wb_same_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_take && fau_home_wb.beat |-> fau_home_wb.line == wb_line_q &&
        fau_home_wb.dirty == wb_dirty_q);

  // handshake stability, unit side
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fau_home_req_valid && !home_fau_req_ready |=> fau_home_req_valid && $stable(
      fau_home_req
  ));

  a_ack_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fau_home_ack_valid && !home_fau_ack_ready |=>
        fau_home_ack_valid && $stable(
      fau_home_ack_line
  ));

  a_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fau_home_wb_valid && !home_fau_wb_ready |=> fau_home_wb_valid && $stable(
      fau_home_wb
  ));

  a_snprsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fau_home_snprsp_valid && !home_fau_snprsp_ready |=>
        fau_home_snprsp_valid && $stable(
      fau_home_snprsp
  ));

  a_sched_snoop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    agent_sched_snoop_valid && !sched_agent_snoop_ready |=>
        agent_sched_snoop_valid && $stable(
      agent_sched_snoop_line
  ));

  // handshake stability, home side
  a_home_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready && home_fau_fill_valid && !fau_home_fill_ready |=>
        home_fau_fill_valid && $stable(
      home_fau_fill
  ));

  a_home_snp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready && home_fau_snp_valid && !fau_home_snp_ready |=>
        home_fau_snp_valid && $stable(
      home_fau_snp
  ));

  // quiet while not ready
  a_quiet_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ready |-> !fau_home_req_valid && !fau_home_ack_valid && !fau_home_wb_valid &&
        !fau_home_snprsp_valid && !agent_store_fill_valid && !agent_sched_snoop_valid);

  a_quiet_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ready |-> !fau_home_fill_ready && !fau_home_snp_ready && !agent_sched_readown_ready &&
        !agent_sched_compack_ready && !agent_store_snp_ready);

endmodule

bind fau_agent fau_agent_chk u_fau_agent_chk (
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
    .agent_sched_compack_ready  (agent_sched_compack_ready),
    .sched_agent_compack        (sched_agent_compack),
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
    .agent_regs_log             (agent_regs_log),
    .fill_pop                   (fill_take),
    .readown_pop                (readown_pop),
    .tracker_alloc_id           (tracker_alloc_id),
    .tracker_busy_q             (tracker_busy_q)
);
