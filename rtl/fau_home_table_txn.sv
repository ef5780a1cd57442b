module fau_home_table_txn
  import fau_home_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [HOME_AGENTS-1:0] agent_ready,
    input logic [HOME_AGENTS-1:0] sweep_mask,
    input logic [HOME_LINE_W-1:0] line,
    input logic                   queue_more,

    // transaction start
    input logic                            start_req,
    input home_rb_t                        start_req_info,
    input logic                            start_wb,
    // the line of a write-back is the entry's own line
    // verilator lint_off UNUSEDSIGNAL
    input home_wb_hdr_t                    start_wb_hdr,
    // verilator lint_on UNUSEDSIGNAL
    input logic                            start_evict,
    input home_sf_entry_t                  start_evict_entry,
    input logic           [HOME_LTE_W-1:0] start_evict_owner,
    input logic           [HOME_WAY_W-1:0] start_evict_way,

    // snoop filter
    output logic            lookup_want,
    output home_sf_lookup_t lookup,
    input  logic            lookup_gnt,
    input  logic            result_valid,
    // the entry index is decoded into the valid
    // verilator lint_off UNUSEDSIGNAL
    input  home_sf_result_t result,
    // verilator lint_on UNUSEDSIGNAL
    output logic            update_want,
    output home_sf_update_t update,
    output logic            update_evict,
    input  logic            update_gnt,
    input  logic            update_taken,

    // victim search and eviction
    output logic                             victim_want,
    output logic           [HOME_LINE_W-1:0] victim_line,
    output home_sf_entry_t                   victim_entry,
    output logic           [ HOME_WAY_W-1:0] victim_way,
    input  logic                             victim_gnt,
    input  logic                             victim_busy,
    input  logic                             victim_started,
    input  logic                             victim_retry,
    input  logic                             way_free,

    // snoop engine
    output logic             snoop_want,
    output home_snoop_job_t  snoop_job,
    input  logic             snoop_gnt,
    input  logic             snoop_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  home_snoop_done_t snoop_done,
    // verilator lint_on UNUSEDSIGNAL

    // memory interface
    output logic                   read_want,
    input  logic                   read_gnt,
    input  logic                   read_done,
    output logic                   write_want,
    output logic [HOME_WBUF_W-1:0] write_slot,
    input  logic                   write_gnt,
    input  logic                   write_taken,

    // data path
    output logic                             fill_want,
    output home_fill_cmd_t                   fill,
    input  logic                             fill_gnt,
    input  logic                             fill_done_valid,
    input  logic                             fill_dropped,
    output logic                             copy_want,
    input  logic                             copy_gnt,
    input  logic                             copy_done_valid,
    input  logic           [HOME_WBUF_W-1:0] copy_slot,
    output logic                             release_want,
    output logic           [HOME_WBUF_W-1:0] release_slot,
    input  logic                             release_gnt,

    // write-back header and CompAck judged against this transaction
    input  logic                            wb_match,
    // verilator lint_off UNUSEDSIGNAL
    input  home_wb_hdr_t                    wb_hdr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            wb_stage_valid,
    input  logic         [ HOME_AGENTS-1:0] wb_agents,
    input  logic                            wb_take,
    output logic                            wb_join,
    output logic                            wb_keep,
    output logic                            wb_hold,
    output logic                            own_wait,
    input  logic                            ack_match,
    input  logic         [HOME_AGENT_W-1:0] ack_agent,
    output logic                            ack_hit,

    // errors
    output logic      err_want,
    output home_err_t err,
    input  logic      err_gnt,

    // end of transaction
    output logic done_want,
    input  logic finish_gnt,

    output logic                   busy,
    output logic                   is_req,
    output logic                   outstanding,
    output logic [HOME_AGENTS-1:0] sweep_hold
);

  typedef enum logic [3:0] {
    T_IDLE,
    T_LOOKUP,
    T_RESULT,
    T_WAY,
    T_VICTIM,
    T_VSEARCH,
    T_RELEASE,
    T_RELEASED,
    T_RUN,
    T_DRAIN,
    T_UPDATE,
    T_UPDATED,
    T_DONE
  } txn_state_e;

  typedef enum logic [1:0] {
    K_REQ,
    K_WB,
    K_EVICT
  } txn_kind_e;

  function automatic logic [HOME_AGENT_W-1:0] first_agent(logic [HOME_AGENTS-1:0] vector);
    logic [HOME_AGENT_W-1:0] index;
    index = '0;
    for (int i = HOME_AGENTS - 1; i >= 0; i--) begin
      if (vector[i]) index = HOME_AGENT_W'(i);
    end
    return index;
  endfunction

  function automatic logic [HOME_AGENTS-1:0] agent_bit(logic [HOME_AGENT_W-1:0] agent);
    return HOME_AGENTS'(1) << agent;
  endfunction

  txn_state_e                        state_q;
  txn_kind_e                         kind_q;
  home_rb_t                          info_q;
  home_sf_entry_t                    rec_q;
  logic           [HOME_AGENT_W-1:0] owner_q;
  logic           [  HOME_WAY_W-1:0] way_q;
  logic                              have_result_q;
  logic           [  HOME_LTE_W-1:0] evict_owner_q;
  home_sf_entry_t                    victim_entry_q;
  logic           [ HOME_LINE_W-1:0] victim_line_q;
  logic                              req_reset_q;
  logic                              claim_held_q;
  logic                              skip_q;

  // collection
  logic                              snoop_need_q;
  logic                              snoop_wait_q;
  logic                              snoop_hit_q;
  logic                              snoop_kept_q;
  logic                              fb_data_q;
  logic                              read_need_q;
  logic                              read_wait_q;
  logic                              wb_expect_q;
  logic                              wb_cancel_q;
  logic                              wb_got_q;
  logic           [ HOME_WBUF_W-1:0] wb_slot_q;
  logic                              wb_dirty_q;
  logic                              own_got_q;
  logic           [ HOME_WBUF_W-1:0] own_slot_q;
  logic                              own_dirty_q;
  logic                              own_applied_q;
  logic                              own_apply;
  logic                              fill_issued_q;
  logic                              fill_done_q;
  logic                              fill_dropped_q;
  logic                              ack_got_q;
  logic                              way_wait_q;

  // data disposal
  logic                              copy_need_q;
  logic                              copy_wait_q;
  logic                              copy_write_q;
  logic           [ HOME_WBUF_W-1:0] copy_slot_q;
  logic                              slot_write_q;
  logic                              slot_release_q;
  logic                              own_write_q;
  logic                              own_release_q;
  logic                              write_busy_q;
  logic                              err_need_q;
  logic                              update_need_q;
  logic                              wb_clear_q;

  logic                              req_live;
  logic                              req_gone;
  logic                              data_ready_fill;
  logic                              read_now;
  logic                              owned;
  logic                              owner_other;
  logic                              owner_self;
  logic                              owner_live;
  logic                              op_own;
  logic           [ HOME_AGENTS-1:0] req_bit;
  logic           [ HOME_AGENTS-1:0] targets;
  logic                              judge;
  logic                              data_ready;
  logic                              collected;
  logic                              drained;
  logic                              wb_cancel;
  logic                              owner_gone;
  logic                              owner_dead;
  logic                              owner_reset_q;
  logic           [ HOME_AGENTS-1:0] gone_mask;
  logic                              owner_pending;
  logic                              req_pending;
  logic                              owner_lost;
  logic                              wb_keep_run;
  logic                              wb_keep_drain;
  logic                              wb_other;

  // decision inputs
  logic                              decide;
  home_sf_entry_t                    decide_entry;
  logic                              decide_owned;
  logic           [HOME_AGENT_W-1:0] decide_owner;
  logic           [ HOME_AGENTS-1:0] decide_targets;

  // result handling
  logic                              wb_owner_ok;
  logic                              victim_valid;
  logic                              write_copy;
  logic                              write_slot_sel;
  logic                              write_own;

  // final entry
  home_sf_entry_t                    new_entry;
  home_sf_entry_t                    base_entry;
  logic           [ HOME_AGENTS-1:0] remove_mask;

  // requester and line holders
  assign op_own      = (info_q.op == HOME_OP_READ_OWN);
  assign req_bit     = agent_bit(info_q.agent);
  assign req_live    = agent_ready[info_q.agent] && !sweep_mask[info_q.agent] && !info_q.gone;
  assign req_gone    = req_reset_q || !req_live;
  assign owned       = (rec_q.state == HOME_SF_OWNED);
  assign owner_self  = owned && (kind_q == K_REQ) && (owner_q == info_q.agent);
  assign owner_other = owned && !owner_self;
  assign owner_live  = agent_ready[owner_q] && !sweep_mask[owner_q];

  always_comb begin
    targets = '0;
    if (owned) begin
      if (!owner_self) targets = agent_bit(owner_q);
    end else if (rec_q.state == HOME_SF_SHARED) begin
      if (kind_q == K_EVICT) targets = rec_q.holders;
      else if (op_own) targets = rec_q.holders & ~req_bit;
    end
  end

  // decision on a lookup result or a granted way
  assign victim_valid = (result.entry.state != HOME_SF_INVALID) && (result.entry.holders != '0);
  assign decide = (result_valid && (state_q == T_RESULT || state_q == T_WAY) && kind_q == K_REQ &&
                   (result.kind == HOME_WAY_HIT || result.kind == HOME_WAY_FREE ||
                    (result.kind == HOME_WAY_VICTIM && !victim_valid))) ||
      (state_q == T_VSEARCH && victim_started);

  always_comb begin
    decide_entry = '0;
    if (result_valid && result.kind == HOME_WAY_HIT && state_q != T_VSEARCH)
      decide_entry = result.entry;
    decide_owned   = (decide_entry.state == HOME_SF_OWNED);
    decide_owner   = first_agent(decide_entry.holders);
    decide_targets = '0;
    if (decide_owned) begin
      if (decide_owner != info_q.agent) decide_targets = agent_bit(decide_owner);
    end else if (decide_entry.state == HOME_SF_SHARED && op_own) begin
      decide_targets = decide_entry.holders & ~req_bit;
    end
  end

  // write-back pool check
  assign wb_owner_ok = (result.kind == HOME_WAY_HIT) && (result.entry.state == HOME_SF_OWNED) &&
      (first_agent(
      result.entry.holders
  ) == info_q.agent);

  // collection state
  // a reset agent's write-back header that is still on its way from the port was taken whole
  // before the reset, so the owner's data counts as lost only once no header of it is left
  assign owner_pending = wb_agents[owner_q] || (wb_stage_valid && (wb_hdr.agent == owner_q));
  assign req_pending = wb_agents[info_q.agent] ||
      (wb_stage_valid && (wb_hdr.agent == info_q.agent));
  assign owner_dead = owner_reset_q || !owner_live;
  assign owner_lost = owner_dead && !owner_pending;
  assign wb_cancel = wb_expect_q && !wb_got_q && owner_lost;
  assign owner_gone = (state_q == T_RUN) && owner_other && snoop_need_q && !snoop_gnt && owner_lost;
  assign gone_mask = sweep_mask | ~agent_ready;
  assign data_ready = !snoop_need_q && !snoop_wait_q && !read_need_q && !read_wait_q &&
      !(wb_expect_q && !wb_got_q);
  // the fill may be picked in the cycle of the read done, because the data path writes the
  // last beat to the fill buffer in that cycle and reads beat 0 first
  assign data_ready_fill = !snoop_need_q && !snoop_wait_q && !read_need_q &&
      (!read_wait_q || read_done) && !(wb_expect_q && !wb_got_q);
  // a write-back being judged against this entry in this cycle holds the end back
  always_comb begin
    collected = (state_q == T_RUN) && data_ready && !wb_match;
    if (kind_q == K_REQ) begin
      collected = collected && !way_wait_q && !(req_gone && req_pending) &&
          (fill_done_q || (!fill_issued_q && req_gone)) &&
          (ack_got_q || req_gone || fill_dropped_q);
    end
  end
  // a write-back kept for the CompAck of a reset requester is dropped only if the CompAck never came
  assign own_apply = !req_gone || ack_got_q || ack_hit;
  assign drained = !copy_need_q && !copy_wait_q && !copy_write_q && !slot_write_q &&
      !slot_release_q && !own_write_q && !own_release_q && !write_busy_q && !err_need_q;

  // a write-back is judged only against a recorded entry that is still open
  assign judge = have_result_q && (state_q inside {T_RESULT, T_WAY, T_VICTIM, T_VSEARCH, T_RELEASE,
                                                   T_RELEASED, T_RUN});
  assign wb_join = wb_match && judge && owned && (owner_q == wb_hdr.agent) && !wb_got_q &&
      !wb_cancel_q;
  assign wb_keep_run = wb_match && judge && !wb_join && (kind_q == K_REQ) && (state_q == T_RUN) &&
      op_own && fill_issued_q && !own_got_q && (wb_hdr.agent == info_q.agent);

  // A requester reset after its CompAck can still have a whole write-back of the line on its
  // way. The entry waits for it in the drain and writes it to memory, because the final update
  // drops the requester and a header judged later would find no owner. A header of another
  // agent held here ends the wait, since the awaited one may be queued behind it.
  assign wb_other = wb_match && (wb_hdr.agent != info_q.agent);
  assign own_wait = (kind_q == K_REQ) && op_own && ack_got_q && !own_got_q && req_gone &&
      req_pending && !wb_other && (state_q == T_DRAIN || state_q == T_UPDATE);
  assign wb_keep_drain = wb_match && (kind_q == K_REQ) && op_own && ack_got_q && !own_got_q &&
      req_gone && (wb_hdr.agent == info_q.agent) && (state_q == T_DRAIN || state_q == T_UPDATE);
  assign wb_keep = wb_keep_run || wb_keep_drain;
  assign wb_hold = wb_match && !judge && !wb_keep_drain;

  assign ack_hit = ack_match && (kind_q == K_REQ) && (state_q == T_RUN) && fill_issued_q &&
      !ack_got_q && (ack_agent == info_q.agent);

  // commands
  assign lookup_want = (state_q == T_LOOKUP);
  assign lookup.lte = HOME_LTE_W'(INDEX);
  assign lookup.line = line;
  assign lookup.alloc = (kind_q == K_REQ);

  assign victim_want = (state_q == T_VICTIM);
  assign victim_line = victim_line_q;
  assign victim_entry = victim_entry_q;
  assign victim_way = way_q;

  assign snoop_want = snoop_need_q && (state_q == T_RUN);
  assign snoop_job.lte = HOME_LTE_W'(INDEX);
  assign snoop_job.line = line;
  assign snoop_job.kind = (kind_q == K_REQ && owned && !op_own) ? HOME_SNP_SHARE : HOME_SNP_INVALIDATE;
  assign snoop_job.targets = targets;

  // a read decided on the lookup result bids in the same cycle
  assign read_now = decide && !decide_owned && req_live;
  assign read_want = (read_need_q && (state_q == T_RUN)) || read_now;

  assign fill_want = (kind_q == K_REQ) && (state_q == T_RUN) && !fill_issued_q && !req_gone &&
      data_ready_fill;
  assign fill.lte = HOME_LTE_W'(INDEX);
  assign fill.agent = info_q.agent;
  assign fill.trk = info_q.trk;
  assign fill.grant = op_own ? HOME_GRANT_OWNED : HOME_GRANT_SHARED;
  assign fill.from_wbuf = wb_got_q;
  assign fill.slot = wb_slot_q;

  // the own write-back goes last because it carries the newest data
  assign copy_want = (state_q == T_DRAIN) && copy_need_q;
  assign write_slot_sel = slot_write_q;
  assign write_copy = !slot_write_q && copy_write_q;
  assign write_own = !slot_write_q && !copy_write_q && !copy_need_q && !copy_wait_q && own_write_q;
  assign write_want = (state_q == T_DRAIN) && !write_busy_q &&
      (write_slot_sel || write_copy || write_own);
  assign write_slot = write_slot_sel ? wb_slot_q : (write_copy ? copy_slot_q : own_slot_q);
  assign release_want = (state_q == T_DRAIN) && (slot_release_q || own_release_q);
  assign release_slot = slot_release_q ? wb_slot_q : own_slot_q;

  assign err_want = (state_q == T_DRAIN) && err_need_q;
  assign err.code = HOME_ERR_WB_OWNER;
  assign err.agent = info_q.agent;
  assign err.aux = '0;
  assign err.line = line;

  // final entry of a request
  always_comb begin
    base_entry.state   = op_own ? HOME_SF_OWNED : HOME_SF_SHARED;
    base_entry.holders = req_bit;
    if (!op_own) begin
      if (rec_q.state == HOME_SF_SHARED) base_entry.holders = rec_q.holders | req_bit;
      else if (owner_other && snoop_hit_q && snoop_kept_q)
        base_entry.holders = req_bit | agent_bit(owner_q);
    end
    remove_mask = sweep_mask | ~agent_ready;
    if (req_gone || own_applied_q) remove_mask = remove_mask | req_bit;
    new_entry.holders = base_entry.holders & ~remove_mask;
    new_entry.state   = (new_entry.holders == '0) ? HOME_SF_INVALID : base_entry.state;
  end

  always_comb begin
    update = '0;
    update.lte = HOME_LTE_W'(INDEX);
    update.line = line;
    update.way = way_q;
    update_evict = 1'b0;
    if (state_q == T_RELEASE) begin
      update.release_claim = 1'b1;
    end else if (kind_q == K_REQ) begin
      update.write = 1'b1;
      update.entry = new_entry;
      update.release_claim = (new_entry.state == HOME_SF_INVALID) || !queue_more;
    end else if (kind_q == K_WB) begin
      update.write = wb_clear_q;
      update.release_claim = 1'b1;
    end else begin
      update.lte   = evict_owner_q;
      update.write = 1'b1;
      update_evict = 1'b1;
    end
  end
  assign update_want = (state_q == T_UPDATE && !own_wait) || (state_q == T_RELEASE);

  assign done_want = (state_q == T_DONE);
  assign busy = (state_q != T_IDLE);
  assign is_req = busy && (kind_q == K_REQ);
  assign outstanding = snoop_wait_q || read_wait_q || (wb_expect_q && !wb_got_q) ||
      (fill_issued_q && !fill_done_q) || write_busy_q || copy_wait_q;

  always_comb begin
    sweep_hold = '0;
    if (kind_q == K_WB && (state_q == T_LOOKUP || state_q == T_RESULT)) begin
      sweep_hold = agent_bit(info_q.agent);
    end
  end

  // transaction state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= T_IDLE;
      kind_q  <= K_REQ;
    end else begin
      unique case (state_q)
        T_IDLE: begin
          if (start_req) begin
            kind_q <= K_REQ;
            if (agent_ready[start_req_info.agent] && !sweep_mask[start_req_info.agent] &&
                !start_req_info.gone) begin
              // the table may have sent the lookup directly at the start
              state_q <= lookup_gnt ? T_RESULT : T_LOOKUP;
            end else begin
              state_q <= claim_held_q ? T_RELEASE : T_DONE;
            end
          end else if (start_wb) begin
            kind_q  <= K_WB;
            state_q <= lookup_gnt ? T_RESULT : T_LOOKUP;
          end else if (start_evict) begin
            kind_q  <= K_EVICT;
            state_q <= T_RUN;
          end
        end
        T_LOOKUP: if (lookup_gnt) state_q <= T_RESULT;
        T_RESULT, T_WAY: begin
          if (result_valid) begin
            if (kind_q == K_WB) state_q <= T_DRAIN;
            else if (decide) state_q <= T_RUN;
            else if (result.kind == HOME_WAY_VICTIM) state_q <= T_VICTIM;
            else state_q <= T_WAY;
          end
        end
        T_VICTIM: if (victim_gnt) state_q <= T_VSEARCH;
        T_VSEARCH: begin
          if (victim_busy) state_q <= T_RELEASE;
          else if (victim_started) state_q <= T_RUN;
          else if (victim_retry) state_q <= T_VICTIM;
        end
        T_RELEASE: if (update_gnt) state_q <= T_RELEASED;
        T_RELEASED: if (update_taken) state_q <= skip_q ? T_DONE : T_LOOKUP;
        T_RUN: if (collected) state_q <= T_DRAIN;
        T_DRAIN: if (drained && !own_wait) state_q <= update_need_q ? T_UPDATE : T_DONE;
        T_UPDATE: begin
          if (own_wait) state_q <= T_DRAIN;
          else if (update_gnt) state_q <= T_UPDATED;
        end
        T_UPDATED: if (update_taken) state_q <= T_DONE;
        T_DONE: if (finish_gnt) state_q <= T_IDLE;
        default: state_q <= T_IDLE;
      endcase
    end
  end

  // transaction record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q         <= '0;
      rec_q          <= '0;
      owner_q        <= '0;
      way_q          <= '0;
      have_result_q  <= 1'b0;
      evict_owner_q  <= '0;
      victim_entry_q <= '0;
      victim_line_q  <= '0;
      req_reset_q    <= 1'b0;
      owner_reset_q  <= 1'b0;
      claim_held_q   <= 1'b0;
      skip_q         <= 1'b0;
    end else begin
      if (state_q == T_IDLE && start_req) info_q <= start_req_info;
      if (state_q == T_IDLE && start_wb) begin
        info_q.agent <= start_wb_hdr.agent;
        info_q.trk   <= '0;
        info_q.op    <= HOME_OP_READ_SHARED;
      end
      // agents reset since the lookup hold nothing, and the sweep skips a claimed way
      if (have_result_q && state_q != T_IDLE) rec_q.holders <= rec_q.holders & ~gone_mask;
      // a reset owner stays recorded, because its write-back may still be on its way
      if ((state_q == T_VICTIM || state_q == T_VSEARCH) &&
          (victim_entry_q.state != HOME_SF_OWNED)) begin
        victim_entry_q.holders <= victim_entry_q.holders & ~gone_mask;
      end

      if (state_q == T_IDLE && start_evict) begin
        rec_q.holders <= start_evict_entry.holders & ~gone_mask;
        rec_q.state <= ((start_evict_entry.state != HOME_SF_OWNED) &&
                        ((start_evict_entry.holders & ~gone_mask) == '0)) ? HOME_SF_INVALID :
            start_evict_entry.state;
        owner_q <= first_agent(start_evict_entry.holders);
        way_q <= start_evict_way;
        evict_owner_q <= start_evict_owner;
        have_result_q <= 1'b1;
      end
      if (state_q == T_IDLE && (start_req || start_wb)) begin
        rec_q         <= '0;
        have_result_q <= 1'b0;
      end

      if (result_valid && (state_q == T_RESULT || state_q == T_WAY)) begin
        have_result_q <= 1'b1;
        way_q         <= result.way;
        rec_q         <= (result.kind == HOME_WAY_HIT) ? result.entry : '0;
        owner_q       <= first_agent(result.entry.holders);
        if (result.kind == HOME_WAY_VICTIM) begin
          victim_entry_q <= result.entry;
          victim_line_q  <= result.victim_line;
        end
      end
      if (decide) begin
        rec_q   <= decide_entry;
        owner_q <= decide_owner;
      end

      if (state_q == T_DONE && finish_gnt) have_result_q <= 1'b0;

      // a claim kept for the next request of the queue must be given back if that request is skipped
      if (result_valid && (state_q == T_RESULT || state_q == T_WAY) && result.kind != HOME_WAY_NONE) begin
        claim_held_q <= 1'b1;
      end
      if (update_gnt && update.release_claim) claim_held_q <= 1'b0;
      if (state_q == T_IDLE && start_req) begin
        skip_q <= !(agent_ready[start_req_info.agent] && !sweep_mask[start_req_info.agent] &&
                !start_req_info.gone);
      end

      // an owner seen in reset after the lookup answers misses that its write-back never follows
      if (state_q == T_IDLE) owner_reset_q <= 1'b0;
      else if (have_result_q && owned && !owner_live) owner_reset_q <= 1'b1;

      if (state_q == T_IDLE) req_reset_q <= 1'b0;
      else if (kind_q == K_REQ && !req_live) req_reset_q <= 1'b1;
    end
  end

  // responses, write-backs and CompAck
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_need_q   <= 1'b0;
      snoop_wait_q   <= 1'b0;
      snoop_hit_q    <= 1'b0;
      snoop_kept_q   <= 1'b0;
      fb_data_q      <= 1'b0;
      read_need_q    <= 1'b0;
      read_wait_q    <= 1'b0;
      wb_expect_q    <= 1'b0;
      wb_cancel_q    <= 1'b0;
      wb_got_q       <= 1'b0;
      wb_slot_q      <= '0;
      wb_dirty_q     <= 1'b0;
      own_got_q      <= 1'b0;
      own_slot_q     <= '0;
      own_dirty_q    <= 1'b0;
      fill_issued_q  <= 1'b0;
      fill_done_q    <= 1'b0;
      fill_dropped_q <= 1'b0;
      ack_got_q      <= 1'b0;
      way_wait_q     <= 1'b0;
    end else begin
      if (state_q == T_IDLE && (start_req || start_wb || start_evict)) begin
        snoop_need_q   <= 1'b0;
        snoop_wait_q   <= 1'b0;
        snoop_hit_q    <= 1'b0;
        snoop_kept_q   <= 1'b0;
        fb_data_q      <= 1'b0;
        read_need_q    <= 1'b0;
        read_wait_q    <= 1'b0;
        wb_expect_q    <= 1'b0;
        wb_cancel_q    <= 1'b0;
        wb_got_q       <= start_wb;
        wb_slot_q      <= start_wb_hdr.slot;
        wb_dirty_q     <= start_wb_hdr.dirty;
        own_got_q      <= 1'b0;
        fill_issued_q  <= 1'b0;
        fill_done_q    <= 1'b0;
        fill_dropped_q <= 1'b0;
        ack_got_q      <= 1'b0;
        way_wait_q     <= 1'b0;
        if (start_evict) begin
          snoop_need_q <= (start_evict_entry.state == HOME_SF_OWNED) ||
              ((start_evict_entry.state == HOME_SF_SHARED) &&
               ((start_evict_entry.holders & ~gone_mask) != '0));
        end
      end

      // grant table
      if (decide) begin
        snoop_need_q <= (decide_targets != '0);
        read_need_q  <= !decide_owned && req_live;
        wb_expect_q  <= decide_owned && (decide_owner == info_q.agent);
      end
      if (state_q == T_VSEARCH && victim_started) way_wait_q <= 1'b1;
      if (way_free) way_wait_q <= 1'b0;

      // snoop
      if (snoop_gnt) begin
        snoop_need_q <= 1'b0;
        snoop_wait_q <= 1'b1;
      end
      if (snoop_done_valid) begin
        snoop_wait_q <= 1'b0;
        snoop_hit_q  <= snoop_done.hit && !snoop_done.lost;
        snoop_kept_q <= snoop_done.kept;
        // a miss of a reset owner waits for the write-back like any other miss, and the
        // cancel below turns it into a memory read once no header of the owner is left
        if (owner_other) begin
          if (snoop_done.hit && !snoop_done.lost) fb_data_q <= 1'b1;
          else wb_expect_q <= 1'b1;
        end
      end

      // an owner reset before it was snooped has lost the data, so memory is read instead
      if (owner_gone) begin
        snoop_need_q <= 1'b0;
        if (!wb_got_q) read_need_q <= (kind_q == K_REQ) && req_live;
      end

      // memory read, dropped once the requester is gone
      if (read_gnt) begin
        read_need_q <= 1'b0;
        read_wait_q <= 1'b1;
      end else if (read_need_q && !req_live) begin
        read_need_q <= 1'b0;
      end
      if (read_done) read_wait_q <= 1'b0;

      // an owner reset before its write-back leaves only memory
      if (wb_cancel) begin
        wb_expect_q <= 1'b0;
        wb_cancel_q <= 1'b1;
        read_need_q <= (kind_q == K_REQ) && req_live;
      end
      if (wb_take && wb_join) begin
        wb_got_q   <= 1'b1;
        wb_slot_q  <= wb_hdr.slot;
        wb_dirty_q <= wb_hdr.dirty;
      end
      if (wb_take && wb_keep) begin
        own_got_q   <= 1'b1;
        own_slot_q  <= wb_hdr.slot;
        own_dirty_q <= wb_hdr.dirty;
      end

      // fill and CompAck
      if (fill_gnt) fill_issued_q <= 1'b1;
      if (fill_done_valid) begin
        fill_done_q    <= 1'b1;
        fill_dropped_q <= fill_dropped;
      end
      if (ack_hit) ack_got_q <= 1'b1;
    end
  end

  // data disposal once everything is in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_need_q    <= 1'b0;
      copy_wait_q    <= 1'b0;
      copy_write_q   <= 1'b0;
      copy_slot_q    <= '0;
      slot_write_q   <= 1'b0;
      slot_release_q <= 1'b0;
      own_write_q    <= 1'b0;
      own_release_q  <= 1'b0;
      own_applied_q  <= 1'b0;
      write_busy_q   <= 1'b0;
      err_need_q     <= 1'b0;
      update_need_q  <= 1'b0;
      wb_clear_q     <= 1'b0;
    end else begin
      if (state_q == T_IDLE) begin
        own_applied_q <= 1'b0;
        wb_clear_q    <= 1'b0;
      end

      // write-back pool entry
      if (kind_q == K_WB && result_valid && state_q == T_RESULT) begin
        wb_clear_q     <= wb_owner_ok;
        update_need_q  <= (result.kind == HOME_WAY_HIT);
        err_need_q     <= !wb_owner_ok && req_live;
        slot_write_q   <= wb_owner_ok && wb_dirty_q;
        slot_release_q <= !(wb_owner_ok && wb_dirty_q);
      end

      // an owner's data goes to memory even when ownership passes, because the next owner
      // reports dirty against what it was given and would drop it with a clean write-back
      if (collected) begin
        update_need_q  <= 1'b1;
        copy_need_q    <= fb_data_q && owner_other;
        slot_write_q   <= wb_got_q && wb_dirty_q;
        slot_release_q <= wb_got_q && !wb_dirty_q;
        own_write_q    <= own_got_q && own_dirty_q && own_apply;
        own_release_q  <= own_got_q && !(own_dirty_q && own_apply);
        own_applied_q  <= own_got_q;
      end

      // kept in the drain after the CompAck, so it always applies
      if (wb_take && wb_keep_drain) begin
        own_write_q   <= wb_hdr.dirty;
        own_release_q <= !wb_hdr.dirty;
        own_applied_q <= 1'b1;
      end

      if (copy_gnt) begin
        copy_need_q <= 1'b0;
        copy_wait_q <= 1'b1;
      end
      if (copy_done_valid) begin
        copy_wait_q  <= 1'b0;
        copy_write_q <= 1'b1;
        copy_slot_q  <= copy_slot;
      end

      if (write_gnt) begin
        write_busy_q <= 1'b1;
        if (write_slot_sel) slot_write_q <= 1'b0;
        else if (write_copy) copy_write_q <= 1'b0;
        else own_write_q <= 1'b0;
      end
      if (write_taken) write_busy_q <= 1'b0;

      if (release_gnt) begin
        if (slot_release_q) slot_release_q <= 1'b0;
        else own_release_q <= 1'b0;
      end
      if (err_gnt) err_need_q <= 1'b0;
    end
  end

endmodule
