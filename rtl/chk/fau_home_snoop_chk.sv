module fau_home_snoop_chk
  import fau_home_pkg::*;
#(
    parameter int unsigned SNP_HOLD = 4
) (
    input logic clk,
    input logic rst_n,
    input logic home_ready,

    // whole channels come in and only some fields are checked here
    // verilator lint_off UNUSEDSIGNAL

    input logic             table_snoop_job_valid,
    input home_snoop_job_t  table_snoop_job,
    input logic             snoop_table_job_ready,
    input logic             snoop_table_done_valid,
    input home_snoop_done_t snoop_table_done,

    input logic                        home_agent_snp_valid,
    input home_snp_t                   home_agent_snp,
    input logic      [HOME_AGENTS-1:0] agent_home_snp_ready,
    input logic                        home_agent_snprsp_ready,

    input logic          snoop_data_beat_valid,
    input home_fb_beat_t snoop_data_beat,
    input logic          data_snoop_beat_ready,

    input logic [HOME_AGENTS-1:0] agent_home_ready,
    input logic [HOME_AGENTS-1:0] ingress_agent_ready,
    input logic [HOME_AGENTS-1:0] ingress_sweep_mask,

    input logic      snoop_regs_err_valid,
    input home_err_t snoop_regs_err,
    input logic      snoop_regs_snoop_event,

    input logic      [     HOME_LTE-1:0]                  job_valid_q,
    input logic      [  HOME_LINE_W-1:0]                  job_line_q   [HOME_LTE],
    input logic      [     HOME_LTE-1:0][HOME_AGENTS-1:0] pending_q,
    input logic      [     HOME_LTE-1:0][HOME_AGENTS-1:0] outstanding_q,
    input logic                                           open_q,
    input logic                                           open_good_q,
    input logic      [ HOME_AGENT_W-1:0]                  open_agent_q,
    input logic      [HOME_SNP_ID_W-1:0]                  open_id_q,
    input logic      [ HOME_AGENT_W-1:0]                  pick_agent_q,
    input logic                                           choice_take,
    input home_snp_t                                      choice,
    input logic                                           next_valid_q,
    input home_snp_t                                      next_q,
    input logic                                           spare_valid_q,
    input logic                                           open_err,
    input logic                                           rsp_err
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned RUN_W = 8;

  logic                                         job_take;
  logic                                         snp_take;
  logic                                         beat_take;
  logic      [ HOME_LTE_W-1:0]                  snp_lte;
  logic      [ HOME_LTE_W-1:0]                  open_lte;

  // jobs accepted and not yet reported done
  logic      [   HOME_LTE-1:0]                  job_open_q;
  logic      [   HOME_LTE-1:0]                  job_hit_q;
  logic      [   HOME_LTE-1:0]                  beat1_due_q;
  logic                                         job_line_taken;
  logic                                         pending_overlap;
  logic                                         idle_with_targets;

  // cycles in a row that the snoop on the channel has been shown without a take
  logic                                         prev_valid_q;
  logic                                         prev_take_q;
  home_snp_t                                    prev_snp_q;
  logic      [      RUN_W-1:0]                  shown_run_q;
  logic      [      RUN_W-1:0]                  shown_run;
  logic                                         snp_behind;

  // snoops taken for each job
  logic      [   HOME_LTE-1:0][HOME_AGENTS-1:0] taken_q;

  // choices of an agent that passed one of its pending targets over
  logic      [HOME_AGENTS-1:0]                  agent_live;
  logic      [ HOME_LTE_W-1:0]                  choice_lte;
  logic      [ HOME_LTE_W-1:0]                  passed_q          [HOME_LTE][HOME_AGENTS];
  logic      [   HOME_LTE-1:0]                  passed_over;
  logic                                         passed_limit;

  assign job_take  = table_snoop_job_valid && snoop_table_job_ready;
  assign snp_take  = home_agent_snp_valid && agent_home_snp_ready[home_agent_snp.agent];
  assign beat_take = snoop_data_beat_valid && data_snoop_beat_ready;
  assign snp_lte   = home_agent_snp.id[HOME_LTE_W-1:0];
  assign open_lte  = open_id_q[HOME_LTE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q  <= '0;
      job_hit_q   <= '0;
      beat1_due_q <= '0;
    end else begin
      if (snoop_table_done_valid) job_open_q[snoop_table_done.lte] <= 1'b0;
      if (job_take) begin
        job_open_q[table_snoop_job.lte] <= 1'b1;
        job_hit_q[table_snoop_job.lte]  <= 1'b0;
      end
      if (beat_take) begin
        beat1_due_q[snoop_data_beat.lte] <= !snoop_data_beat.beat;
        if (snoop_data_beat.beat) job_hit_q[snoop_data_beat.lte] <= 1'b1;
      end
    end
  end

  always_comb begin
    shown_run = '0;
    if (home_agent_snp_valid) begin
      shown_run = RUN_W'(1);
      if (prev_valid_q && !prev_take_q && (home_agent_snp == prev_snp_q)) begin
        shown_run = (shown_run_q == '1) ? shown_run_q : shown_run_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_take_q  <= 1'b0;
      shown_run_q  <= '0;
    end else begin
      prev_valid_q <= home_agent_snp_valid;
      prev_take_q  <= snp_take;
      shown_run_q  <= shown_run;
    end
  end

  always_ff @(posedge clk) begin
    prev_snp_q <= home_agent_snp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      if (job_take) taken_q[table_snoop_job.lte] <= '0;
      if (snp_take) taken_q[snp_lte][home_agent_snp.agent] <= 1'b1;
    end
  end

  // the snoop behind the shown one, if its agent is still up
  assign snp_behind = next_valid_q && agent_live[next_q.agent] &&
      ((next_q.agent != home_agent_snp.agent) || (next_q.id != home_agent_snp.id));

  // pass counts
  assign agent_live = ingress_agent_ready & ~ingress_sweep_mask;
  assign choice_lte = choice.id[HOME_LTE_W-1:0];

  always_comb begin
    passed_over  = '0;
    passed_limit = 1'b0;
    if (choice_take && agent_live[pick_agent_q]) begin
      for (int j = 0; j < HOME_LTE; j++) begin
        if (pending_q[j][pick_agent_q] && (HOME_LTE_W'(j) != choice_lte)) begin
          passed_over[j] = 1'b1;
          if (32'(passed_q[j][pick_agent_q]) >= HOME_LTE - 1) passed_limit = 1'b1;
        end
      end
    end
  end

  // Only the picked agent's column is updated, and a row is cleared when its entry takes a job,
  // because every target becomes pending with a job.
  always_ff @(posedge clk) begin
    if (choice_take) begin
      for (int j = 0; j < HOME_LTE; j++) begin
        if (passed_over[j] && (passed_q[j][pick_agent_q] != '1)) begin
          passed_q[j][pick_agent_q] <= passed_q[j][pick_agent_q] + 1'b1;
        end else if (HOME_LTE_W'(j) == choice_lte) begin
          passed_q[j][pick_agent_q] <= '0;
        end
      end
    end
    if (job_take) begin
      for (int a = 0; a < HOME_AGENTS; a++) passed_q[table_snoop_job.lte][a] <= '0;
    end
  end

  always_comb begin
    job_line_taken    = 1'b0;
    pending_overlap   = 1'b0;
    idle_with_targets = 1'b0;
    for (int j = 0; j < HOME_LTE; j++) begin
      if (job_valid_q[j] && (job_line_q[j] == table_snoop_job.line)) job_line_taken = 1'b1;
      if ((pending_q[j] & outstanding_q[j]) != '0) pending_overlap = 1'b1;
      if (!job_valid_q[j] && ((pending_q[j] | outstanding_q[j]) != '0)) idle_with_targets = 1'b1;
    end
  end

  // disable iff samples rst_n, which lint reports as a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET

  // jobs
  a_job_lte_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_snoop_job_valid |-> int'(table_snoop_job.lte) < HOME_LTE);

  a_job_entry_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_take |-> !job_open_q[table_snoop_job.lte] && !job_valid_q[table_snoop_job.lte]);

  a_job_line_unique :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> !job_line_taken);

  a_done_for_open_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    snoop_table_done_valid |-> job_open_q[snoop_table_done.lte]);

  a_done_hit_data_in :
  assert property (@(posedge clk) disable iff (!rst_n)
    snoop_table_done_valid && snoop_table_done.hit |-> job_hit_q[snoop_table_done.lte]);

  a_done_kept_after_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    snoop_table_done_valid && snoop_table_done.kept |-> snoop_table_done.hit);

  a_targets_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_overlap);

  a_targets_only_for_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_with_targets);

  // an entry leaves the job list one cycle before its done report
  a_job_list :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid_q == (job_open_q & ~(snoop_table_done_valid ? HOME_LTE'(1) << snoop_table_done.lte : '0)));

  // snoops
  a_snp_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !home_ready |-> !home_agent_snp_valid && !home_agent_snprsp_ready);

  a_snp_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_snp_valid |-> int'(home_agent_snp.id) < HOME_LTE);

  a_snp_for_pending_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_snp_valid |-> job_valid_q[snp_lte] && pending_q[snp_lte][home_agent_snp.agent]);

  a_snp_agent_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_snp_valid |-> ingress_agent_ready[home_agent_snp.agent]);

  a_snp_agent_swept :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_snp_valid |-> !ingress_sweep_mask[home_agent_snp.agent]);

  // a snoop that is not taken stays on the channel for SNP_HOLD cycles while its agent is up
  a_snp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_snp_valid && !snp_take && (32'(shown_run) < SNP_HOLD) &&
        agent_home_ready[home_agent_snp.agent] && !ingress_sweep_mask[home_agent_snp.agent] |=>
        home_agent_snp_valid && $stable(
      home_agent_snp
  ));

  // a snoop with nothing behind it is never withdrawn while its agent is up
  a_snp_held_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_snp_valid && !snp_take && !snp_behind &&
        agent_home_ready[home_agent_snp.agent] && !ingress_sweep_mask[home_agent_snp.agent] |=>
        home_agent_snp_valid && $stable(
      home_agent_snp
  ));

  a_snp_not_resent :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_snp_valid |-> !taken_q[snp_lte][home_agent_snp.agent]);

  a_target_passed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !passed_limit);

  a_snp_line_of_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_snp_valid |-> home_agent_snp.line == job_line_q[snp_lte]);

  a_snoop_event :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_regs_snoop_event == $past(snp_take));

  // responses and hit data
  a_open_hit_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_q && open_good_q && ingress_agent_ready[open_agent_q] |->
        outstanding_q[open_lte][open_agent_q]);

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    snoop_data_beat_valid && !data_snoop_beat_ready |=>
        snoop_data_beat_valid && $stable(
      snoop_data_beat
  ));

  a_beat1_after_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_take && snoop_data_beat.beat |-> beat1_due_q[snoop_data_beat.lte]);

  a_beat_for_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    snoop_data_beat_valid |-> job_open_q[snoop_data_beat.lte]);

  // errors
  a_err_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(spare_valid_q && open_err && rsp_err));

  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    snoop_regs_err_valid |-> snoop_regs_err.code inside {HOME_ERR_SNP_ID, HOME_ERR_SNP_AGENT,
                                                         HOME_ERR_SNP_BEAT} &&
        snoop_regs_err.line == '0);

  // verilator lint_on SYNCASYNCNET

endmodule

bind fau_home_snoop fau_home_snoop_chk #(
    .SNP_HOLD(SNP_HOLD)
) u_fau_home_snoop_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .home_ready             (home_ready),
    .table_snoop_job_valid  (table_snoop_job_valid),
    .table_snoop_job        (table_snoop_job),
    .snoop_table_job_ready  (snoop_table_job_ready),
    .snoop_table_done_valid (snoop_table_done_valid),
    .snoop_table_done       (snoop_table_done),
    .home_agent_snp_valid   (home_agent_snp_valid),
    .home_agent_snp         (home_agent_snp),
    .agent_home_snp_ready   (agent_home_snp_ready),
    .home_agent_snprsp_ready(home_agent_snprsp_ready),
    .snoop_data_beat_valid  (snoop_data_beat_valid),
    .snoop_data_beat        (snoop_data_beat),
    .data_snoop_beat_ready  (data_snoop_beat_ready),
    .agent_home_ready       (agent_home_ready),
    .ingress_agent_ready    (ingress_agent_ready),
    .ingress_sweep_mask     (ingress_sweep_mask),
    .snoop_regs_err_valid   (snoop_regs_err_valid),
    .snoop_regs_err         (snoop_regs_err),
    .snoop_regs_snoop_event (snoop_regs_snoop_event),
    .job_valid_q            (job_valid_q),
    .job_line_q             (job_line_q),
    .pending_q              (pending_q),
    .outstanding_q          (outstanding_q),
    .open_q                 (open_q),
    .open_good_q            (open_good_q),
    .open_agent_q           (open_agent_q),
    .open_id_q              (open_id_q),
    .pick_agent_q           (pick_agent_q),
    .choice_take            (choice_take),
    .choice                 (choice),
    .next_valid_q           (next_valid_q),
    .next_q                 (next_q),
    .spare_valid_q          (spare_valid_q),
    .open_err               (open_err),
    .rsp_err                (rsp_err)
);
