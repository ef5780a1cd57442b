module fau_home_snoop
  import fau_home_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic home_ready,

    // jobs from the line table
    input  logic             table_snoop_job_valid,
    input  home_snoop_job_t  table_snoop_job,
    output logic             snoop_table_job_ready,
    output logic             snoop_table_done_valid,
    output home_snoop_done_t snoop_table_done,

    // snoop channel
    output logic                        home_agent_snp_valid,
    output home_snp_t                   home_agent_snp,
    input  logic      [HOME_AGENTS-1:0] agent_home_snp_ready,

    // snoop response channel
    input  logic         agent_home_snprsp_valid,
    input  home_snprsp_t agent_home_snprsp,
    output logic         home_agent_snprsp_ready,

    // hit data to the fill buffer
    output logic          snoop_data_beat_valid,
    output home_fb_beat_t snoop_data_beat,
    input  logic          data_snoop_beat_ready,

    input logic [HOME_AGENTS-1:0] agent_home_ready,
    input logic [HOME_AGENTS-1:0] ingress_agent_ready,
    input logic [HOME_AGENTS-1:0] ingress_sweep_mask,

    output logic      snoop_regs_err_valid,
    output home_err_t snoop_regs_err,
    output logic      snoop_regs_snoop_event
);

  localparam int unsigned RSP_DEPTH = 2;
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned RSP_PTR_W = $clog2(RSP_DEPTH);
  localparam int unsigned SNP_HOLD = 4;
  localparam int unsigned HOLD_W = $clog2(SNP_HOLD);

  typedef struct packed {
    logic         live;
    home_snprsp_t msg;
  } rsp_entry_t;

  typedef struct packed {
    logic                    live;
    logic [HOME_AGENT_W-1:0] agent;
  } rsp_held_t;

  // job state per line table entry
  logic             [     HOME_LTE-1:0]                  job_valid_q;
  home_snp_kind_e                                        job_kind_q     [   HOME_LTE];
  logic             [  HOME_LINE_W-1:0]                  job_line_q     [   HOME_LTE];
  logic             [     HOME_LTE-1:0][HOME_AGENTS-1:0] pending_q;
  logic             [     HOME_LTE-1:0][HOME_AGENTS-1:0] outstanding_q;
  logic             [     HOME_LTE-1:0][HOME_AGENTS-1:0] pending_d;
  logic             [     HOME_LTE-1:0][HOME_AGENTS-1:0] outstanding_d;
  logic             [     HOME_LTE-1:0]                  hit_q;
  logic             [     HOME_LTE-1:0]                  kept_q;
  logic             [     HOME_LTE-1:0]                  lost_q;
  logic             [     HOME_LTE-1:0]                  hit_d;
  logic             [     HOME_LTE-1:0]                  kept_d;
  logic             [     HOME_LTE-1:0]                  lost_d;
  logic             [     HOME_LTE-1:0]                  entry_update;
  logic             [     HOME_LTE-1:0][HOME_AGENTS-1:0] sent;
  logic             [     HOME_LTE-1:0][HOME_AGENTS-1:0] answered;
  logic                                                  job_take;

  // issue pipeline
  logic             [  HOME_AGENTS-1:0]                  agent_alive;
  logic             [  HOME_AGENTS-1:0]                  agent_open;
  logic             [  HOME_AGENTS-1:0]                  agent_waiting;
  logic             [  HOME_AGENTS-1:0]                  agent_gnt;
  logic                                                  agent_load;
  logic                                                  pick_valid_q;
  logic             [ HOME_AGENT_W-1:0]                  pick_agent_q;
  logic             [     HOME_LTE-1:0]                  entry_waiting;
  logic             [     HOME_LTE-1:0]                  entry_gnt;
  logic             [   HOME_LTE_W-1:0]                  entry_last_q   [HOME_AGENTS];
  logic             [     HOME_LTE-1:0]                  entry_after;
  logic                                                  choice_found;
  logic                                                  choice_take;
  home_snp_t                                             choice;
  logic             [  HOME_LINE_W-1:0]                  choice_line;
  logic                                                  choice_share;

  // snoop on the channel and the one behind it
  logic                                                  head_valid_q;
  logic                                                  head_live_q;
  logic                                                  head_last_q;
  logic             [       HOLD_W-1:0]                  head_age_q;
  home_snp_t                                             head_q;
  logic                                                  next_valid_q;
  logic                                                  next_live_q;
  home_snp_t                                             next_q;
  logic                                                  head_dead;
  logic                                                  head_keep;
  logic                                                  next_keep;
  logic                                                  rotate;
  logic                                                  head_stay;
  logic                                                  next_up;
  logic                                                  next_stay;
  logic                                                  head_valid_d;
  logic                                                  head_live_d;
  logic                                                  head_last_d;
  logic             [       HOLD_W-1:0]                  head_age_d;
  home_snp_t                                             head_d;
  logic                                                  next_valid_d;
  logic                                                  next_live_d;
  home_snp_t                                             next_d;
  home_snp_t                                             snp_shown;
  logic                                                  snp_take;
  logic                                                  take_q;
  logic             [ HOME_AGENT_W-1:0]                  last_agent_q;
  logic             [   HOME_LTE_W-1:0]                  last_lte_q;

  // response checks
  logic                                                  rsp_push_ready;
  logic                                                  rsp_pop_valid;
  logic                                                  rsp_pop_ready;
  home_snprsp_t                                          rsp;
  rsp_entry_t                                            rsp_push_entry;
  rsp_entry_t                                            rsp_entry;
  logic                                                  rsp_push;
  logic             [    RSP_CNT_W-1:0]                  rsp_count;
  rsp_held_t        [    RSP_DEPTH-1:0]                  held_q;
  rsp_held_t        [    RSP_DEPTH-1:0]                  held_next;
  logic             [    RSP_PTR_W-1:0]                  held_slot;
  logic             [  HOME_AGENTS-1:0]                  rsp_held;
  logic             [  HOME_AGENTS-1:0]                  agent_gone;
  logic                                                  rsp_take;
  logic             [   HOME_LTE_W-1:0]                  rsp_lte;
  logic                                                  rsp_live;
  logic                                                  rsp_id_ok;
  logic                                                  rsp_agent_ok;
  logic                                                  rsp_continues;
  logic                                                  rsp_good;
  logic                                                  rsp_to_data;
  logic                                                  answer;
  logic             [   HOME_LTE_W-1:0]                  answer_lte;
  logic                                                  answer_hit;
  logic                                                  answer_kept;

  // hit whose beat 1 is expected next
  logic                                                  open_q;
  logic                                                  open_good_q;
  logic             [ HOME_AGENT_W-1:0]                  open_agent_q;
  logic             [HOME_SNP_ID_W-1:0]                  open_id_q;
  logic                                                  open_kept_q;
  logic                                                  open_set;
  logic                                                  open_clear;
  logic                                                  open_lost;

  // hit data register
  logic                                                  beat_valid_q;
  home_fb_beat_t                                         beat_q;
  logic                                                  beat_out_ready;

  // errors
  logic                                                  open_err;
  logic                                                  rsp_err;
  home_err_e                                             rsp_err_code;
  home_err_t                                             open_err_info;
  home_err_t                                             rsp_err_info;
  logic                                                  err_valid_q;
  home_err_t                                             err_q;
  logic                                                  spare_valid_q;
  home_err_t                                             spare_q;

  // done reports
  logic             [     HOME_LTE-1:0]                  done_due;
  logic             [     HOME_LTE-1:0]                  done_gnt;
  logic             [   HOME_LTE_W-1:0]                  done_lte;
  logic                                                  done_valid_q;
  home_snoop_done_t                                      done_q;

  function automatic logic [HOME_LTE_W-1:0] lte_index(logic [HOME_LTE-1:0] onehot);
    logic [HOME_LTE_W-1:0] index;
    index = '0;
    for (int i = 0; i < HOME_LTE; i++) begin
      if (onehot[i]) index = index | HOME_LTE_W'(i);
    end
    return index;
  endfunction

  function automatic logic [HOME_AGENT_W-1:0] agent_index(logic [HOME_AGENTS-1:0] onehot);
    logic [HOME_AGENT_W-1:0] index;
    index = '0;
    for (int i = 0; i < HOME_AGENTS; i++) begin
      if (onehot[i]) index = index | HOME_AGENT_W'(i);
    end
    return index;
  endfunction

  // jobs
  assign snoop_table_job_ready = 1'b1;
  assign job_take = table_snoop_job_valid && snoop_table_job_ready;

  always_ff @(posedge clk) begin
    if (job_take) begin
      job_kind_q[table_snoop_job.lte] <= table_snoop_job.kind;
      job_line_q[table_snoop_job.lte] <= table_snoop_job.line;
    end
  end

  // An agent in reset or still being swept holds nothing, so its targets are dropped. The port
  // copy is registered for the channel, and the copy of ingress decides what is kept.
  assign agent_alive = ingress_agent_ready & ~ingress_sweep_mask;
  assign agent_open  = agent_home_ready & ~ingress_sweep_mask;

  // pick an agent with a target
  always_comb begin
    agent_waiting = '0;
    for (int j = 0; j < HOME_LTE; j++) agent_waiting = agent_waiting | pending_q[j];
    agent_waiting = agent_waiting & agent_alive;
  end

  assign agent_load = !pick_valid_q || !choice_found || choice_take;

  fau_rr_arb #(
      .N(HOME_AGENTS)
  ) u_agent_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (agent_waiting),
      .advance(agent_load),
      .gnt    (agent_gnt)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_agent_q <= '0;
    end else if (agent_load) begin
      pick_valid_q <= home_ready && (agent_waiting != '0);
      pick_agent_q <= agent_index(agent_gnt);
    end
  end

  // pick a job of that agent that is not on the channel, behind it or just taken
  always_comb begin
    for (int j = 0; j < HOME_LTE; j++) entry_waiting[j] = pending_q[j][pick_agent_q];
    if (head_valid_q && (head_q.agent == pick_agent_q)) begin
      entry_waiting[head_q.id[HOME_LTE_W-1:0]] = 1'b0;
    end
    if (next_valid_q && (next_q.agent == pick_agent_q)) begin
      entry_waiting[next_q.id[HOME_LTE_W-1:0]] = 1'b0;
    end
    if (take_q && (last_agent_q == pick_agent_q)) entry_waiting[last_lte_q] = 1'b0;
    if (!pick_valid_q || !agent_alive[pick_agent_q]) entry_waiting = '0;
  end

  // Each agent goes round its own jobs from the one it took last, so that the picks of other
  // agents cannot keep one of its jobs waiting.
  always_comb begin
    logic [HOME_LTE-1:0] masked;
    for (int j = 0; j < HOME_LTE; j++) begin
      entry_after[j] = (HOME_LTE_W'(j) > entry_last_q[pick_agent_q]);
    end
    masked = entry_waiting & entry_after;
    entry_gnt = (masked != '0) ? (masked & ~(masked - 1'b1)) :
                                 (entry_waiting & ~(entry_waiting - 1'b1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < HOME_AGENTS; a++) entry_last_q[a] <= HOME_LTE_W'(HOME_LTE - 1);
    end else if (choice_take) begin
      entry_last_q[pick_agent_q] <= lte_index(entry_gnt);
    end
  end

  always_comb begin
    choice_line  = '0;
    choice_share = 1'b0;
    for (int j = 0; j < HOME_LTE; j++) begin
      if (entry_gnt[j]) begin
        choice_line  = choice_line | job_line_q[j];
        choice_share = choice_share | (job_kind_q[j] == HOME_SNP_SHARE);
      end
    end
    choice_found = (entry_waiting != '0);
    choice.agent = pick_agent_q;
    choice.id    = HOME_SNP_ID_W'(lte_index(entry_gnt));
    choice.kind  = choice_share ? HOME_SNP_SHARE : HOME_SNP_INVALIDATE;
    choice.line  = choice_line;
  end

  // A snoop that is not taken stays on the channel for SNP_HOLD cycles before it gives way to the
  // one behind it, so that a ready that alternates still meets it. After a take the one behind is
  // shown at once, selected by the take flop, which is all that the channel's ready reaches.
  assign head_dead = !head_valid_q || !head_live_q || (take_q && head_last_q);
  assign snp_shown = head_dead ? next_q : head_q;

  assign home_agent_snp_valid = home_ready && (head_dead ? (next_valid_q && next_live_q) : 1'b1);
  assign home_agent_snp = snp_shown;
  assign snp_take = home_agent_snp_valid && agent_home_snp_ready[snp_shown.agent];
  assign snoop_regs_snoop_event = take_q;

  always_comb begin
    head_keep    = !head_dead && agent_alive[head_q.agent];
    next_keep    = next_valid_q && agent_alive[next_q.agent];
    rotate       = head_keep && next_keep && (head_age_q == HOLD_W'(SNP_HOLD - 1));
    head_stay    = head_keep && !rotate;
    next_up      = !head_stay && next_keep;
    next_stay    = head_stay && next_keep;

    head_valid_d = head_stay || next_up || choice_found;
    head_d       = head_stay ? head_q : (next_up ? next_q : choice);
    head_last_d  = head_stay || (next_up && head_dead);

    head_live_d  = agent_open[pick_agent_q];
    if (head_stay) head_live_d = agent_open[head_q.agent];
    else if (next_up) head_live_d = agent_open[next_q.agent];

    head_age_d = '0;
    if (head_stay) begin
      head_age_d = (head_age_q == HOLD_W'(SNP_HOLD - 1)) ? head_age_q : head_age_q + 1'b1;
    end else if (next_up && head_dead) begin
      head_age_d = HOLD_W'(1);
    end

    next_valid_d = next_stay || ((head_stay || next_up) && choice_found);
    next_d       = next_stay ? next_q : choice;
    next_live_d  = next_stay ? agent_open[next_q.agent] : agent_open[pick_agent_q];
    choice_take  = choice_found && !next_stay;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_live_q  <= 1'b0;
      head_last_q  <= 1'b0;
      head_age_q   <= '0;
      next_valid_q <= 1'b0;
      next_live_q  <= 1'b0;
      take_q       <= 1'b0;
    end else begin
      head_valid_q <= head_valid_d;
      head_live_q  <= head_live_d;
      head_last_q  <= head_last_d;
      head_age_q   <= head_age_d;
      next_valid_q <= next_valid_d;
      next_live_q  <= next_live_d;
      take_q       <= snp_take;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid_d) head_q <= head_d;
    if (next_valid_d) next_q <= next_d;
    last_agent_q <= snp_shown.agent;
    last_lte_q   <= snp_shown.id[HOME_LTE_W-1:0];
  end

  // response intake
  // A beat is judged by the agent's ready in the cycle it was taken, because its agent can be
  // reset while the beat waits in the queue behind a stalled hit.
  assign rsp_push_entry.live = agent_home_ready[agent_home_snprsp.agent];
  assign rsp_push_entry.msg  = agent_home_snprsp;

  fau_fifo #(
      .DEPTH(RSP_DEPTH),
      .WIDTH($bits(rsp_entry_t))
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(agent_home_snprsp_valid && home_ready),
      .push_ready(rsp_push_ready),
      .push_data (rsp_push_entry),
      .pop_valid (rsp_pop_valid),
      .pop_ready (rsp_pop_ready),
      .pop_data  (rsp_entry),
      .count     (rsp_count)
  );

  assign rsp = rsp_entry.msg;
  assign rsp_push = agent_home_snprsp_valid && home_ready && rsp_push_ready;
  assign home_agent_snprsp_ready = home_ready && rsp_push_ready;

  // agents of the queued beats, oldest first
  assign held_slot = RSP_PTR_W'(rsp_count - RSP_CNT_W'(rsp_take));

  always_comb begin
    held_next = held_q;
    if (rsp_take) begin
      for (int i = 0; i < RSP_DEPTH - 1; i++) held_next[i] = held_q[i+1];
    end
    if (rsp_push) begin
      held_next[held_slot].live  = rsp_push_entry.live;
      held_next[held_slot].agent = agent_home_snprsp.agent;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_push || rsp_take) held_q <= held_next;
  end

  // an agent with a beat taken before its reset still in the queue keeps its targets
  always_comb begin
    rsp_held = '0;
    for (int i = 0; i < RSP_DEPTH; i++) begin
      if ((32'(rsp_count) > i) && held_q[i].live) rsp_held[held_q[i].agent] = 1'b1;
    end
  end
  assign agent_gone = ~agent_alive & ~rsp_held;

  // response checks
  assign rsp_lte = rsp.id[HOME_LTE_W-1:0];
  assign rsp_live = rsp_entry.live;
  assign rsp_id_ok = (int'(rsp.id) < HOME_LTE) && (outstanding_q[rsp_lte] != '0);
  assign rsp_agent_ok = outstanding_q[rsp_lte][rsp.agent];
  assign rsp_continues = open_q && rsp.hit && rsp.beat && (rsp.agent == open_agent_q)
      && (rsp.id == open_id_q);
  assign rsp_good = rsp_id_ok && rsp_agent_ok && !rsp.beat;

  always_comb begin
    rsp_err_code = HOME_ERR_NONE;
    if (!rsp_id_ok) rsp_err_code = HOME_ERR_SNP_ID;
    else if (!rsp_agent_ok) rsp_err_code = HOME_ERR_SNP_AGENT;
    else if (rsp.beat) rsp_err_code = HOME_ERR_SNP_BEAT;
  end

  assign rsp_to_data = rsp_pop_valid && rsp_live && rsp.hit &&
      (rsp_continues ? open_good_q : rsp_good);
  assign beat_out_ready = !beat_valid_q || data_snoop_beat_ready;
  assign rsp_pop_ready = !rsp_to_data || beat_out_ready;
  assign rsp_take = rsp_pop_valid && rsp_pop_ready;

  // beats from an agent that has since been reset are dropped quietly
  assign open_err = rsp_take && rsp_live && !rsp_continues && open_q && open_good_q && !open_lost;
  assign rsp_err = rsp_take && rsp_live && !rsp_continues && !rsp_good;

  assign answer = rsp_take && rsp_live && (rsp_continues ? open_good_q : (rsp_good && !rsp.hit));
  assign answer_lte = rsp_continues ? open_id_q[HOME_LTE_W-1:0] : rsp_lte;
  assign answer_hit = rsp_continues;
  assign answer_kept = rsp_continues && open_kept_q;

  // a bad hit is also opened, so that its beat 1 is dropped without a second log entry
  assign open_set = rsp_take && rsp_live && !rsp_continues && rsp.hit && !rsp.beat;
  // a hit whose agent goes down before its beat 1 is dropped quietly, from the cycle its ready
  // falls at the port, since another agent's response may be taken in that cycle
  assign open_lost = open_q && open_good_q &&
      !(agent_alive[open_agent_q] && agent_home_ready[open_agent_q]) && !rsp_held[open_agent_q];
  assign open_clear = (rsp_take && rsp_live) || open_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      open_good_q <= 1'b0;
    end else if (open_set || open_clear) begin
      open_q      <= open_set;
      open_good_q <= open_set && rsp_good;
    end
  end

  always_ff @(posedge clk) begin
    if (open_set) begin
      open_agent_q <= rsp.agent;
      open_id_q    <= rsp.id;
      open_kept_q  <= rsp.kept;
    end
  end

  // hit data register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_valid_q <= 1'b0;
    else if (beat_out_ready) beat_valid_q <= rsp_take && rsp_to_data;
  end

  always_ff @(posedge clk) begin
    if (rsp_take && rsp_to_data) begin
      beat_q.lte  <= rsp_continues ? open_id_q[HOME_LTE_W-1:0] : rsp_lte;
      beat_q.beat <= rsp.beat;
      beat_q.data <= rsp.data;
    end
  end

  assign snoop_data_beat_valid = beat_valid_q;
  assign snoop_data_beat       = beat_q;

  // target bookkeeping
  always_comb begin
    for (int j = 0; j < HOME_LTE; j++) begin
      pending_d[j]     = pending_q[j];
      outstanding_d[j] = outstanding_q[j];
      hit_d[j]         = hit_q[j];
      kept_d[j]        = kept_q[j];
      lost_d[j]        = lost_q[j];

      if (job_take && (table_snoop_job.lte == HOME_LTE_W'(j))) begin
        pending_d[j]     = table_snoop_job.targets;
        outstanding_d[j] = '0;
        hit_d[j]         = 1'b0;
        kept_d[j]        = 1'b0;
        lost_d[j]        = 1'b0;
      end

      sent[j] = '0;
      if (take_q && (last_lte_q == HOME_LTE_W'(j))) sent[j][last_agent_q] = 1'b1;

      answered[j] = '0;
      if (answer && (answer_lte == HOME_LTE_W'(j))) begin
        answered[j][rsp.agent] = 1'b1;
        hit_d[j] = hit_q[j] || answer_hit;
        kept_d[j] = kept_q[j] || (answer_kept && (job_kind_q[j] == HOME_SNP_SHARE));
      end
      pending_d[j] = pending_d[j] & ~sent[j];
      outstanding_d[j] = (outstanding_d[j] | sent[j]) & ~answered[j];

      // targets of a reset agent count as answered with a miss
      if (((pending_d[j] & ~agent_alive) | (outstanding_d[j] & agent_gone)) != '0) begin
        lost_d[j] = 1'b1;
      end
      pending_d[j] = pending_d[j] & agent_alive;
      outstanding_d[j] = outstanding_d[j] & ~agent_gone;

      entry_update[j] = (pending_d[j] != pending_q[j]) || (outstanding_d[j] != outstanding_q[j])
          || (hit_d[j] != hit_q[j]) || (kept_d[j] != kept_q[j]) || (lost_d[j] != lost_q[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q     <= '0;
      outstanding_q <= '0;
      hit_q         <= '0;
      kept_q        <= '0;
      lost_q        <= '0;
    end else begin
      for (int j = 0; j < HOME_LTE; j++) begin
        if (entry_update[j]) begin
          pending_q[j]     <= pending_d[j];
          outstanding_q[j] <= outstanding_d[j];
          hit_q[j]         <= hit_d[j];
          kept_q[j]        <= kept_d[j];
          lost_q[j]        <= lost_d[j];
        end
      end
    end
  end

  // done once every target has answered and the hit data has left
  always_comb begin
    for (int j = 0; j < HOME_LTE; j++) begin
      done_due[j] = job_valid_q[j] && (pending_q[j] == '0) && (outstanding_q[j] == '0)
          && !(beat_valid_q && (beat_q.lte == HOME_LTE_W'(j)));
    end
  end

  fau_rr_arb #(
      .N(HOME_LTE)
  ) u_done_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (done_due),
      .advance(1'b1),
      .gnt    (done_gnt)
  );

  assign done_lte = lte_index(done_gnt);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= '0;
    end else if (job_take || (done_due != '0)) begin
      job_valid_q <= (job_valid_q & ~done_gnt)
          | (job_take ? HOME_LTE'(1) << table_snoop_job.lte : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_valid_q <= 1'b0;
    else done_valid_q <= (done_due != '0);
  end

  always_ff @(posedge clk) begin
    if (done_due != '0) begin
      done_q.lte  <= done_lte;
      done_q.hit  <= hit_q[done_lte];
      done_q.kept <= kept_q[done_lte];
      done_q.lost <= lost_q[done_lte];
    end
  end

  assign snoop_table_done_valid = done_valid_q;
  assign snoop_table_done       = done_q;

  // errors, at most two a cycle and never two in a row
  always_comb begin
    open_err_info.code  = HOME_ERR_SNP_BEAT;
    open_err_info.agent = open_agent_q;
    open_err_info.aux   = 8'(open_id_q);
    open_err_info.line  = '0;
    rsp_err_info.code   = rsp_err_code;
    rsp_err_info.agent  = rsp.agent;
    rsp_err_info.aux    = 8'(rsp.id);
    rsp_err_info.line   = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      err_valid_q   <= spare_valid_q || open_err || rsp_err;
      spare_valid_q <= spare_valid_q ? (open_err || rsp_err) : (open_err && rsp_err);
    end
  end

  always_ff @(posedge clk) begin
    if (spare_valid_q) begin
      err_q <= spare_q;
      if (open_err) spare_q <= open_err_info;
      else if (rsp_err) spare_q <= rsp_err_info;
    end else begin
      if (open_err) err_q <= open_err_info;
      else if (rsp_err) err_q <= rsp_err_info;
      if (open_err && rsp_err) spare_q <= rsp_err_info;
    end
  end

  assign snoop_regs_err_valid = err_valid_q;
  assign snoop_regs_err       = err_q;

endmodule
