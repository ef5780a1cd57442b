module fau_sched_tb;
  import fau_pkg::*;

  localparam int NUM_SETS_TB = 6;
  localparam int NUM_LINES_TB = 60;
  localparam int RESERVED = NUM_LTE - 1;
  localparam int WATCHDOG = 4000;
  localparam int SNOOP_LIMIT = 400;
  localparam int DEEP_QUEUE = NUM_ENTRIES * 3 / 8;

  typedef enum logic [1:0] {
    PIN_NONE,
    PIN_ACTIVE,
    PIN_SNOOP
  } pin_e;

  typedef enum int {
    CV_NO_WAY,
    CV_MERGE,
    CV_RELEASE,
    CV_SNOOP_IDLE,
    CV_SNOOP_ACTIVE,
    CV_FOLD,
    CV_REFILL,
    CV_RESERVED_WAIT,
    CV_MERGE_QUEUED,
    CV_DEEP_SNOOP,
    CV_FILL_STREAM,
    CV_SNOOP_GONE,
    NUM_CV
  } cover_e;

  typedef enum int {
    SC_MIXED,
    SC_HOT,
    SC_SNOOP,
    SC_PASSTHRU,
    SC_RESET,
    SC_DEEP_SNOOP,
    SC_FILL_STREAM,
    SC_SNOOP_RELEASE
  } scenario_e;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // dut ports
  logic                                 ingress_sched_disp_valid;
  fau_disp_t                            ingress_sched_disp;
  logic                                 sched_ingress_disp_ready;
  logic                                 sched_ingress_rd_valid;
  logic            [       ENTRY_W-1:0] sched_ingress_rd_entry;
  logic                                 sched_ingress_free_valid;
  logic            [       ENTRY_W-1:0] sched_ingress_free_entry;
  logic                                 sched_ingress_merge_free_valid;
  logic            [       ENTRY_W-1:0] sched_ingress_merge_free_entry;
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
  logic                                 sched_alu_issue_valid;
  fau_issue_t                           sched_alu_issue;
  logic                                 alu_sched_stall;
  fau_alu_occ_t    [ALU_OCC_STAGES-1:0] alu_occ;
  logic                                 alu_sched_slot_ret;
  logic                                 alu_sched_done_valid;
  logic            [      REGION_W-1:0] alu_sched_done_region;
  logic                                 egress_sched_slot_ret;
  logic                                 sched_egress_rsp_valid;
  fau_rsp_t                             sched_egress_rsp;
  logic                                 egress_sched_rsp_ready;
  logic                                 sched_agent_readown_valid;
  fau_readown_t                         sched_agent_readown;
  logic                                 agent_sched_readown_ready;
  logic                                 sched_agent_compack_valid;
  fau_compack_t                         sched_agent_compack;
  logic                                 agent_sched_compack_ready;
  logic                                 agent_sched_ack_done_valid;
  logic            [         LTE_W-1:0] agent_sched_ack_done_lte;
  logic                                 agent_sched_snoop_valid;
  logic            [        LINE_W-1:0] agent_sched_snoop_line;
  logic                                 sched_agent_snoop_ready;
  logic                                 sched_agent_snoop_res_valid;
  fau_snp_res_e                         sched_agent_snoop_res;
  logic                                 sync_sched_throttle;
  logic            [   NUM_REGIONS-1:0] sched_regs_region_busy;

  fau_sched u_dut (.*);

  // scenario knobs
  scenario_e                      scenario;
  int                             num_reqs;
  int                             pct_disp;
  int                             pct_stall;
  int                             pct_hold;
  int                             pct_noway;
  int                             pct_snoop;
  int                             pct_nr;
  int                             pct_ret;
  int                             last_line;
  int                             snoop_idx;
  int                             hot_lines;
  int                             errors;
  int                             cov           [      NUM_CV];
  logic                           refill_wait   [     NUM_LTE];
  int                             cycle;

  // request model
  logic                           in_use        [ NUM_ENTRIES];
  int                             req_line      [ NUM_ENTRIES];
  logic            [         5:0] req_offset    [ NUM_ENTRIES];
  logic            [REGION_W-1:0] req_region    [ NUM_ENTRIES];
  logic            [   RID_W-1:0] req_rid       [ NUM_ENTRIES];
  logic            [   TAG_W-1:0] req_tag       [ NUM_ENTRIES];
  int                             line_order    [NUM_LINES_TB] [       $];
  int                             dispatched;
  int                             completed;
  int                             merged;
  int                             last_progress;
  int                             region_count  [ NUM_REGIONS];
  int                             merge_rsp     [           $];

  // store model
  logic                           way_valid     [    NUM_SETS] [NUM_WAYS];
  logic            [  LINE_W-1:0] way_line      [    NUM_SETS] [NUM_WAYS];
  int                             way_evict     [    NUM_SETS] [NUM_WAYS];
  pin_e                           way_pin       [    NUM_SETS] [NUM_WAYS];
  logic                           way_fill      [    NUM_SETS] [NUM_WAYS];
  logic            [  LINE_W-1:0] way_fill_line [    NUM_SETS] [NUM_WAYS];
  logic                           way_partial   [    NUM_SETS] [NUM_WAYS];
  logic                           res_pipe_valid[           2];
  fau_lookup_res_t                res_pipe      [           2];
  int                             snoop_due;
  fau_loc_t                       snoop_loc;
  int                             fold_due;
  fau_loc_t                       fold_loc;

  // agent model
  typedef struct {
    int           due;
    fau_readown_t ro;
  } fill_t;
  fill_t        fills         [             $];
  int           ack_due       [             $];
  int           ack_lte       [             $];
  logic         line_ack_out  [  NUM_LINES_TB];
  logic         line_granted  [  NUM_LINES_TB];
  logic         lte_first_op  [       NUM_LTE];
  logic         snoop_pending;
  int           snoop_start;
  int           snoop_max;
  int           snoop_count;

  // alu and egress model
  fau_alu_occ_t occ           [ALU_OCC_STAGES];
  int           slots_out;
  int           egress_owed;
  int           issue_count;
  int           first_issue;
  int           last_issue;

  typedef struct {
    int           due;
    fau_lte_loc_t op;
  } release_t;
  release_t release_q   [             $];
  int       occ_line    [ALU_OCC_STAGES];
  int       occ_region  [ALU_OCC_STAGES];
  int       ack_line    [             $];
  logic     snoop_taken;
  logic     stall_now;

  function automatic logic [LINE_W-1:0] line_addr(int idx);
    int value = (idx / NUM_SETS_TB + 1) * int'(NUM_SETS) + (idx % NUM_SETS_TB);
    return LINE_W'(value);
  endfunction

  function automatic int line_index(logic [LINE_W-1:0] line);
    for (int i = 0; i < NUM_LINES_TB; i++) begin
      if (line_addr(i) == line) return i;
    end
    return -1;
  endfunction

  function automatic fau_mode_e region_mode(int region);
    if (scenario == SC_PASSTHRU) return (region % 2 == 1) ? MODE_PASSTHRU : MODE_OWNED;
    if (scenario == SC_SNOOP_RELEASE) return MODE_PASSTHRU;
    return (region == 3) ? MODE_PASSTHRU : MODE_OWNED;
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // resident location of a line, or -1
  function automatic int find_way(logic [LINE_W-1:0] line);
    int set = int'(fau_set_of(line));
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (way_valid[set][w] && (way_line[set][w] == line)) return w;
    end
    return -1;
  endfunction

  function automatic bit op_of_line_busy(logic [LINE_W-1:0] line);
    int idx = line_index(line);
    if (sched_alu_issue_valid && (req_line[sched_alu_issue.entry] == idx)) return 1'b1;
    for (int s = 0; s < ALU_OCC_STAGES; s++) begin
      if (occ[s].valid && (occ_line[s] == idx)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit loc_busy(fau_loc_t loc);
    if (sched_alu_issue_valid && (sched_alu_issue.loc == loc)) return 1'b1;
    for (int s = 0; s < ALU_OCC_STAGES; s++) begin
      if (occ[s].valid && (occ[s].loc == loc)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // tag pipeline
  function automatic fau_lookup_res_t do_lookup(fau_lookup_t lk);
    fau_lookup_res_t res;
    int set = int'(fau_set_of(lk.line));
    int hit_way = find_way(lk.line);
    int victim = -1;
    res = '0;
    res.kind = lk.kind;
    res.lte = lk.lte;
    if (lk.kind == LK_SNOOP) begin
      if (hit_way >= 0) begin
        // a snoop hit pins the way until the entry retires
        if ((way_evict[set][hit_way] == 0) && (way_pin[set][hit_way] == PIN_NONE)) begin
          way_pin[set][hit_way] = PIN_SNOOP;
        end
        res.hit = (way_evict[set][hit_way] == 0);
        res.evicting = (way_evict[set][hit_way] != 0);
        res.way = WAY_W'(hit_way);
      end
      return res;
    end
    if (lk.lte == LTE_W'(RESERVED)) fail("activation on the reserved entry");
    refill_wait[lk.lte] = 1'b0;
    if ((hit_way >= 0) && (way_evict[set][hit_way] == 0)) begin
      if ((lk.kind == LK_MERGE) && (way_pin[set][hit_way] == PIN_NONE) && chance(70)) begin
        res.merged = 1'b1;
        cov[CV_MERGE]++;
        way_partial[set][hit_way] = 1'b1;
        return res;
      end
      if (way_pin[set][hit_way] == PIN_ACTIVE) fail($sformatf("line %h activated twice", lk.line));
      way_pin[set][hit_way] = PIN_ACTIVE;
      res.hit = 1'b1;
      res.partial = way_partial[set][hit_way];
      res.way = WAY_W'(hit_way);
      return res;
    end
    if (chance(pct_noway)) begin
      res.no_way = 1'b1;
      cov[CV_NO_WAY]++;
      return res;
    end
    for (int w = 0; w < NUM_WAYS && victim < 0; w++) begin
      if (!way_valid[set][w] && (way_pin[set][w] == PIN_NONE) && !way_fill[set][w]) victim = w;
    end
    for (int w = 0; w < NUM_WAYS && victim < 0; w++) begin
      if (way_valid[set][w] && (way_pin[set][w] == PIN_NONE) && !way_fill[set][w] && (way_evict[set][w] == 0)
          && !loc_busy(
              '{set: SET_W'(set), way: WAY_W'(w)}
          )) begin
        victim = w;
      end
    end
    if (victim < 0) begin
      res.no_way = 1'b1;
      cov[CV_NO_WAY]++;
      return res;
    end
    if (way_valid[set][victim]) way_evict[set][victim] = $urandom_range(12, 2);
    way_pin[set][victim] = PIN_ACTIVE;
    way_fill[set][victim] = 1'b1;
    way_fill_line[set][victim] = lk.line;
    res.way = WAY_W'(victim);
    return res;
  endfunction

  task automatic reset_model();
    foreach (in_use[i]) in_use[i] = 1'b0;
    foreach (line_order[i]) line_order[i].delete();
    foreach (line_ack_out[i]) line_ack_out[i] = 1'b0;
    foreach (line_granted[i]) line_granted[i] = 1'b0;
    foreach (lte_first_op[i]) lte_first_op[i] = 1'b0;
    foreach (region_count[i]) region_count[i] = 0;
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        way_valid[s][w] = 1'b0;
        way_evict[s][w] = 0;
        way_pin[s][w] = PIN_NONE;
        way_fill[s][w] = 1'b0;
        way_partial[s][w] = 1'b0;
        way_line[s][w] = '0;
        way_fill_line[s][w] = '0;
      end
    end
    foreach (occ[s]) begin
      occ[s] = '0;
      occ_line[s] = -1;
      occ_region[s] = 0;
    end
    fills.delete();
    ack_due.delete();
    ack_lte.delete();
    ack_line.delete();
    release_q.delete();
    snoop_taken = 1'b0;
    merge_rsp.delete();
    res_pipe_valid[0] = 1'b0;
    res_pipe_valid[1] = 1'b0;
    snoop_due = -1;
    fold_due = -1;
    snoop_pending = 1'b0;
    snoop_max = 0;
    snoop_count = 0;
    dispatched = 0;
    completed = 0;
    merged = 0;
    slots_out = 0;
    egress_owed = 0;
    issue_count = 0;
    first_issue = -1;
    last_issue = -1;
    last_progress = 0;
    cycle = 0;
    foreach (cov[i]) cov[i] = 0;
    foreach (refill_wait[i]) refill_wait[i] = 1'b0;
  endtask

  task automatic drive_idle();
    ingress_sched_disp_valid <= 1'b0;
    ingress_sched_disp <= '0;
    store_sched_lookup_res_valid <= 1'b0;
    store_sched_lookup_res <= '0;
    store_sched_snoop_done <= 1'b0;
    store_sched_release_done_valid <= 1'b0;
    store_sched_release_done_lte <= '0;
    store_sched_fold_done <= 1'b0;
    store_sched_filled_valid <= 1'b0;
    store_sched_filled_lte <= '0;
    store_sched_bank_hold <= '0;
    alu_sched_stall <= 1'b0;
    alu_occ <= '0;
    alu_sched_slot_ret <= 1'b0;
    alu_sched_done_valid <= 1'b0;
    alu_sched_done_region <= '0;
    egress_sched_slot_ret <= 1'b0;
    egress_sched_rsp_ready <= 1'b0;
    agent_sched_readown_ready <= 1'b0;
    agent_sched_compack_ready <= 1'b0;
    agent_sched_ack_done_valid <= 1'b0;
    agent_sched_ack_done_lte <= '0;
    agent_sched_snoop_valid <= 1'b0;
    agent_sched_snoop_line <= '0;
    sync_sched_throttle <= 1'b0;
  endtask

  `include "fau_sched_tb_cycle.svh"

  function automatic bit cover_needed(scenario_e sc, cover_e cv);
    if (sc == SC_HOT) return 1'b0;
    if (sc == SC_DEEP_SNOOP) return (cv == CV_DEEP_SNOOP);
    if (sc == SC_FILL_STREAM) return (cv == CV_FILL_STREAM);
    if (sc == SC_SNOOP_RELEASE) return (cv == CV_SNOOP_GONE);
    return !((cv == CV_DEEP_SNOOP) || (cv == CV_FILL_STREAM) || (cv == CV_SNOOP_GONE));
  endfunction

  task automatic run_scenario(scenario_e sc, int seed);
    int errors_before = errors;
    int bound;
    bit reset_done = 1'b0;
    scenario  = sc;
    last_line = 0;
    void'($urandom(seed));
    num_reqs = 3000;
    pct_disp = 85;
    pct_stall = 10;
    pct_hold = 5;
    pct_noway = 5;
    pct_snoop = 2;
    pct_nr = 25;
    pct_ret = 70;
    hot_lines = NUM_LINES_TB;
    unique case (sc)
      SC_HOT: begin
        pct_disp = 100;
        pct_stall = 0;
        pct_hold = 0;
        pct_noway = 0;
        pct_snoop = 0;
        pct_nr = 0;
        pct_ret = 100;
        hot_lines = 1;
      end
      SC_SNOOP: begin
        pct_stall = 0;
        pct_hold  = 0;
        pct_noway = 20;
        pct_snoop = 20;
        hot_lines = 8;
      end
      SC_DEEP_SNOOP: begin
        pct_disp  = 100;
        pct_stall = 0;
        pct_hold  = 0;
        pct_noway = 0;
        pct_snoop = 10;
        pct_nr    = 0;
        hot_lines = 1;
      end
      SC_PASSTHRU: begin
        hot_lines = 16;
      end
      // a waiting line behind new fills that land every two or three ops
      SC_FILL_STREAM: begin
        num_reqs  = 600;
        pct_disp  = 100;
        pct_stall = 0;
        pct_hold  = 0;
        pct_noway = 0;
        pct_snoop = 0;
        pct_nr    = 0;
        pct_ret   = 100;
      end
      // snoops of one passthru line that keeps being released and requested again
      SC_SNOOP_RELEASE: begin
        pct_disp  = 30;
        pct_stall = 0;
        pct_hold  = 0;
        pct_noway = 0;
        pct_snoop = 40;
        pct_nr    = 0;
        hot_lines = 1;
      end
      default: ;
    endcase
    reset_model();
    drive_idle();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    bound = num_reqs * 20 + 20000;
    while (((completed < num_reqs) || snoop_pending) && (cycle < bound)) begin
      @(posedge clk);
      step();
      if ((sc == SC_RESET) && !reset_done && (cycle == 1500)) begin
        reset_done = 1'b1;
        rst_n <= 1'b0;
        drive_idle();
        repeat (2) @(posedge clk);
        reset_model();
        rst_n <= 1'b1;
      end
      if (cycle - last_progress > WATCHDOG) begin
        fail("no progress, watchdog expired");
        break;
      end
    end
    repeat (200) begin
      @(posedge clk);
      step();
    end
    if (completed != num_reqs)
      fail($sformatf("%0d of %0d requests completed", completed, num_reqs));
    if (sched_regs_region_busy != '0) fail("region busy after drain");
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int v = 0; v < NUM_WAYS; v++) begin
        if (way_pin[s][v] != PIN_NONE)
          fail($sformatf("way %0d/%0d still pinned after drain", s, v));
      end
    end
    foreach (line_order[i]) begin
      if (line_order[i].size() != 0) fail($sformatf("line %0d still has queued requests", i));
    end
    if (sc == SC_HOT) begin
      real rate = real'(issue_count - 1) / real'(last_issue - first_issue);
      $display("  hot line issue rate %0.3f ops/cycle", rate);
      if (rate < 0.95) fail("hot line issue rate below 0.95");
    end
    if ((sc == SC_SNOOP || sc == SC_DEEP_SNOOP) && snoop_max > 24)
      fail($sformatf("snoop answered after %0d cycles", snoop_max));
    $write("  cover:");
    for (int i = 0; i < NUM_CV; i++) begin
      cover_e cv = cover_e'(i);
      $write(" %s=%0d", cv.name(), cov[i]);
      if (cover_needed(sc, cv) && (cov[i] == 0)) begin
        fail($sformatf("%s never happened", cv.name()));
      end
    end
    $write("\n");
    $display(
        "%s scenario %s seed %0d: %0d requests, %0d merged, %0d snoops, max snoop answer %0d cycles, %0d cycles",
        (errors == errors_before) ? "PASS" : "FAIL", sc.name(), seed, completed, merged,
        snoop_count, snoop_max, cycle);
  endtask

  initial begin
    automatic int passed = 0;
    automatic int failed = 0;
    automatic int seeds[3] = '{1, 7, 42};
    automatic
    scenario_e
    scs[8] = '{
        SC_MIXED,
        SC_HOT,
        SC_SNOOP,
        SC_PASSTHRU,
        SC_RESET,
        SC_DEEP_SNOOP,
        SC_FILL_STREAM,
        SC_SNOOP_RELEASE
    };
    errors = 0;
    drive_idle();
    foreach (scs[s]) begin
      foreach (seeds[k]) begin
        automatic int errs_before = errors;
        run_scenario(scs[s], seeds[k] + s * 1000);
        if (errors == errs_before) passed++;
        else failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit test failed");
    $finish;
  end

endmodule
