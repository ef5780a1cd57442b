module fau_sched_table
  import fau_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // dispatch and action stage
    input  logic                                disp_take,
    // only the entry and the issue fields are kept per request
    // verilator lint_off UNUSEDSIGNAL
    input  fau_disp_t                           ingress_sched_disp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                req_valid,
    input  fau_disp_t                           req,
    input  logic      [NUM_LTE-1:0]             req_match,
    output logic                                action_fire,
    output logic                                alloc_valid,
    output logic      [  LTE_W-1:0]             alloc_lte,
    output logic      [ LINE_W-1:0]             alloc_line,
    output logic      [NUM_LTE-1:0]             lte_valid,
    output logic      [NUM_LTE-1:0][LINE_W-1:0] lte_line,

    // snoop sequencer
    input  logic [ LINE_W-1:0] snoop_line,
    input  logic               snoop_lookup_valid,
    input  logic [  LTE_W-1:0] snoop_lookup_lte,
    input  logic               snoop_alloc,
    input  logic               snoop_stop_valid,
    input  logic [  LTE_W-1:0] snoop_stop_lte,
    input  logic [  WAY_W-1:0] snoop_stop_way,
    input  logic               snoop_end_valid,
    input  logic               snoop_end_hit,
    input  logic [  LTE_W-1:0] snoop_end_lte,
    input  logic [NUM_LTE-1:0] snoop_pin,
    output logic [NUM_LTE-1:0] lte_lookup,
    output logic [NUM_LTE-1:0] lte_ready,
    output logic [NUM_LTE-1:0] lte_closing,

    // issue
    input  logic                                            commit,
    input  logic         [         LTE_W-1:0]               commit_lte,
    input  logic                                            i_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  fau_issue_t                                      i_issue,
    // verilator lint_on UNUSEDSIGNAL
    input  fau_alu_occ_t [ALU_OCC_STAGES-1:0]               alu_occ,
    input  logic         [     NUM_BANKS-1:0]               snoop_bank_hold,
    output logic         [       NUM_LTE-1:0]               eligible,
    output logic         [       NUM_LTE-1:0]               newfill,
    output logic         [       NUM_LTE-1:0][ ENTRY_W-1:0] head_entry,
    output logic         [       NUM_LTE-1:0][         1:0] head_wordpair,
    output logic         [       NUM_LTE-1:0][REGION_W-1:0] head_region,
    output fau_loc_t     [       NUM_LTE-1:0]               lte_loc,

    // store
    output logic                        sched_store_lookup_valid,
    output fau_lookup_t                 sched_store_lookup,
    input  logic                        store_sched_lookup_res_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  fau_lookup_res_t             store_sched_lookup_res,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        sched_store_unpin_valid,
    output fau_loc_t                    sched_store_unpin,
    output logic                        sched_store_release_valid,
    output fau_lte_loc_t                sched_store_release,
    input  logic                        store_sched_release_done_valid,
    input  logic            [LTE_W-1:0] store_sched_release_done_lte,
    output logic                        sched_store_fold_valid,
    output fau_loc_t                    sched_store_fold,
    input  logic                        store_sched_fold_done,
    input  logic                        store_sched_filled_valid,
    input  logic            [LTE_W-1:0] store_sched_filled_lte,

    // agent
    output logic                     sched_agent_readown_valid,
    output fau_readown_t             sched_agent_readown,
    input  logic                     agent_sched_readown_ready,
    output logic                     sched_agent_compack_valid,
    output fau_compack_t             sched_agent_compack,
    input  logic                     agent_sched_compack_ready,
    input  logic                     agent_sched_ack_done_valid,
    input  logic         [LTE_W-1:0] agent_sched_ack_done_lte,

    // merge completions
    output logic                merge_valid,
    output logic [ ENTRY_W-1:0] merge_entry,
    output logic [REGION_W-1:0] merge_region,
    output logic [   RID_W-1:0] merge_rid,
    output logic [   TAG_W-1:0] merge_tag,
    input  logic                merge_room,
    output logic [         1:0] merge_flight,

    output logic [NUM_REGIONS-1:0] region_active
);

  localparam int unsigned RESERVED = NUM_LTE - 1;

  typedef enum logic [3:0] {
    S_FREE,
    S_LOOKUP,
    S_WAIT_WAY,
    S_FILL,
    S_READY,
    S_SNOOPED,
    S_RELEASE,
    S_GONE,
    S_RETIRE
  } lte_state_e;

  typedef struct packed {
    logic [1:0]          wordpair;
    logic [REGION_W-1:0] region;
  } req_field_t;

  // line table control
  lte_state_e   [    NUM_LTE-1:0]               state_q;
  logic         [    NUM_LTE-1:0]               pinned_q;
  logic         [    NUM_LTE-1:0]               queued_q;
  logic         [    NUM_LTE-1:0]               ack_need_q;
  logic         [    NUM_LTE-1:0]               ack_req_q;
  logic         [    NUM_LTE-1:0]               ack_wait_q;
  logic         [    NUM_LTE-1:0]               readown_req_q;
  logic         [    NUM_LTE-1:0]               fold_need_q;

  // line table data
  logic         [    NUM_LTE-1:0][  LINE_W-1:0] line_q;
  logic         [    NUM_LTE-1:0][   WAY_W-1:0] way_q;
  fau_mode_e    [    NUM_LTE-1:0]               mode_q;
  logic         [    NUM_LTE-1:0][REGION_W-1:0] region_q;
  logic         [    NUM_LTE-1:0][   RID_W-1:0] rid_q;
  logic         [    NUM_LTE-1:0][   TAG_W-1:0] tag_q;
  logic         [    NUM_LTE-1:0][ ENTRY_W-1:0] head_q;
  logic         [    NUM_LTE-1:0][ ENTRY_W-1:0] tail_q;
  logic         [    NUM_LTE-1:0][ ENTRY_W-1:0] head_next_q;
  req_field_t   [    NUM_LTE-1:0]               head_field_q;

  // request buffer side
  logic         [NUM_ENTRIES-1:0][ ENTRY_W-1:0] next_q;
  req_field_t   [NUM_ENTRIES-1:0]               field_q;

  logic                                         fold_busy_q;
  logic         [      LTE_W-1:0]               fold_lte_q;
  logic                                         retry_turn_q;
  logic         [            1:0]               merge_flight_q;
  logic                                         readown_valid_q;
  fau_readown_t                                 readown_q;
  logic                                         compack_valid_q;
  fau_compack_t                                 compack_q;
  logic                                         unpin_valid_q;
  fau_loc_t                                     unpin_q;
  logic                                         release_valid_q;
  fau_lte_loc_t                                 release_q;
  logic                                         merge_lookup;

  logic         [    NUM_LTE-1:0]               free_vec;
  logic         [    NUM_LTE-1:0]               retry_vec;
  logic         [    NUM_LTE-1:0]               busy_vec;
  logic         [    NUM_LTE-1:0]               req_block;
  logic         [    NUM_LTE-1:0]               drained_idle;
  logic         [    NUM_LTE-1:0]               retire_vec;
  logic         [    NUM_LTE-1:0]               release_vec;
  logic         [    NUM_LTE-1:0]               fold_vec;
  logic         [    NUM_LTE-1:0]               readown_vec;
  logic         [    NUM_LTE-1:0]               compack_vec;
  logic         [    NUM_LTE-1:0]               retry_gnt;
  logic         [    NUM_LTE-1:0]               app_vec;
  logic         [    NUM_LTE-1:0]               pop_vec;
  logic         [    NUM_LTE-1:0]               last_vec;
  logic         [    NUM_LTE-1:0]               commit_vec;

  logic                                         req_hit;
  logic                                         req_hit_reserved;
  logic                                         req_hit_closing;
  logic         [      LTE_W-1:0]               hit_lte;
  logic                                         any_free;
  logic         [      LTE_W-1:0]               free_lte;
  logic                                         port_for_action;
  logic                                         append;
  logic                                         alloc;
  logic                                         mergeable;
  logic                                         retry_fire;
  logic         [      LTE_W-1:0]               retry_lte;

  logic                                         res_own;
  logic         [      LTE_W-1:0]               res_lte;
  logic                                         merge_pop;
  logic         [    ENTRY_W-1:0]               commit_next;
  logic         [    ENTRY_W-1:0]               merge_next;
  req_field_t                                   commit_next_field;
  req_field_t                                   merge_next_field;
  logic         [    ENTRY_W-1:0]               commit_after;
  logic         [    ENTRY_W-1:0]               merge_after;

  logic         [     LINE_W-1:0]               retry_line;
  logic                                         retire;
  logic                                         snoop_unpin;
  logic         [      LTE_W-1:0]               retire_lte;
  logic                                         unpin_load;
  fau_loc_t                                     unpin_loc;
  fau_loc_t                                     release_loc;
  logic                                         release_start;
  logic         [      LTE_W-1:0]               release_lte;
  logic                                         fold_start;
  logic         [      LTE_W-1:0]               fold_lte;
  logic                                         readown_load;
  logic         [      LTE_W-1:0]               readown_lte;
  logic                                         compack_load;
  logic         [      LTE_W-1:0]               compack_lte;

  function automatic fau_loc_t loc_select(logic [NUM_LTE-1:0] onehot, fau_loc_t [NUM_LTE-1:0] locs);
    fau_loc_t loc;
    loc = '0;
    for (int e = 0; e < NUM_LTE; e++) loc |= locs[e] & {$bits(fau_loc_t) {onehot[e]}};
    return loc;
  endfunction

  // state vectors
  always_comb begin
    for (int e = 0; e < NUM_LTE; e++) begin
      lte_valid[e] = (state_q[e] != S_FREE);
      lte_lookup[e] = (state_q[e] == S_LOOKUP);
      lte_ready[e] = (state_q[e] == S_READY);
      lte_closing[e] = (state_q[e] == S_RETIRE)
                       || (release_valid_q && (release_q.lte == LTE_W'(e)));
      free_vec[e] = (state_q[e] == S_FREE) && (e != RESERVED);
      retry_vec[e] = (state_q[e] == S_WAIT_WAY);
      lte_loc[e] = '{set: fau_set_of(line_q[e]), way: way_q[e]};
    end
  end

  assign lte_line = line_q;

  // ops of each entry in stages I to X
  // An op in W is left out because W never holds. It has gone by the time the
  // registered release or unpin reaches the store.
  always_comb begin
    busy_vec = '0;
    if (i_valid) busy_vec[i_issue.lte] = 1'b1;
    for (int s = 0; s < ALU_OCC_STAGES - 1; s++) begin
      if (alu_occ[s].valid) busy_vec[alu_occ[s].lte] = 1'b1;
    end
  end

  // action stage
  assign req_hit_reserved = req_match[RESERVED];
  assign req_hit_closing = (req_match & lte_closing) != '0;
  assign req_hit = (req_match & ~(NUM_LTE'(1) << RESERVED)) != '0;
  assign hit_lte = fau_first_lte(req_match);
  assign any_free = (free_vec != '0);
  assign free_lte = fau_first_lte(free_vec);
  assign mergeable = (req.opcode == OP_ADD) && req.nr && (req.mode == MODE_OWNED) && merge_room;

  // wait-way retries get every other cycle of the lookup port while pending
  assign port_for_action = !snoop_lookup_valid && !(retry_turn_q && (retry_vec != '0));
  assign append = req_valid && req_hit && !req_hit_reserved && !req_hit_closing;
  assign alloc = req_valid && !req_hit && !req_hit_reserved && any_free && port_for_action;
  assign action_fire = append || alloc;
  assign req_block = req_valid ? req_match : '0;

  assign alloc_valid = alloc || snoop_alloc;
  assign alloc_lte = snoop_alloc ? LTE_W'(RESERVED) : free_lte;
  assign alloc_line = snoop_alloc ? snoop_line : req.line;

  fau_rr_arb #(
      .N(NUM_LTE)
  ) u_retry_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (retry_vec),
      .advance(retry_fire),
      .gnt    (retry_gnt)
  );

  assign retry_line = line_q[retry_lte];
  assign retry_fire = (retry_vec != '0) && !snoop_lookup_valid && !alloc;
  assign retry_lte  = fau_first_lte(retry_gnt);

  // lookup port, snoops first
  always_comb begin
    sched_store_lookup_valid = snoop_lookup_valid || alloc || retry_fire;
    sched_store_lookup       = '0;
    merge_lookup             = 1'b0;
    if (snoop_lookup_valid) begin
      sched_store_lookup.kind = LK_SNOOP;
      sched_store_lookup.lte  = snoop_lookup_lte;
      sched_store_lookup.line = snoop_alloc ? snoop_line : line_q[snoop_lookup_lte];
    end else if (alloc) begin
      merge_lookup              = mergeable;
      sched_store_lookup.kind   = mergeable ? LK_MERGE : LK_ACTIVATE;
      sched_store_lookup.lte    = free_lte;
      sched_store_lookup.line   = req.line;
      sched_store_lookup.size   = req.size;
      sched_store_lookup.offset = req.offset;
      sched_store_lookup.addend = req.addend;
    end else if (retry_fire) begin
      sched_store_lookup.kind = LK_ACTIVATE;
      sched_store_lookup.lte  = retry_lte;
      sched_store_lookup.line = retry_line;
    end
  end

  // lookup results of the entry's own activation
  assign res_own = store_sched_lookup_res_valid && (store_sched_lookup_res.kind != LK_SNOOP);
  assign res_lte = store_sched_lookup_res.lte;
  assign merge_pop = res_own && store_sched_lookup_res.merged;

  assign merge_valid = merge_pop;
  assign merge_entry = head_q[res_lte];
  assign merge_region = head_field_q[res_lte].region;
  assign merge_rid = rid_q[res_lte];
  assign merge_tag = tag_q[res_lte];

  // next heads for the two pop ports
  assign commit_next = head_next_q[commit_lte];
  assign commit_next_field = field_q[commit_next];
  assign commit_after = next_q[commit_next];
  assign merge_next = head_next_q[res_lte];
  assign merge_next_field = field_q[merge_next];
  assign merge_after = next_q[merge_next];

  always_comb begin
    for (int e = 0; e < NUM_LTE; e++) begin
      commit_vec[e] = commit && (commit_lte == LTE_W'(e));
      app_vec[e]    = append && (hit_lte == LTE_W'(e));
      pop_vec[e]    = commit_vec[e] || (merge_pop && (res_lte == LTE_W'(e)));
      last_vec[e]   = (head_q[e] == tail_q[e]);
    end
  end

  // drain, release, retire, fold, readown and compack candidates
  always_comb begin
    for (int e = 0; e < NUM_LTE; e++) begin
      drained_idle[e] = !queued_q[e] && !busy_vec[e] && !ack_need_q[e] && !ack_req_q[e]
                        && !ack_wait_q[e] && !snoop_pin[e] && !req_block[e] && (e != RESERVED);
      release_vec[e] = (state_q[e] == S_READY) && drained_idle[e] && (mode_q[e] == MODE_PASSTHRU);
      retire_vec[e]   = ((state_q[e] == S_READY) && (mode_q[e] == MODE_OWNED)
                         || (state_q[e] == S_GONE)) && drained_idle[e];
      fold_vec[e] = (state_q[e] == S_READY) && fold_need_q[e] && queued_q[e];
      readown_vec[e]  = (state_q[e] == S_FILL) && readown_req_q[e] && !ack_need_q[e]
                        && !ack_req_q[e] && !ack_wait_q[e];
      compack_vec[e] = ack_req_q[e];
      eligible[e]     = (state_q[e] == S_READY) && queued_q[e] && !fold_need_q[e]
                        && !snoop_bank_hold[{head_field_q[e].wordpair, line_q[e][0]}];
      newfill[e] = eligible[e] && ack_need_q[e];
      head_entry[e] = head_q[e];
      head_wordpair[e] = head_field_q[e].wordpair;
      head_region[e] = head_field_q[e].region;
    end
  end

  // a snoop hit pins the way, so the reserved entry unpins it at the end
  assign snoop_unpin = snoop_end_valid && snoop_end_hit && (snoop_end_lte == LTE_W'(RESERVED));
  assign retire = (retire_vec != '0) && !snoop_unpin;
  assign retire_lte = fau_first_lte(retire_vec);
  assign release_start = (release_vec != '0);
  assign release_lte = fau_first_lte(release_vec);
  assign fold_start = (fold_vec != '0) && !fold_busy_q;
  assign fold_lte = fau_first_lte(fold_vec);
  assign readown_load = (readown_vec != '0) && (!readown_valid_q || agent_sched_readown_ready);
  assign readown_lte = fau_first_lte(readown_vec);
  assign compack_load = (compack_vec != '0) && (!compack_valid_q || agent_sched_compack_ready);
  assign compack_lte = fau_first_lte(compack_vec);

  assign unpin_load = snoop_unpin || (retire && pinned_q[retire_lte]);
  assign unpin_loc = snoop_unpin ? lte_loc[RESERVED] : loc_select(
      retire_vec & ~(retire_vec - 1'b1), lte_loc
  );
  assign release_loc = loc_select(release_vec & ~(release_vec - 1'b1), lte_loc);

  // Release and unpin leave from flops to keep the drain decision out of the
  // store's tag pipeline. The entry is closing for that cycle, so appends and
  // snoop claims wait for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpin_valid_q   <= 1'b0;
      release_valid_q <= 1'b0;
    end else begin
      unpin_valid_q   <= unpin_load;
      release_valid_q <= release_start;
    end
  end

  always_ff @(posedge clk) begin
    if (unpin_load) unpin_q <= unpin_loc;
    if (release_start) release_q <= '{lte: release_lte, loc: release_loc};
  end

  assign sched_store_unpin_valid = unpin_valid_q;
  assign sched_store_unpin = unpin_q;
  assign sched_store_release_valid = release_valid_q;
  assign sched_store_release = release_q;
  assign sched_store_fold_valid = fold_start;
  assign sched_store_fold = lte_loc[fold_lte];

  // per-entry control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= '{default: S_FREE};
      pinned_q      <= '0;
      queued_q      <= '0;
      ack_need_q    <= '0;
      ack_req_q     <= '0;
      ack_wait_q    <= '0;
      readown_req_q <= '0;
      fold_need_q   <= '0;
    end else begin
      for (int e = 0; e < NUM_LTE; e++) begin
        if (app_vec[e]) queued_q[e] <= 1'b1;
        else if (pop_vec[e] && last_vec[e]) queued_q[e] <= 1'b0;

        // line state
        if (alloc && (free_lte == LTE_W'(e))) begin
          state_q[e]       <= S_LOOKUP;
          pinned_q[e]      <= 1'b0;
          queued_q[e]      <= 1'b1;
          fold_need_q[e]   <= 1'b0;
          readown_req_q[e] <= 1'b0;
        end else if (snoop_alloc && (e == RESERVED)) begin
          state_q[e]  <= S_LOOKUP;
          pinned_q[e] <= 1'b0;
          queued_q[e] <= 1'b0;
        end else if (res_own && (res_lte == LTE_W'(e))) begin
          if (store_sched_lookup_res.merged) begin
            state_q[e] <= (last_vec[e] && !app_vec[e]) ? S_FREE : S_WAIT_WAY;
          end else if (store_sched_lookup_res.no_way) begin
            state_q[e] <= S_WAIT_WAY;
          end else if (store_sched_lookup_res.hit) begin
            state_q[e]     <= S_READY;
            pinned_q[e]    <= 1'b1;
            fold_need_q[e] <= store_sched_lookup_res.partial;
          end else begin
            state_q[e]       <= S_FILL;
            pinned_q[e]      <= 1'b1;
            readown_req_q[e] <= 1'b1;
          end
        end else if (retry_fire && (retry_lte == LTE_W'(e))) begin
          state_q[e] <= S_LOOKUP;
        end else if (store_sched_filled_valid && (store_sched_filled_lte == LTE_W'(e))) begin
          state_q[e]    <= S_READY;
          ack_need_q[e] <= 1'b1;
        end else if (snoop_stop_valid && (snoop_stop_lte == LTE_W'(e))) begin
          state_q[e]     <= S_SNOOPED;
          fold_need_q[e] <= 1'b0;
        end else if (snoop_end_valid && (snoop_end_lte == LTE_W'(e))
                     && ((e == RESERVED) || snoop_end_hit)) begin
          // A miss leaves an ordinary entry as it was, so a release done or an
          // append to a gone line in the same cycle still takes effect.
          if (e == RESERVED) begin
            state_q[e] <= S_FREE;
          end else begin
            state_q[e]       <= (queued_q[e] || app_vec[e]) ? S_FILL : S_GONE;
            readown_req_q[e] <= queued_q[e] || app_vec[e];
          end
        end else if (store_sched_release_done_valid
                     && (store_sched_release_done_lte == LTE_W'(e))) begin
          state_q[e]       <= (queued_q[e] || app_vec[e]) ? S_FILL : S_GONE;
          readown_req_q[e] <= queued_q[e] || app_vec[e];
        end else if (release_start && (release_lte == LTE_W'(e))) begin
          state_q[e] <= S_RELEASE;
        end else if (retire && (retire_lte == LTE_W'(e))) begin
          state_q[e] <= S_RETIRE;
        end else if (state_q[e] == S_RETIRE) begin
          state_q[e]  <= S_FREE;
          pinned_q[e] <= 1'b0;
        end else if (app_vec[e] && (state_q[e] == S_GONE)) begin
          state_q[e]       <= S_FILL;
          readown_req_q[e] <= 1'b1;
        end

        // compack after the first op of a fill
        if (commit_vec[e] && ack_need_q[e]) begin
          ack_need_q[e] <= 1'b0;
          ack_req_q[e]  <= 1'b1;
        end
        if (compack_load && (compack_lte == LTE_W'(e))) begin
          ack_req_q[e]  <= 1'b0;
          ack_wait_q[e] <= 1'b1;
        end
        if (agent_sched_ack_done_valid && (agent_sched_ack_done_lte == LTE_W'(e))) begin
          ack_wait_q[e] <= 1'b0;
        end

        if (readown_load && (readown_lte == LTE_W'(e))) readown_req_q[e] <= 1'b0;
        if (store_sched_fold_done && fold_busy_q && (fold_lte_q == LTE_W'(e))) begin
          fold_need_q[e] <= 1'b0;
        end
      end
    end
  end

  // per-entry lists and data
  always_ff @(posedge clk) begin
    if (disp_take)
      field_q[ingress_sched_disp.entry] <= '{
          wordpair: ingress_sched_disp.offset[5:4],
          region: ingress_sched_disp.region
      };
    if (append && queued_q[hit_lte]) next_q[tail_q[hit_lte]] <= req.entry;

    for (int e = 0; e < NUM_LTE; e++) begin
      if (alloc && (free_lte == LTE_W'(e))) begin
        line_q[e]       <= req.line;
        mode_q[e]       <= req.mode;
        region_q[e]     <= req.region;
        rid_q[e]        <= req.rid;
        tag_q[e]        <= req.tag;
        head_q[e]       <= req.entry;
        tail_q[e]       <= req.entry;
        head_field_q[e] <= '{wordpair: req.offset[5:4], region: req.region};
      end else if (snoop_alloc && (e == RESERVED)) begin
        line_q[e] <= snoop_line;
      end else begin
        if (res_own && (res_lte == LTE_W'(e)) && !store_sched_lookup_res.no_way
            && !store_sched_lookup_res.merged) begin
          way_q[e] <= store_sched_lookup_res.way;
        end
        if (snoop_stop_valid && (snoop_stop_lte == LTE_W'(e)) && (e == RESERVED)) begin
          way_q[e] <= snoop_stop_way;
        end

        // pop and append in one cycle
        if (pop_vec[e] && !last_vec[e]) begin
          head_q[e]       <= commit_vec[e] ? commit_next : merge_next;
          head_field_q[e] <= commit_vec[e] ? commit_next_field : merge_next_field;
          if ((commit_vec[e] ? commit_next : merge_next) == tail_q[e]) begin
            head_next_q[e] <= req.entry;
          end else begin
            head_next_q[e] <= commit_vec[e] ? commit_after : merge_after;
          end
        end
        if (app_vec[e]) begin
          tail_q[e] <= req.entry;
          if (!queued_q[e] || (pop_vec[e] && last_vec[e])) begin
            head_q[e]       <= req.entry;
            head_field_q[e] <= '{wordpair: req.offset[5:4], region: req.region};
          end else if (!pop_vec[e] && last_vec[e]) begin
            head_next_q[e] <= req.entry;
          end
        end
      end
    end
  end

  // one fold in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_busy_q <= 1'b0;
      fold_lte_q  <= '0;
    end else if (fold_start) begin
      fold_busy_q <= 1'b1;
      fold_lte_q  <= fold_lte;
    end else if (store_sched_fold_done) begin
      fold_busy_q <= 1'b0;
    end
  end

  // lookup port sharing and merges in the tag pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_turn_q   <= 1'b0;
      merge_flight_q <= '0;
    end else begin
      retry_turn_q <= (retry_vec != '0) && !retry_turn_q;
      if (merge_lookup != (res_own && (store_sched_lookup_res.kind == LK_MERGE))) begin
        merge_flight_q <= merge_lookup ? merge_flight_q + 1'b1 : merge_flight_q - 1'b1;
      end
    end
  end

  // readown and compack requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readown_valid_q <= 1'b0;
      compack_valid_q <= 1'b0;
    end else begin
      if (readown_load) readown_valid_q <= 1'b1;
      else if (agent_sched_readown_ready) readown_valid_q <= 1'b0;
      if (compack_load) compack_valid_q <= 1'b1;
      else if (agent_sched_compack_ready) compack_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (readown_load) begin
      readown_q <= '{lte: readown_lte, line: line_q[readown_lte], way: way_q[readown_lte]};
    end
    if (compack_load) compack_q <= '{lte: compack_lte, line: line_q[compack_lte]};
  end

  assign merge_flight              = merge_flight_q;
  assign sched_agent_readown_valid = readown_valid_q;
  assign sched_agent_readown       = readown_q;
  assign sched_agent_compack_valid = compack_valid_q;
  assign sched_agent_compack       = compack_q;

  // regions held by active entries
  always_comb begin
    region_active = '0;
    for (int e = 0; e < NUM_LTE - 1; e++) begin
      if (state_q[e] != S_FREE) region_active[region_q[e]] = 1'b1;
    end
  end

endmodule
