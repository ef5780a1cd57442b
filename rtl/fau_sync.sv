module fau_sync
  import fau_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ingress_sync_bar_valid,
    input  fau_bar_req_t              ingress_sync_bar,
    output logic                      sync_ingress_bar_ready,
    input  logic                      alu_sync_evt_valid,
    input  fau_sync_evt_t             alu_sync_evt,
    input  logic                      store_sync_loss_valid,
    input  fau_loc_t                  store_sync_loss,
    output logic                      sync_store_loss_ready,
    input  logic                      regs_sync_bar_reset_valid,
    input  logic          [BAR_W-1:0] regs_sync_bar_reset_id,
    output logic                      sync_sched_throttle,
    output logic                      sync_egress_rsp_valid,
    output fau_rsp_t                  sync_egress_rsp,
    input  logic                      egress_sync_rsp_ready,
    output logic                      sync_store_unwatch_valid,
    output fau_loc_t                  sync_store_unwatch,
    output logic                      sync_regs_log_valid,
    output fau_log_t                  sync_regs_log
);

  localparam int unsigned KEY_W = $bits(fau_loc_t);
  localparam int unsigned EVQ_DEPTH = 16;
  localparam int unsigned ALU_EVENTS_IN_FLIGHT = 6;
  localparam int unsigned EVQ_THROTTLE = EVQ_DEPTH - ALU_EVENTS_IN_FLIGHT;
  localparam int unsigned USED_W = $clog2(NUM_WAITERS + 1);
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned WAKE_BUFFERS = 4;
  localparam int unsigned BUFFER_W = $clog2(WAKE_BUFFERS);
  localparam int unsigned PAYLOAD_RAM_W = 128;

  typedef enum logic [2:0] {
    ANS_RECHECK = 3'd0,
    ANS_TIMEOUT = 3'd1,
    ANS_ABORTED = 3'd2,
    ANS_RELEASE = 3'd3,
    ANS_WAKE    = 3'd4
  } answer_e;

  // a waiter's word: row of its line, 32-bit lane in the row, and W size
  typedef struct packed {
    logic [1:0] wordpair;
    logic [1:0] lane;
    logic       word_size;
  } word_pos_t;

  typedef struct packed {
    logic                valid;
    logic                barrier;
    logic                timed;
    logic [KEY_W-1:0]    key;
    word_pos_t           pos;
    logic                answer;
    answer_e             code;
    logic [BUFFER_W-1:0] buffer;
  } entry_t;

  typedef struct packed {
    logic [RID_W-1:0]     rid;
    logic [TAG_W-1:0]     tag;
    logic [63:0]          cmp;
    logic [BAR_GEN_W-1:0] gen;
  } payload_t;

  localparam int unsigned PAYLOAD_PAD_W = PAYLOAD_RAM_W - $bits(payload_t);

  entry_t                            table_q             [ NUM_WAITERS];
  entry_t                            table_d             [ NUM_WAITERS];
  logic          [  NUM_WAITERS-1:0] entry_valid;
  logic          [  NUM_WAITERS-1:0] entry_answer;
  logic          [  NUM_WAITERS-1:0] entry_wake;
  logic          [  NUM_WAITERS-1:0] wake_hit;
  logic          [  NUM_WAITERS-1:0] head_match;
  logic          [  NUM_WAITERS-1:0] loss_match;
  logic          [  NUM_WAITERS-1:0] abort_hit;
  logic          [  NUM_WAITERS-1:0] release_hit;
  logic          [  NUM_WAITERS-1:0] unwatch_match;

  // reset state, losses and barrier resets
  logic                              active_q;
  logic                              loss_valid_q;
  fau_loc_t                          loss_loc_q;
  logic                              loss_now;
  logic                              bar_reset_valid_q;
  logic          [        BAR_W-1:0] bar_reset_id_q;
  logic          [       USED_W-1:0] used_count_q;

  // event queue
  logic                              evq_head_valid;
  logic                              evq_head_recheck;
  logic                              evq_head_resolve;
  fau_sync_evt_t                     evq_head;
  logic                              evq_pop;
  logic                              evq_park_hit;

  // free entry and answer candidates
  logic                              free_valid_q;
  logic          [     WAITER_W-1:0] free_idx_q;
  logic                              answer_cand_valid_q;
  logic          [     WAITER_W-1:0] answer_cand_idx_q;

  // sweep
  logic                              sweep_valid_q;
  logic          [     WAITER_W-1:0] sweep_waiter_q;
  logic                              sweep_expired;
  logic                              park_allowed;
  logic                              sweep_hit;
  logic                              sweep_prio_valid_q;
  logic          [     WAITER_W-1:0] sweep_prio_idx_q;

  // barrier arrival and decision stages
  logic                              bar_take;
  logic                              bar_a_valid_q;
  fau_bar_req_t                      bar_a_q;
  logic                              bar_table_full;
  logic                              bar_err;
  logic                              bar_last;
  logic                              bar_park;
  logic          [    BAR_GEN_W-1:0] bar_gen;
  logic                              bar_t_valid_q;
  logic                              bar_t_err_q;
  logic                              bar_t_last_q;
  logic                              bar_t_park_q;
  logic          [    BAR_GEN_W-1:0] bar_t_gen_q;
  logic          [        RID_W-1:0] bar_t_rid_q;
  logic          [        TAG_W-1:0] bar_t_tag_q;
  logic          [        BAR_W-1:0] bar_t_id_q;
  logic                              bar_t_abort;

  // wake buffers, each the row of a write that woke waiters still to be answered
  logic          [        ROW_W-1:0] buffer_row_q        [WAKE_BUFFERS];
  logic          [ WAKE_BUFFERS-1:0] buffer_busy;
  logic                              buffer_free_valid;
  logic          [     BUFFER_W-1:0] buffer_free_idx;

  // per-cycle slot decisions
  logic                              lane_free;
  logic                              ev_park;
  logic                              ev_park_lost;
  logic                              resolve_go;
  logic                              ev_write;
  logic                              ev_retry;
  logic                              ev_hold;
  logic                              ev_go;
  logic                              park_go;
  logic                              retry_go;
  logic                              wake_any;
  logic                              wake_go;
  logic                              bar_ram;
  logic                              bar_lane;
  logic                              answer_req;
  logic          [     WAITER_W-1:0] answer_idx;
  logic                              answer_ok;
  logic                              answer_go;
  logic                              alloc_go;
  logic                              free_go;
  logic          [     WAITER_W-1:0] free_entry;

  // payload ram port
  logic                              ram_ce;
  logic                              ram_we;
  logic          [     WAITER_W-1:0] ram_addr;
  payload_t                          ram_wpayload;
  logic          [PAYLOAD_RAM_W-1:0] ram_wdata;
  // pad bits above the payload are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [PAYLOAD_RAM_W-1:0] ram_rdata;
  // the compare value is read only by the checker
  payload_t                          ram_rpayload;
  /* verilator lint_on UNUSEDSIGNAL */

  // read stage
  answer_e                           read_code_q;
  logic          [             63:0] read_value_q;
  logic                              imm_valid_q;
  fau_rsp_t                          imm_rsp_q;
  fau_rsp_t                          imm_rsp_d;
  logic                              lane_q;
  fau_rsp_t                          rsp_push;

  // output queue
  logic          [    RSP_CNT_W-1:0] rsp_count;

  // read only by the checker, the credits guarantee room
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              rsp_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // unwatch check
  logic                              unwatch_check_q;
  logic          [        KEY_W-1:0] unwatch_loc_q;

  // the word of a waiter in a row, zero-extended as a response carries it
  function automatic logic [63:0] word_of(logic [ROW_W-1:0] row, logic [1:0] lane, logic word_size);
    logic [63:0] half;
    half = lane[1] ? row[127:64] : row[63:0];
    if (word_size) return {32'd0, lane[0] ? half[63:32] : half[31:0]};
    return half;
  endfunction

  // a write changed a waiter's word when it changed a lane of it
  function automatic logic word_changed(word_pos_t pos, logic [1:0] wordpair,
                                        logic [ROW_LANES-1:0] changed);
    logic [ROW_LANES-1:0] lanes;
    lanes = pos.word_size ? (ROW_LANES'(1) << pos.lane) : (ROW_LANES'(3) << {pos.lane[1], 1'b0});
    return (pos.wordpair == wordpair) && ((lanes & changed) != '0);
  endfunction

  // out of reset, losses and barrier resets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q          <= 1'b0;
      loss_valid_q      <= 1'b0;
      loss_loc_q        <= '0;
      bar_reset_valid_q <= 1'b0;
      bar_reset_id_q    <= '0;
    end else begin
      active_q          <= 1'b1;
      bar_reset_valid_q <= regs_sync_bar_reset_valid;
      loss_valid_q      <= store_sync_loss_valid && sync_store_loss_ready;
      if (store_sync_loss_valid && sync_store_loss_ready) loss_loc_q <= store_sync_loss;
      if (regs_sync_bar_reset_valid) bar_reset_id_q <= regs_sync_bar_reset_id;
    end
  end

  // A loss bypasses the event queue and is always taken out of reset, so that a snoop answer or
  // a write-back never waits for response credits. A write of its location queued before it may
  // still change a waiter's word, which is then answered OK, so the loss answers its waiters
  // RECHECK only once the youngest such write has left the queue.
  assign sync_store_loss_ready = active_q;

  fau_sync_evq #(
      .DEPTH      (EVQ_DEPTH),
      .THROTTLE_AT(EVQ_THROTTLE)
  ) u_evq (
      .clk           (clk),
      .rst_n         (rst_n),
      .alu_evt_valid (alu_sync_evt_valid),
      .alu_evt       (alu_sync_evt),
      .loss_valid_q  (loss_valid_q),
      .loss_loc_q    (loss_loc_q),
      .loss_now      (loss_now),
      .head_valid    (evq_head_valid),
      .head_recheck  (evq_head_recheck),
      .head_resolve  (evq_head_resolve),
      .head_evt      (evq_head),
      .pop           (evq_pop),
      .park_query_loc(unwatch_loc_q),
      .park_query_hit(evq_park_hit),
      .throttle      (sync_sched_throttle)
  );

  // barrier arrivals, registered, decided, then applied to the table
  assign sync_ingress_bar_ready = active_q &&
      ((RSP_CNT_W'(rsp_count) + RSP_CNT_W'(lane_q) + RSP_CNT_W'(bar_a_valid_q) +
        RSP_CNT_W'(bar_t_valid_q) + RSP_CNT_W'(1)) < RSP_CNT_W'(RSP_DEPTH));
  assign bar_take = ingress_sync_bar_valid && sync_ingress_bar_ready;
  assign bar_table_full = (used_count_q + USED_W'(bar_t_valid_q && bar_t_park_q)) >=
                          USED_W'(NUM_WAITERS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_a_valid_q <= 1'b0;
      bar_t_valid_q <= 1'b0;
      bar_t_err_q   <= 1'b0;
      bar_t_last_q  <= 1'b0;
      bar_t_park_q  <= 1'b0;
    end else begin
      bar_a_valid_q <= bar_take;
      bar_t_valid_q <= bar_a_valid_q;
      if (bar_a_valid_q) begin
        bar_t_err_q  <= bar_err;
        bar_t_last_q <= bar_last;
        bar_t_park_q <= bar_park;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bar_take) bar_a_q <= ingress_sync_bar;
    if (bar_a_valid_q) begin
      bar_t_rid_q <= bar_a_q.rid;
      bar_t_tag_q <= bar_a_q.tag;
      bar_t_id_q  <= bar_a_q.id;
      bar_t_gen_q <= bar_gen;
    end
  end

  fau_sync_barrier u_barrier (
      .clk         (clk),
      .rst_n       (rst_n),
      .arrive_valid(bar_a_valid_q),
      .arrive_id   (bar_a_q.id),
      .arrive_count(bar_a_q.count),
      .table_full  (bar_table_full),
      .reset_valid (bar_reset_valid_q),
      .reset_id    (bar_reset_id_q),
      .result_err  (bar_err),
      .result_last (bar_last),
      .result_park (bar_park),
      .result_gen  (bar_gen)
  );

  // a reset after the decision aborts the arrival as it parks
  assign bar_t_abort = bar_reset_valid_q && (bar_reset_id_q == bar_t_id_q);
  assign bar_ram = bar_t_valid_q && bar_t_park_q;
  assign bar_lane = bar_t_valid_q && !bar_t_park_q;

  assign sync_regs_log_valid = bar_t_valid_q && bar_t_err_q;

  always_comb begin
    sync_regs_log        = '0;
    sync_regs_log.code   = ST_ERR_BARRIER;
    sync_regs_log.opcode = OP_BARRIER;
    sync_regs_log.rid    = bar_t_rid_q;
    sync_regs_log.tag    = bar_t_tag_q;
  end

  // waiters and arrivals in the table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) used_count_q <= '0;
    else used_count_q <= used_count_q + USED_W'(alloc_go) - USED_W'(free_go);
  end

  fau_sync_sweep u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .park_valid    (park_go),
      .park_waiter   (free_idx_q),
      .park_timeout  (evq_head.timeout),
      .park_allowed  (park_allowed),
      .sweep_valid_q (sweep_valid_q),
      .sweep_waiter_q(sweep_waiter_q),
      .sweep_expired (sweep_expired)
  );

  // entry vectors
  always_comb begin
    for (int i = 0; i < NUM_WAITERS; i++) begin
      entry_valid[i] = table_q[i].valid;
      entry_answer[i] = table_q[i].answer;
      entry_wake[i] = table_q[i].valid && table_q[i].answer && (table_q[i].code == ANS_WAKE);
      head_match[i]     = table_q[i].valid && !table_q[i].barrier && !table_q[i].answer &&
                          (table_q[i].key == evq_head.loc);
      wake_hit[i] = head_match[i] &&
          word_changed(table_q[i].pos, evq_head.offset[5:4], evq_head.changed);
      loss_match[i]     = loss_now && table_q[i].valid && !table_q[i].barrier &&
                          !table_q[i].answer && (table_q[i].key == loss_loc_q);
      release_hit[i]    = bar_t_valid_q && bar_t_last_q && table_q[i].valid &&
                          table_q[i].barrier && !table_q[i].answer &&
                          (table_q[i].key == KEY_W'(bar_t_id_q));
      abort_hit[i]      = bar_reset_valid_q && table_q[i].valid && table_q[i].barrier &&
                          !table_q[i].answer && !release_hit[i] &&
                          (table_q[i].key == KEY_W'(bar_reset_id_q));
      unwatch_match[i]  = table_q[i].valid && !table_q[i].barrier &&
                          (table_q[i].key == unwatch_loc_q);
    end
  end

  fau_sync_pick #(
      .N     (NUM_WAITERS),
      .STICKY(1'b1)
  ) u_free_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (~entry_valid),
      .used        (alloc_go),
      .pick_valid_q(free_valid_q),
      .pick_idx_q  (free_idx_q)
  );

  fau_sync_pick #(
      .N     (NUM_WAITERS),
      .STICKY(1'b0)
  ) u_answer_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (entry_answer),
      .used        (answer_go && !sweep_prio_valid_q),
      .pick_valid_q(answer_cand_valid_q),
      .pick_idx_q  (answer_cand_idx_q)
  );

  // wake buffers in use, and the lowest free one
  always_comb begin
    buffer_busy = '0;
    for (int i = 0; i < NUM_WAITERS; i++) begin
      if (entry_wake[i]) buffer_busy[table_q[i].buffer] = 1'b1;
    end
    buffer_free_valid = 1'b0;
    buffer_free_idx   = '0;
    for (int buffer = WAKE_BUFFERS - 1; buffer >= 0; buffer--) begin
      if (!buffer_busy[buffer]) begin
        buffer_free_valid = 1'b1;
        buffer_free_idx   = BUFFER_W'(buffer);
      end
    end
  end

  // slot arbitration: barrier stage, answers, events
  // lanes for arrivals in the two barrier stages are held back from the others
  assign lane_free = (RSP_CNT_W'(rsp_count) + RSP_CNT_W'(lane_q) + RSP_CNT_W'(bar_a_valid_q) +
                      RSP_CNT_W'(bar_t_valid_q)) < RSP_CNT_W'(RSP_DEPTH);

  always_comb begin
    answer_req = sweep_prio_valid_q || answer_cand_valid_q;
    answer_idx = sweep_prio_valid_q ? sweep_prio_idx_q : answer_cand_idx_q;
    answer_ok = table_q[answer_idx].valid && table_q[answer_idx].answer;
    answer_go = answer_req && answer_ok && lane_free && !bar_t_valid_q;

    ev_park = evq_head_valid && (evq_head.kind == EV_PARK);
    ev_write = evq_head_valid && (evq_head.kind == EV_WRITE);
    ev_park_lost = evq_head_recheck;
    ev_retry = ev_park && !free_valid_q;

    // a park also waits while an arrival is being decided, which counts on no other allocation
    park_go = ev_park && free_valid_q && !answer_go && park_allowed && !bar_t_valid_q &&
              !bar_a_valid_q;
    retry_go = ev_retry && !answer_go && lane_free && !bar_t_valid_q;

    // a write that changed a parked waiter's word answers it from a wake buffer
    wake_any = ev_write && (wake_hit != '0);
    wake_go = wake_any && buffer_free_valid;
    ev_hold = wake_any && !buffer_free_valid;

    // parks allocate without the wake terms, which keeps them off the ram address
    ev_go = park_go || retry_go || (evq_head_valid && !ev_park && !ev_hold);
    evq_pop = ev_go;
    resolve_go = ev_write && evq_head_resolve && !ev_hold;

    alloc_go = park_go || bar_ram;
    free_go = answer_go;
    free_entry = answer_idx;
  end

  assign sweep_hit = sweep_valid_q && sweep_expired && table_q[sweep_waiter_q].valid &&
                     !table_q[sweep_waiter_q].barrier && table_q[sweep_waiter_q].timed;

  // entry next state, applied in the order the steps are listed
  always_comb begin
    for (int i = 0; i < NUM_WAITERS; i++) begin
      table_d[i] = table_q[i];

      // allocate
      if (alloc_go && (free_idx_q == WAITER_W'(i))) begin
        table_d[i] = '0;
        table_d[i].valid = 1'b1;
        table_d[i].barrier = bar_ram;
        table_d[i].timed = !bar_ram && (evq_head.timeout != '0);
        table_d[i].key = bar_ram ? KEY_W'(bar_t_id_q) : evq_head.loc;
        table_d[i].pos.wordpair = evq_head.offset[5:4];
        table_d[i].pos.lane = evq_head.offset[3:2];
        table_d[i].pos.word_size = (evq_head.size == SZ_W);
        if (bar_ram ? bar_t_abort : ev_park_lost) begin
          table_d[i].answer = 1'b1;
          table_d[i].code   = bar_ram ? ANS_ABORTED : ANS_RECHECK;
        end
      end

      // wake by a write
      if (wake_go && wake_hit[i]) begin
        table_d[i].answer = 1'b1;
        table_d[i].code   = ANS_WAKE;
        table_d[i].buffer = buffer_free_idx;
      end

      // loss of the line, at once or behind its youngest queued write
      if ((loss_match[i] || (resolve_go && head_match[i])) && !table_d[i].answer) begin
        table_d[i].answer = 1'b1;
        table_d[i].code   = ANS_RECHECK;
      end

      // time-out
      if (sweep_hit && (sweep_waiter_q == WAITER_W'(i)) && !table_d[i].answer) begin
        table_d[i].answer = 1'b1;
        table_d[i].code   = ANS_TIMEOUT;
      end

      // barrier reset and release
      if (abort_hit[i]) begin
        table_d[i].answer = 1'b1;
        table_d[i].code   = ANS_ABORTED;
      end
      if (release_hit[i]) begin
        table_d[i].answer = 1'b1;
        table_d[i].code   = ANS_RELEASE;
      end

      // free
      if (free_go && (free_entry == WAITER_W'(i))) table_d[i] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_WAITERS; i++) table_q[i] <= '0;
    end else begin
      for (int i = 0; i < NUM_WAITERS; i++) table_q[i] <= table_d[i];
    end
  end

  // sweep answers jump the round-robin to keep the time-out bound
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_prio_valid_q <= 1'b0;
      sweep_prio_idx_q   <= '0;
    end else begin
      if (sweep_prio_valid_q && (answer_go || !answer_ok)) begin
        sweep_prio_valid_q <= 1'b0;
      end else if (!sweep_prio_valid_q && sweep_hit) begin
        sweep_prio_valid_q <= 1'b1;
        sweep_prio_idx_q   <= sweep_waiter_q;
      end
    end
  end

  // wake buffer rows
  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < WAKE_BUFFERS; buffer++) begin
      if (wake_go && (buffer_free_idx == BUFFER_W'(buffer))) buffer_row_q[buffer] <= evq_head.value;
    end
  end

  // payload ram
  always_comb begin
    ram_wpayload = '0;
    if (bar_ram) begin
      ram_wpayload.rid = bar_t_rid_q;
      ram_wpayload.tag = bar_t_tag_q;
      ram_wpayload.gen = bar_t_gen_q;
    end else begin
      ram_wpayload.rid = evq_head.rid;
      ram_wpayload.tag = evq_head.tag;
      ram_wpayload.cmp = evq_head.value[63:0];
    end
    ram_wdata = {PAYLOAD_PAD_W'(0), ram_wpayload};

    ram_we = alloc_go;
    ram_ce = alloc_go || free_go;
    ram_addr = alloc_go ? free_idx_q : free_entry;
  end

  fau_ram_1p #(
      .DEPTH(NUM_WAITERS),
      .WIDTH(PAYLOAD_RAM_W)
  ) u_payload_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign ram_rpayload = payload_t'(ram_rdata[$bits(payload_t)-1:0]);

  // immediate responses
  always_comb begin
    imm_rsp_d        = '0;
    imm_rsp_d.rid    = retry_go ? evq_head.rid : bar_t_rid_q;
    imm_rsp_d.tag    = retry_go ? evq_head.tag : bar_t_tag_q;
    imm_rsp_d.status = ST_RETRY;
    if (!retry_go && bar_t_err_q) imm_rsp_d.status = ST_ERR_BARRIER;
    if (!retry_go && bar_t_last_q) begin
      imm_rsp_d.status = ST_OK;
      imm_rsp_d.data   = OPND_W'(bar_t_gen_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      imm_valid_q <= 1'b0;
      lane_q      <= 1'b0;
    end else begin
      imm_valid_q <= retry_go || bar_lane;
      lane_q      <= retry_go || bar_lane || answer_go;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_go) begin
      read_code_q <= table_q[answer_idx].code;
      read_value_q <= word_of(
          buffer_row_q[table_q[answer_idx].buffer],
          table_q[answer_idx].pos.lane,
          table_q[answer_idx].pos.word_size
      );
    end
    if (retry_go || bar_lane) imm_rsp_q <= imm_rsp_d;
  end

  always_comb begin
    rsp_push     = '0;
    rsp_push.rid = ram_rpayload.rid;
    rsp_push.tag = ram_rpayload.tag;
    if (imm_valid_q) begin
      rsp_push = imm_rsp_q;
    end else begin
      unique case (read_code_q)
        ANS_RECHECK: rsp_push.status = ST_RECHECK;
        ANS_TIMEOUT: rsp_push.status = ST_TIMEOUT;
        ANS_ABORTED: rsp_push.status = ST_ABORTED;
        ANS_RELEASE: begin
          rsp_push.status = ST_OK;
          rsp_push.data   = OPND_W'(ram_rpayload.gen);
        end
        ANS_WAKE: begin
          rsp_push.status = ST_OK;
          rsp_push.data   = OPND_W'(read_value_q);
        end
        // unreachable, no entry is given another code
        /* verilator coverage_off */
        default: rsp_push.status = ST_OK;
        /* verilator coverage_on */
      endcase
    end
  end

  fau_fifo #(
      .DEPTH(RSP_DEPTH),
      .WIDTH($bits(fau_rsp_t))
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(lane_q),
      .push_ready(rsp_push_ready),
      .push_data (rsp_push),
      .pop_valid (sync_egress_rsp_valid),
      .pop_ready (egress_sync_rsp_ready),
      .pop_data  (sync_egress_rsp),
      .count     (rsp_count)
  );

  // unwatch once no waiter or queued park is left on the line, also after a park got RETRY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unwatch_check_q <= 1'b0;
      unwatch_loc_q   <= '0;
    end else begin
      unwatch_check_q <= (free_go && !table_q[free_entry].barrier) || retry_go;
      if (retry_go) unwatch_loc_q <= KEY_W'(evq_head.loc);
      else if (free_go) unwatch_loc_q <= table_q[free_entry].key;
    end
  end

  // A park of the line in stage W of the ALU is not checked here. Its watch set reaches the tags
  // in the same cycle and wins over the unwatch there, which keeps the ALU event off this port.
  assign sync_store_unwatch_valid = unwatch_check_q && (unwatch_match == '0) && !evq_park_hit;
  assign sync_store_unwatch = fau_loc_t'(unwatch_loc_q);

endmodule
