// neighbours of the store as the specification allows them: the scheduler's
// line table, stage I and the ALU stages, the agent's fills and snoops, and the
// synchronization unit
module fau_store_env
  import fau_pkg::*;
#(
    parameter int unsigned LINE_TAGS_W = 4,
    parameter int unsigned LINE_SETS_W = SET_W,
    parameter int unsigned USED_LTE = NUM_LTE - 1
) (
    input logic clk,
    input logic rst_n,

    // free choices
    input logic      [            2:0] pick_lookup,
    input logic      [LINE_TAGS_W-1:0] new_tag,
    input logic      [LINE_SETS_W-1:0] new_set,
    input logic                        new_merge,
    input fau_size_e                   new_size,
    input logic      [            5:0] new_offset,
    input logic      [           63:0] new_addend,
    input logic      [      LTE_W-1:0] lookup_lte,
    input logic      [      LTE_W-1:0] action_lte,
    input logic      [      LTE_W-1:0] fill_lte,
    input logic      [            3:0] pick_action,
    input logic                        pick_more,
    input logic                        issue_read,
    input logic      [            1:0] issue_wordpair,
    input logic      [            1:0] issue_effect,
    input logic                        fill_start,
    input logic      [     BEAT_W-1:0] fill_data,
    input logic                        agent_store_wb_ready,
    input logic                        agent_store_snp_ready,
    input logic                        sync_store_loss_ready,
    input logic                        sync_store_unwatch_valid,
    input fau_loc_t                    sync_store_unwatch,
    input logic      [      ROW_W-1:0] alu_wr_data,

    // state for the checks
    output logic                                             alu_wr_valid,
    output fau_loc_t                                         alu_wr_loc,
    output logic     [           LINE_W-1:0]                 alu_wr_line,
    output logic     [NUM_SETS*NUM_WAYS-1:0][LINE_TAG_W-1:0] loc_tag
);

  localparam int unsigned NUM_LOCS = NUM_SETS * NUM_WAYS;
  localparam int unsigned RESERVED = NUM_LTE - 1;

  // lines are drawn from 2**LINE_TAGS_W tags in each of the first
  // 2**LINE_SETS_W sets, as the store only copies and compares tags
  logic [LINE_W-1:0] new_line;

  assign new_line = LINE_W'({new_tag, SET_W'(new_set)});

  typedef enum logic [2:0] {
    E_FREE    = 3'd0,
    E_LOOKUP  = 3'd1,
    E_WAIT    = 3'd2,
    E_FILL    = 3'd3,
    E_READY   = 3'd4,
    E_RELEASE = 3'd5,
    E_SNOOPED = 3'd6,
    E_CLOSING = 3'd7
  } entry_state_e;

  // lookup port choices
  localparam logic [2:0] LK_NONE = 3'd0;
  localparam logic [2:0] LK_NEW = 3'd1;
  localparam logic [2:0] LK_RETRY = 3'd2;
  localparam logic [2:0] LK_SNP_ENTRY = 3'd3;
  localparam logic [2:0] LK_SNP_LINE = 3'd4;

  // per-entry actions
  localparam logic [3:0] ACT_NONE = 4'd0;
  localparam logic [3:0] ACT_ISSUE = 4'd1;
  localparam logic [3:0] ACT_RETIRE = 4'd2;
  localparam logic [3:0] ACT_RELEASE = 4'd3;
  localparam logic [3:0] ACT_FOLD = 4'd4;
  localparam logic [3:0] ACT_SNOOP_READ = 4'd5;

  typedef struct packed {
    logic             valid;
    logic [LTE_W-1:0] lte;
    fau_loc_t         loc;
    logic [1:0]       wordpair;
    logic             read;
    logic             write;
    logic             park;
  } stage_t;

  // store ports
  logic                                 sched_store_lookup_valid;
  fau_lookup_t                          sched_store_lookup;
  logic                                 store_sched_lookup_res_valid;
  fau_lookup_res_t                      store_sched_lookup_res;
  logic                                 sched_store_unpin_valid;
  fau_loc_t                             sched_store_unpin;
  logic                                 sched_store_snoop_valid;
  fau_lte_loc_t                         sched_store_snoop;
  logic                                 store_sched_snoop_done;
  logic                                 sched_store_release_valid;
  fau_lte_loc_t                         sched_store_release;
  logic                                 store_sched_release_done_valid;
  logic            [         LTE_W-1:0] store_sched_release_done_lte;
  logic                                 sched_store_fold_valid;
  fau_loc_t                             sched_store_fold;
  logic                                 store_sched_fold_done;
  logic                                 store_sched_filled_valid;
  logic            [         LTE_W-1:0] store_sched_filled_lte;
  logic            [     NUM_BANKS-1:0] store_sched_bank_hold;
  fau_alu_occ_t    [ALU_OCC_STAGES-1:0] alu_occ;
  logic                                 alu_store_rd_valid;
  fau_bank_addr_t                       alu_store_rd_addr;
  logic                                 store_alu_rd_gnt;
  logic            [         ROW_W-1:0] store_alu_rd_data;
  logic                                 alu_store_wr_valid;
  fau_bank_wr_t                         alu_store_wr;
  logic                                 alu_store_watch_valid;
  fau_loc_t                             alu_store_watch;
  fau_loc_t                             alu_store_watchq_loc;
  logic                                 store_alu_watched;
  logic                                 agent_store_fill_valid;
  fau_fill_beat_t                       agent_store_fill;
  logic                                 store_agent_fill_ready;
  logic                                 store_agent_wb_valid;
  fau_wb_t                              store_agent_wb;
  logic                                 store_agent_snp_valid;
  fau_line_beat_t                       store_agent_snp;
  logic                                 store_sync_loss_valid;
  fau_loc_t                             store_sync_loss;

  fau_store u_store (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .sched_store_lookup_valid      (sched_store_lookup_valid),
      .sched_store_lookup            (sched_store_lookup),
      .store_sched_lookup_res_valid  (store_sched_lookup_res_valid),
      .store_sched_lookup_res        (store_sched_lookup_res),
      .sched_store_unpin_valid       (sched_store_unpin_valid),
      .sched_store_unpin             (sched_store_unpin),
      .sched_store_snoop_valid       (sched_store_snoop_valid),
      .sched_store_snoop             (sched_store_snoop),
      .store_sched_snoop_done        (store_sched_snoop_done),
      .sched_store_release_valid     (sched_store_release_valid),
      .sched_store_release           (sched_store_release),
      .store_sched_release_done_valid(store_sched_release_done_valid),
      .store_sched_release_done_lte  (store_sched_release_done_lte),
      .sched_store_fold_valid        (sched_store_fold_valid),
      .sched_store_fold              (sched_store_fold),
      .store_sched_fold_done         (store_sched_fold_done),
      .store_sched_filled_valid      (store_sched_filled_valid),
      .store_sched_filled_lte        (store_sched_filled_lte),
      .store_sched_bank_hold         (store_sched_bank_hold),
      .alu_occ                       (alu_occ),
      .alu_store_rd_valid            (alu_store_rd_valid),
      .alu_store_rd_addr             (alu_store_rd_addr),
      .store_alu_rd_gnt              (store_alu_rd_gnt),
      .store_alu_rd_data             (store_alu_rd_data),
      .alu_store_wr_valid            (alu_store_wr_valid),
      .alu_store_wr                  (alu_store_wr),
      .alu_store_watch_valid         (alu_store_watch_valid),
      .alu_store_watch               (alu_store_watch),
      .alu_store_watchq_loc          (alu_store_watchq_loc),
      .store_alu_watched             (store_alu_watched),
      .agent_store_fill_valid        (agent_store_fill_valid),
      .agent_store_fill              (agent_store_fill),
      .store_agent_fill_ready        (store_agent_fill_ready),
      .store_agent_wb_valid          (store_agent_wb_valid),
      .store_agent_wb                (store_agent_wb),
      .agent_store_wb_ready          (agent_store_wb_ready),
      .store_agent_snp_valid         (store_agent_snp_valid),
      .store_agent_snp               (store_agent_snp),
      .agent_store_snp_ready         (agent_store_snp_ready),
      .store_sync_loss_valid         (store_sync_loss_valid),
      .store_sync_loss               (store_sync_loss),
      .sync_store_loss_ready         (sync_store_loss_ready),
      .sync_store_unwatch_valid      (sync_store_unwatch_valid),
      .sync_store_unwatch            (sync_store_unwatch)
  );

  // state of the tag unit and the write-back buffer
  logic     [  NUM_LOCS-1:0]                 loc_valid;
  logic     [  NUM_LOCS-1:0]                 loc_pinned;
  logic     [  NUM_LOCS-1:0]                 loc_evicting;
  logic                                      install_valid;
  fau_loc_t                                  install_loc;
  logic     [LINE_TAG_W-1:0]                 install_tag;
  logic     [           3:0]                 wb_held;
  logic     [           3:0][LINE_TAG_W-1:0] wb_held_tag;
  logic     [           3:0][     SET_W-1:0] wb_held_set;

  assign loc_valid     = u_store.u_tags.valid_q;
  assign loc_pinned    = u_store.u_tags.pinned_q;
  assign loc_evicting  = u_store.u_tags.evicting_q;
  assign install_valid = u_store.install_valid;
  assign install_loc   = u_store.install_loc;
  assign install_tag   = u_store.install_tag;
  for (genvar w = 0; w < 4; w++) begin : g_wb
    assign wb_held[w]     = u_store.u_out.wb_used_q[w] && u_store.u_out.wb_full_q[w];
    assign wb_held_tag[w] = u_store.u_out.wb_hdr_q[w].req.tag;
    assign wb_held_set[w] = u_store.u_out.wb_hdr_q[w].req.loc.set;
  end

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // line table
  entry_state_e [NUM_LTE-1:0]                        state_q;
  logic         [NUM_LTE-1:0][LINE_TAGS_W+SET_W-1:0] short_q;
  logic         [NUM_LTE-1:0][           LINE_W-1:0] line_q;
  logic         [NUM_LTE-1:0][            WAY_W-1:0] way_q;
  logic         [NUM_LTE-1:0]                        claimed_q;
  logic         [NUM_LTE-1:0]                        fold_wait_q;
  logic         [NUM_LTE-1:0]                        fill_sent_q;
  logic         [NUM_LTE-1:0]                        snoop_sent_q;
  fau_loc_t     [NUM_LTE-1:0]                        lte_loc;

  always_comb begin
    for (int e = 0; e < NUM_LTE; e++) line_q[e] = LINE_W'(short_q[e]);
  end

  always_comb begin
    for (int e = 0; e < NUM_LTE; e++) lte_loc[e] = '{set: fau_set_of(line_q[e]), way: way_q[e]};
  end

  // snoop sequencer, one snoop at a time
  logic                         snoop_busy_q;
  logic [            LTE_W-1:0] snoop_lte_q;
  logic [LINE_TAGS_W+SET_W-1:0] snoop_short_q;
  logic [           LINE_W-1:0] snoop_line_q;

  assign snoop_line_q = LINE_W'(snoop_short_q);

  // alu stages I, R, D, X, W
  stage_t               i_q;
  stage_t               r_q;
  stage_t               d_q;
  stage_t               x_q;
  stage_t               w_q;
  logic                 stall;

  // ops of an entry in I to X, and in I to W
  logic   [NUM_LTE-1:0] busy;
  logic   [NUM_LTE-1:0] busy_w;

  always_comb begin
    busy   = '0;
    busy_w = '0;
    if (i_q.valid) busy[i_q.lte] = 1'b1;
    if (r_q.valid) busy[r_q.lte] = 1'b1;
    if (d_q.valid) busy[d_q.lte] = 1'b1;
    if (x_q.valid) busy[x_q.lte] = 1'b1;
    busy_w = busy;
    if (w_q.valid) busy_w[w_q.lte] = 1'b1;
  end

  // a line is taken by an entry or by the snoop
  function automatic logic line_taken(logic [LINE_W-1:0] line);
    logic taken;
    taken = snoop_busy_q && snoop_line_q == line;
    for (int e = 0; e < NUM_LTE; e++) begin
      if (state_q[e] != E_FREE && line_q[e] == line) taken = 1'b1;
    end
    return taken;
  endfunction

  // lookup port
  always_comb begin
    sched_store_lookup_valid = 1'b0;
    sched_store_lookup       = '0;
    if (started_q && rst_n) begin
      case (pick_lookup)
        LK_NEW: begin
          sched_store_lookup_valid  = 1'b1;
          sched_store_lookup.kind   = new_merge ? LK_MERGE : LK_ACTIVATE;
          sched_store_lookup.lte    = lookup_lte;
          sched_store_lookup.line   = new_line;
          sched_store_lookup.size   = new_size;
          sched_store_lookup.offset = new_offset;
          sched_store_lookup.addend = new_addend;
        end
        LK_RETRY: begin
          sched_store_lookup_valid = 1'b1;
          sched_store_lookup.kind  = LK_ACTIVATE;
          sched_store_lookup.lte   = lookup_lte;
          sched_store_lookup.line  = line_q[lookup_lte];
        end
        LK_SNP_ENTRY: begin
          sched_store_lookup_valid = 1'b1;
          sched_store_lookup.kind  = LK_SNOOP;
          sched_store_lookup.lte   = lookup_lte;
          sched_store_lookup.line  = line_q[lookup_lte];
        end
        LK_SNP_LINE: begin
          sched_store_lookup_valid = 1'b1;
          sched_store_lookup.kind  = LK_SNOOP;
          sched_store_lookup.lte   = LTE_W'(RESERVED);
          sched_store_lookup.line  = new_line;
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      assume (pick_lookup <= LK_SNP_LINE);
      case (pick_lookup)
        // a new line gets a free entry, and a merge is a non-returning add
        LK_NEW: begin
          assume (lookup_lte < LTE_W'(USED_LTE) && state_q[lookup_lte] == E_FREE);
          assume (!line_taken(new_line));
          if (new_merge) begin
            assume (new_size == SZ_W || new_size == SZ_D);
            assume (new_offset[1:0] == 2'b00 && (new_size == SZ_W || new_offset[2] == 1'b0));
          end
        end
        LK_RETRY: assume (state_q[lookup_lte] == E_WAIT && !claimed_q[lookup_lte]);
        // a snoop claims the line's entry unless its lookup is in flight or it
        // closes, and the home snoops no line between its fill and CompAck
        LK_SNP_ENTRY: begin
          assume (!snoop_busy_q && lookup_lte != LTE_W'(RESERVED));
          assume (state_q[lookup_lte] == E_READY || state_q[lookup_lte] == E_RELEASE
                  || state_q[lookup_lte] == E_WAIT
                  || (state_q[lookup_lte] == E_FILL && !fill_sent_q[lookup_lte]));
        end
        LK_SNP_LINE: begin
          assume (!snoop_busy_q && state_q[RESERVED] == E_FREE);
          assume (!line_taken(new_line));
        end
        default:  ;
      endcase
    end
  end

  // lookup results, in order three cycles later
  fau_lookup_res_t res;
  logic            res_valid;

  assign res       = store_sched_lookup_res;
  assign res_valid = store_sched_lookup_res_valid;

  // stage I: one op of a ready entry that no fold or snoop stops, never to a held bank
  logic           action_ok;
  logic           do_issue;
  logic           do_retire;
  logic           do_release;
  logic           do_fold;
  logic           do_snoop_read;
  fau_bank_addr_t issue_bank;
  logic           fold_busy_q;
  logic           unpin_valid_q;
  fau_loc_t       unpin_loc_q;
  logic           release_valid_q;
  fau_lte_loc_t   release_q;
  logic           snoop_unpin;
  logic           snoop_end_retire;
  logic           release_unpin;

  assign issue_bank = fau_bank_of(lte_loc[action_lte], issue_wordpair);
  assign action_ok  = started_q && rst_n;

  always_comb begin
    do_issue      = action_ok && pick_action == ACT_ISSUE && !stall;
    do_retire     = action_ok && pick_action == ACT_RETIRE;
    do_release    = action_ok && pick_action == ACT_RELEASE;
    do_fold       = action_ok && pick_action == ACT_FOLD;
    do_snoop_read = action_ok && pick_action == ACT_SNOOP_READ;
    if (action_ok) begin
      assume (pick_action <= ACT_SNOOP_READ);
      if (pick_action == ACT_ISSUE) begin
        assume (state_q[action_lte] == E_READY && !fold_wait_q[action_lte]);
        assume (!store_sched_bank_hold[issue_bank.bank]);
      end
      // retire and release wait for I to X, and never while a snoop holds the line
      if (pick_action == ACT_RETIRE) begin
        assume (state_q[action_lte] == E_READY && !busy[action_lte] && !claimed_q[action_lte]);
        assume (!fold_wait_q[action_lte] && !unpin_valid_q);
      end
      if (pick_action == ACT_RELEASE) begin
        assume (state_q[action_lte] == E_READY && !busy[action_lte] && !claimed_q[action_lte]);
        assume (!fold_wait_q[action_lte] && !release_valid_q);
      end
      if (pick_action == ACT_FOLD) begin
        assume (state_q[action_lte] == E_READY && !claimed_q[action_lte] && !fold_busy_q);
      end
      // the snoop read waits until no op of the line is in I or an alu stage
      if (pick_action == ACT_SNOOP_READ) begin
        assume (state_q[action_lte] == E_SNOOPED && !snoop_sent_q[action_lte] && !busy_w[action_lte]);
      end
    end
  end

  // the decisions leave from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpin_valid_q   <= 1'b0;
      release_valid_q <= 1'b0;
    end else begin
      unpin_valid_q   <= do_retire || snoop_unpin || release_unpin;
      release_valid_q <= do_release;
    end
  end


  always_ff @(posedge clk) begin
    if (do_retire) unpin_loc_q <= lte_loc[action_lte];
    if (snoop_unpin) unpin_loc_q <= lte_loc[snoop_lte_q];
    if (release_unpin) unpin_loc_q <= lte_loc[store_sched_release_done_lte];
    if (do_release) release_q <= '{lte: action_lte, loc: lte_loc[action_lte]};
  end

  assign sched_store_unpin_valid = unpin_valid_q;
  assign sched_store_unpin = unpin_loc_q;
  assign sched_store_release_valid = release_valid_q;
  assign sched_store_release = release_q;
  assign sched_store_fold_valid = do_fold;
  assign sched_store_fold = lte_loc[action_lte];
  assign sched_store_snoop_valid = do_snoop_read;
  assign sched_store_snoop = '{lte: action_lte, loc: lte_loc[action_lte]};

  // the snoop done pulse ends the snoop, and the entry unpins or waits for a new fill
  assign snoop_end_retire = store_sched_snoop_done && (snoop_lte_q == LTE_W'(RESERVED) || !pick_more);
  assign snoop_unpin = snoop_end_retire;

  assign release_unpin = store_sched_release_done_valid && !pick_more;

  // one unpin per cycle
  always_comb begin
    if (action_ok) assume (32'(do_retire) + 32'(snoop_unpin) + 32'(release_unpin) <= 1);
  end

  // alu stages
  assign stall = r_q.valid && r_q.read && !store_alu_rd_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_q <= '0;
      r_q <= '0;
      d_q <= '0;
      x_q <= '0;
      w_q <= '0;
    end else begin
      if (!stall) begin
        i_q <= '0;
        if (do_issue) begin
          i_q.valid    <= 1'b1;
          i_q.lte      <= action_lte;
          i_q.loc      <= lte_loc[action_lte];
          i_q.wordpair <= issue_wordpair;
          i_q.read     <= issue_read;
          i_q.write    <= issue_effect == 2'd1;
          i_q.park     <= issue_effect == 2'd2;
        end
        r_q <= i_q;
        d_q <= r_q;
      end else begin
        d_q <= '0;
      end
      x_q <= d_q;
      w_q <= x_q;
    end
  end

  assign alu_occ[0] = '{valid: r_q.valid, lte: r_q.lte, loc: r_q.loc};
  assign alu_occ[1] = '{valid: d_q.valid, lte: d_q.lte, loc: d_q.loc};
  assign alu_occ[2] = '{valid: x_q.valid, lte: x_q.lte, loc: x_q.loc};
  assign alu_occ[3] = '{valid: w_q.valid, lte: w_q.lte, loc: w_q.loc};

  assign alu_store_rd_valid = r_q.valid && r_q.read;
  assign alu_store_rd_addr = fau_bank_of(r_q.loc, r_q.wordpair);
  assign alu_store_wr_valid = w_q.valid && w_q.write;
  assign alu_store_wr = '{
          addr: fau_bank_of(w_q.loc, w_q.wordpair),
          loc: w_q.loc,
          data: alu_wr_data
      };
  assign alu_store_watch_valid = w_q.valid && w_q.park;
  assign alu_store_watch = w_q.loc;
  assign alu_store_watchq_loc = x_q.loc;

  // fills, one line at a time in beat order, for an entry in FILL whose line
  // the home no longer holds back
  logic             fill_busy_q;
  logic             fill_beat_q;
  logic [LTE_W-1:0] fill_lte_q;
  logic             home_holds;

  always_comb begin
    home_holds = 1'b0;
    for (int i = 0; i < NUM_LOCS; i++) begin
      if (loc_valid[i] && i / NUM_WAYS == int'(fau_set_of(
              line_q[fill_lte]
          )) && loc_tag[i] == fau_tag_of(
              line_q[fill_lte]
          )) begin
        home_holds = 1'b1;
      end
    end
    for (int s = 0; s < 4; s++) begin
      if (wb_held[s] && wb_held_tag[s] == fau_tag_of(
              line_q[fill_lte]
          ) && wb_held_set[s] == fau_set_of(
              line_q[fill_lte]
          )) begin
        home_holds = 1'b1;
      end
    end
  end

  always_comb begin
    if (action_ok && fill_start) begin
      assume (!fill_busy_q && state_q[fill_lte] == E_FILL && !fill_sent_q[fill_lte]);
      assume (!claimed_q[fill_lte]);
      assume (!home_holds);
    end
  end

  assign agent_store_fill_valid = fill_busy_q;
  assign agent_store_fill = '{
          lte: fill_lte_q,
          loc: lte_loc[fill_lte_q],
          line_tag: fau_tag_of(line_q[fill_lte_q]),
          beat: fill_beat_q,
          data: fill_data
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy_q <= 1'b0;
      fill_beat_q <= 1'b0;
      fill_lte_q  <= '0;
    end else begin
      if (action_ok && fill_start) begin
        fill_busy_q <= 1'b1;
        fill_beat_q <= 1'b0;
        fill_lte_q  <= fill_lte;
      end
      if (agent_store_fill_valid && store_agent_fill_ready) begin
        fill_beat_q <= !fill_beat_q;
        if (fill_beat_q) fill_busy_q <= 1'b0;
      end
    end
  end

  // line table updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= '{default: E_FREE};
      claimed_q    <= '0;
      fold_wait_q  <= '0;
      fill_sent_q  <= '0;
      snoop_sent_q <= '0;
      snoop_busy_q <= 1'b0;
      fold_busy_q  <= 1'b0;
    end else begin
      // new lookups
      if (sched_store_lookup_valid && pick_lookup == LK_NEW) state_q[lookup_lte] <= E_LOOKUP;
      if (sched_store_lookup_valid && pick_lookup == LK_RETRY) state_q[lookup_lte] <= E_LOOKUP;
      if (sched_store_lookup_valid && pick_lookup == LK_SNP_ENTRY) begin
        snoop_busy_q          <= 1'b1;
        claimed_q[lookup_lte] <= 1'b1;
      end
      if (sched_store_lookup_valid && pick_lookup == LK_SNP_LINE) begin
        snoop_busy_q        <= 1'b1;
        state_q[RESERVED]   <= E_LOOKUP;
        claimed_q[RESERVED] <= 1'b1;
      end

      // results
      if (res_valid && res.kind != LK_SNOOP) begin
        if (res.merged) state_q[res.lte] <= pick_more ? E_WAIT : E_FREE;
        else if (res.no_way) state_q[res.lte] <= E_WAIT;
        else if (res.hit) begin
          state_q[res.lte]     <= E_READY;
          fold_wait_q[res.lte] <= 1'b0;
        end else begin
          state_q[res.lte]     <= E_FILL;
          fill_sent_q[res.lte] <= 1'b0;
        end
      end
      if (res_valid && res.kind == LK_SNOOP) begin
        if (res.hit) begin
          state_q[res.lte]      <= E_SNOOPED;
          snoop_sent_q[res.lte] <= 1'b0;
        end else begin
          snoop_busy_q       <= 1'b0;
          claimed_q[res.lte] <= 1'b0;
          if (res.lte == LTE_W'(RESERVED)) state_q[res.lte] <= E_FREE;
        end
      end

      // fills
      if (action_ok && fill_start) fill_sent_q[fill_lte] <= 1'b1;
      if (store_sched_filled_valid) state_q[store_sched_filled_lte] <= E_READY;

      // actions
      if (do_retire) state_q[action_lte] <= E_CLOSING;
      if (do_release) state_q[action_lte] <= E_RELEASE;
      if (do_fold) begin
        fold_busy_q             <= 1'b1;
        fold_wait_q[action_lte] <= 1'b1;
      end
      if (store_sched_fold_done) begin
        fold_busy_q <= 1'b0;
        fold_wait_q <= '0;
      end
      if (do_snoop_read) snoop_sent_q[action_lte] <= 1'b1;
      for (int e = 0; e < NUM_LTE; e++) begin
        if (state_q[e] == E_CLOSING) state_q[e] <= E_FREE;
      end

      // ends of snoops and releases
      if (store_sched_snoop_done) begin
        snoop_busy_q             <= 1'b0;
        claimed_q[snoop_lte_q]   <= 1'b0;
        state_q[snoop_lte_q]     <= snoop_end_retire ? E_CLOSING : E_FILL;
        fill_sent_q[snoop_lte_q] <= 1'b0;
      end
      if (store_sched_release_done_valid) begin
        state_q[store_sched_release_done_lte]     <= pick_more ? E_FILL : E_CLOSING;
        fill_sent_q[store_sched_release_done_lte] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_lte_q   <= '0;
      snoop_short_q <= '0;
    end else if (sched_store_lookup_valid && sched_store_lookup.kind == LK_SNOOP) begin
      snoop_lte_q   <= sched_store_lookup.lte;
      snoop_short_q <= (LINE_TAGS_W + SET_W)'(sched_store_lookup.line);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_q <= '0;
    end else begin
      if (sched_store_lookup_valid && sched_store_lookup.kind != LK_SNOOP) begin
        short_q[sched_store_lookup.lte] <= (LINE_TAGS_W + SET_W)'(sched_store_lookup.line);
      end
      if (sched_store_lookup_valid && pick_lookup == LK_SNP_LINE)
        short_q[RESERVED] <= {new_tag, SET_W'(new_set)};
      if (res_valid && !res.no_way && !res.merged && (res.kind != LK_SNOOP || res.hit)) begin
        way_q[res.lte] <= res.way;
      end
    end
  end

  // tags of the installed lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loc_tag <= '0;
    else if (install_valid) loc_tag[{install_loc.set, install_loc.way}] <= install_tag;
  end

  // check points
  assign alu_wr_valid = alu_store_wr_valid;
  assign alu_wr_loc   = alu_store_wr.loc;
  assign alu_wr_line  = line_q[w_q.lte];

endmodule
