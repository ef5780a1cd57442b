module fau_agent
  import fau_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,

    // home request channel, ReadOwn
    output logic          fau_home_req_valid,
    output fau_home_req_t fau_home_req,
    input  logic          home_fau_req_ready,

    // home acknowledge channel, CompAck
    output logic              fau_home_ack_valid,
    output logic [LINE_W-1:0] fau_home_ack_line,
    input  logic              home_fau_ack_ready,

    // home fill channel
    input  logic      home_fau_fill_valid,
    input  fau_fill_t home_fau_fill,
    output logic      fau_home_fill_ready,

    // write-back channel
    output logic    fau_home_wb_valid,
    output fau_wb_t fau_home_wb,
    input  logic    home_fau_wb_ready,

    // snoop channel
    input  logic     home_fau_snp_valid,
    input  fau_snp_t home_fau_snp,
    output logic     fau_home_snp_ready,

    // snoop response channel
    output logic        fau_home_snprsp_valid,
    output fau_snprsp_t fau_home_snprsp,
    input  logic        home_fau_snprsp_ready,

    // scheduler
    input  logic                      sched_agent_readown_valid,
    input  fau_readown_t              sched_agent_readown,
    output logic                      agent_sched_readown_ready,
    input  logic                      sched_agent_compack_valid,
    input  fau_compack_t              sched_agent_compack,
    output logic                      agent_sched_compack_ready,
    output logic                      agent_sched_ack_done_valid,
    output logic         [ LTE_W-1:0] agent_sched_ack_done_lte,
    output logic                      agent_sched_snoop_valid,
    output logic         [LINE_W-1:0] agent_sched_snoop_line,
    input  logic                      sched_agent_snoop_ready,
    input  logic                      sched_agent_snoop_res_valid,
    input  fau_snp_res_e              sched_agent_snoop_res,

    // store
    output logic           agent_store_fill_valid,
    output fau_fill_beat_t agent_store_fill,
    input  logic           store_agent_fill_ready,
    input  logic           store_agent_wb_valid,
    input  fau_wb_t        store_agent_wb,
    output logic           agent_store_wb_ready,
    input  logic           store_agent_snp_valid,
    input  fau_line_beat_t store_agent_snp,
    output logic           agent_store_snp_ready,

    // error log
    output logic     agent_regs_log_valid,
    output fau_log_t agent_regs_log
);

  localparam int unsigned READOWN_W = $bits(fau_readown_t);
  localparam int unsigned COMPACK_W = $bits(fau_compack_t);
  localparam int unsigned OFFSET_W = ADDR_W - LINE_W;
  localparam int unsigned SLICE_DEPTH = 2;
  localparam int unsigned LOG_TRK_W = 6;

  typedef enum logic [2:0] {
    SNOOP_IDLE  = 3'd0,
    SNOOP_OFFER = 3'd1,
    SNOOP_WAIT  = 3'd2,
    SNOOP_DATA  = 3'd3,
    SNOOP_DRAIN = 3'd4
  } snoop_state_e;

  // readown queue
  logic                                      readown_push_ready;
  logic                                      readown_pop_valid;
  logic                                      readown_pop;
  fau_readown_t                              readown_head;

  // trackers
  logic          [         NUM_TRACKERS-1:0] tracker_busy_q;
  logic          [         NUM_TRACKERS-1:0] tracker_sent_q;
  logic          [         NUM_TRACKERS-1:0] tracker_beat_q;
  logic          [                LTE_W-1:0] tracker_lte_q      [NUM_TRACKERS];
  fau_loc_t                                  tracker_loc_q      [NUM_TRACKERS];
  logic          [           LINE_TAG_W-1:0] tracker_tag_q      [NUM_TRACKERS];
  logic                                      tracker_free_any;
  logic          [                TRK_W-1:0] tracker_alloc_id;
  logic          [         NUM_TRACKERS-1:0] tracker_alloc_mask;
  logic          [         NUM_TRACKERS-1:0] tracker_sent_mask;
  logic          [         NUM_TRACKERS-1:0] tracker_fill_mask;
  logic          [         NUM_TRACKERS-1:0] tracker_free_mask;

  // readown output register
  logic                                      home_req_valid_q;
  fau_home_req_t                             home_req_q;
  logic                                      home_req_advance;
  logic                                      home_req_take;

  // fill
  logic                                      fill_queue_ready;
  logic                                      fill_head_valid;
  fau_fill_t                                 fill_head;
  logic          [                TRK_W-1:0] fill_tracker;
  logic                                      fill_in_range;
  logic                                      fill_sent;
  logic                                      fill_known;
  logic                                      fill_take;
  logic                                      fill_pass;
  logic                                      fill_drop;
  logic                                      log_valid_q;
  fau_log_t                                  log_q;

  // compack
  logic                                      compack_push_ready;
  logic                                      compack_pop_valid;
  logic                                      compack_take;
  fau_compack_t                              compack_head;
  logic                                      ack_done_valid_q;
  logic          [                LTE_W-1:0] ack_done_lte_q;

  // write-back slice
  logic                                      wb_queue_ready;

  // snoop sequencer
  snoop_state_e                              snoop_state_q;
  snoop_state_e                              snoop_state_d;
  fau_snp_t                                  snoop_q;
  logic                                      snoop_take;
  logic                                      snoop_res_take;
  logic                                      snoop_miss_load;
  logic                                      snoop_hit_load;
  logic                                      snprsp_queue_ready;
  logic          [$clog2(SLICE_DEPTH+1)-1:0] snprsp_count;
  fau_snprsp_t                               snprsp_beat;
  logic                                      snprsp_take;
  logic                                      snprsp_load;

  function automatic logic [TRK_W-1:0] first_free(logic [NUM_TRACKERS-1:0] busy);
    logic [TRK_W-1:0] index;
    index = '0;
    for (int i = NUM_TRACKERS - 1; i >= 0; i--) begin
      if (!busy[i]) index = TRK_W'(i);
    end
    return index;
  endfunction

  function automatic logic [NUM_TRACKERS-1:0] tracker_onehot(logic [TRK_W-1:0] index);
    logic [NUM_TRACKERS-1:0] mask;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      mask[i] = (index == TRK_W'(i));
    end
    return mask;
  endfunction

  // readown queue, one entry per line table entry at most
  assign agent_sched_readown_ready = ready && readown_push_ready;

  fau_agent_queue #(
      .DEPTH(NUM_LTE),
      .WIDTH(READOWN_W)
  ) u_readown_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sched_agent_readown_valid && ready),
      .push_ready(readown_push_ready),
      .push_data (sched_agent_readown),
      .pop_valid (readown_pop_valid),
      .pop_ready (readown_pop),
      .pop_data  (readown_head)
  );

  // tracker allocation
  assign tracker_free_any = !(&tracker_busy_q);
  assign tracker_alloc_id = first_free(tracker_busy_q);
  assign home_req_advance = !home_req_valid_q || home_fau_req_ready;
  assign readown_pop = ready && readown_pop_valid && tracker_free_any && home_req_advance;
  assign home_req_take = home_req_valid_q && home_fau_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_req_valid_q <= 1'b0;
    end else if (home_req_advance) begin
      home_req_valid_q <= readown_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (readown_pop) begin
      home_req_q.line <= readown_head.line;
      home_req_q.trk <= tracker_alloc_id;
      tracker_lte_q[tracker_alloc_id] <= readown_head.lte;
      tracker_loc_q[tracker_alloc_id] <= '{
          set: fau_set_of(readown_head.line),
          way: readown_head.way
      };
      tracker_tag_q[tracker_alloc_id] <= fau_tag_of(readown_head.line);
    end
  end

  assign fau_home_req_valid = home_req_valid_q;
  assign fau_home_req = home_req_q;

  // fill reception
  // Beats are registered before the tracker lookup, so no home input reaches
  // the landing buffer in the same cycle. Two entries keep one beat per cycle
  // flowing.
  assign fau_home_fill_ready = ready && fill_queue_ready;

  fau_fifo #(
      .DEPTH(SLICE_DEPTH),
      .WIDTH($bits(fau_fill_t))
  ) u_fill_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(home_fau_fill_valid && ready),
      .push_ready(fill_queue_ready),
      .push_data (home_fau_fill),
      .pop_valid (fill_head_valid),
      .pop_ready (fill_take),
      .pop_data  (fill_head),
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign fill_tracker = fill_head.trk;
  assign fill_in_range = ((TRK_W + 1)'(fill_tracker) < (TRK_W + 1)'(NUM_TRACKERS));
  assign fill_sent = fill_in_range && tracker_sent_q[fill_tracker];
  assign fill_known = fill_sent && (tracker_beat_q[fill_tracker] == fill_head.beat);

  assign fill_take = ready && fill_head_valid && store_agent_fill_ready;
  assign fill_pass = fill_take && fill_known;
  assign fill_drop = fill_take && !fill_known;

  assign agent_store_fill_valid = ready && fill_head_valid && fill_known;
  assign agent_store_fill.lte = tracker_lte_q[fill_tracker];
  assign agent_store_fill.loc = tracker_loc_q[fill_tracker];
  assign agent_store_fill.line_tag = tracker_tag_q[fill_tracker];
  assign agent_store_fill.beat = fill_head.beat;
  assign agent_store_fill.data = fill_head.data;

  // tracker state
  assign tracker_alloc_mask = readown_pop ? tracker_onehot(tracker_alloc_id) : '0;
  assign tracker_sent_mask = home_req_take ? tracker_onehot(home_req_q.trk) : '0;
  assign tracker_fill_mask = fill_pass ? tracker_onehot(fill_tracker) : '0;
  assign tracker_free_mask = fill_head.beat ? tracker_fill_mask : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_busy_q <= '0;
      tracker_sent_q <= '0;
      tracker_beat_q <= '0;
    end else begin
      if (readown_pop || fill_pass) begin
        tracker_busy_q <= (tracker_busy_q | tracker_alloc_mask) & ~tracker_free_mask;
        tracker_beat_q <= (tracker_beat_q & ~tracker_alloc_mask & ~tracker_free_mask) |
            (tracker_fill_mask & ~tracker_free_mask);
      end
      if (home_req_take || fill_pass) begin
        tracker_sent_q <= (tracker_sent_q | tracker_sent_mask) & ~tracker_free_mask;
      end
    end
  end

  // dropped fill log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
    end else begin
      log_valid_q <= fill_drop;
    end
  end

  // the tag field carries the beat in bit 6 and the tracker id in bits 5:0, whatever the
  // tracker count
  always_ff @(posedge clk) begin
    if (fill_drop) begin
      log_q.code <= ST_LOG_FILL;
      log_q.opcode <= OP_SWAP;
      log_q.size <= SZ_W;
      log_q.rid <= '0;
      log_q.tag <= TAG_W'({fill_head.beat, LOG_TRK_W'(fill_tracker)});
      log_q.addr   <= fill_sent ?
          {tracker_tag_q[fill_tracker], tracker_loc_q[fill_tracker].set, OFFSET_W'(0)} : '0;
    end
  end

  assign agent_regs_log_valid      = log_valid_q;
  assign agent_regs_log            = log_q;

  // compack queue
  assign agent_sched_compack_ready = ready && compack_push_ready;

  fau_agent_queue #(
      .DEPTH(NUM_LTE),
      .WIDTH(COMPACK_W)
  ) u_compack_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sched_agent_compack_valid && ready),
      .push_ready(compack_push_ready),
      .push_data (sched_agent_compack),
      .pop_valid (compack_pop_valid),
      .pop_ready (home_fau_ack_ready && ready),
      .pop_data  (compack_head)
  );

  assign fau_home_ack_valid = ready && compack_pop_valid;
  assign fau_home_ack_line  = compack_head.line;
  assign compack_take       = fau_home_ack_valid && home_fau_ack_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_done_valid_q <= 1'b0;
    end else begin
      ack_done_valid_q <= compack_take;
    end
  end

  always_ff @(posedge clk) begin
    if (compack_take) ack_done_lte_q <= compack_head.lte;
  end

  assign agent_sched_ack_done_valid = ack_done_valid_q;
  assign agent_sched_ack_done_lte = ack_done_lte_q;

  // write-back slice
  // The ready to the store comes from the slice's own count, so the home's
  // ready never reaches the outbound path in the same cycle.
  assign agent_store_wb_ready = ready && wb_queue_ready;

  fau_fifo #(
      .DEPTH(SLICE_DEPTH),
      .WIDTH($bits(fau_wb_t))
  ) u_wb_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(store_agent_wb_valid && ready),
      .push_ready(wb_queue_ready),
      .push_data (store_agent_wb),
      .pop_valid (fau_home_wb_valid),
      .pop_ready (home_fau_wb_ready),
      .pop_data  (fau_home_wb),
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // snoop sequencer
  assign fau_home_snp_ready      = ready && (snoop_state_q == SNOOP_IDLE);
  assign snoop_take              = home_fau_snp_valid && fau_home_snp_ready;
  assign agent_sched_snoop_valid = (snoop_state_q == SNOOP_OFFER);
  assign agent_sched_snoop_line  = snoop_q.line;
  assign snoop_res_take          = (snoop_state_q == SNOOP_WAIT) && sched_agent_snoop_res_valid;
  assign snoop_miss_load         = snoop_res_take && (sched_agent_snoop_res == SNP_MISS);

  assign agent_store_snp_ready   = ready && (snoop_state_q == SNOOP_DATA) && snprsp_queue_ready;
  assign snoop_hit_load          = store_agent_snp_valid && agent_store_snp_ready;
  assign snprsp_load             = snoop_miss_load || snoop_hit_load;
  assign snprsp_take             = fau_home_snprsp_valid && home_fau_snprsp_ready;

  always_comb begin
    snoop_state_d = snoop_state_q;
    unique case (snoop_state_q)
      SNOOP_IDLE:  if (snoop_take) snoop_state_d = SNOOP_OFFER;
      SNOOP_OFFER: if (sched_agent_snoop_ready) snoop_state_d = SNOOP_WAIT;
      SNOOP_WAIT: begin
        if (snoop_res_take) begin
          snoop_state_d = (sched_agent_snoop_res == SNP_HIT) ? SNOOP_DATA : SNOOP_DRAIN;
        end
      end
      SNOOP_DATA:  if (snoop_hit_load && store_agent_snp.beat) snoop_state_d = SNOOP_DRAIN;
      SNOOP_DRAIN: begin
        if (snprsp_take && (snprsp_count == ($clog2(SLICE_DEPTH + 1))'(1))) begin
          snoop_state_d = SNOOP_IDLE;
        end
      end
      default:     snoop_state_d = SNOOP_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_state_q <= SNOOP_IDLE;
    end else begin
      snoop_state_q <= snoop_state_d;
    end
  end

  always_ff @(posedge clk) begin
    if (snoop_take) snoop_q <= home_fau_snp;
  end

  // snoop response slice, whose count gives the store its ready
  always_comb begin
    snprsp_beat.id   = snoop_q.id;
    snprsp_beat.hit  = snoop_hit_load;
    snprsp_beat.beat = snoop_hit_load && store_agent_snp.beat;
    snprsp_beat.data = snoop_hit_load ? store_agent_snp.data : '0;
  end

  fau_fifo #(
      .DEPTH(SLICE_DEPTH),
      .WIDTH($bits(fau_snprsp_t))
  ) u_snprsp_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(snprsp_load),
      .push_ready(snprsp_queue_ready),
      .push_data (snprsp_beat),
      .pop_valid (fau_home_snprsp_valid),
      .pop_ready (home_fau_snprsp_ready),
      .pop_data  (fau_home_snprsp),
      .count     (snprsp_count)
  );

endmodule
