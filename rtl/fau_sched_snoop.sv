module fau_sched_snoop
  import fau_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               agent_sched_snoop_valid,
    output logic               snoop_idle,
    input  logic [ LINE_W-1:0] snoop_line,
    input  logic [NUM_LTE-1:0] snoop_match,

    input logic [NUM_LTE-1:0] lte_lookup,
    input logic [NUM_LTE-1:0] lte_ready,
    input logic [NUM_LTE-1:0] lte_closing,

    output logic                 snoop_lookup_valid,
    output logic [    LTE_W-1:0] snoop_lookup_lte,
    output logic                 snoop_alloc,
    output logic                 snoop_stop_valid,
    output logic [    LTE_W-1:0] snoop_stop_lte,
    output logic [    WAY_W-1:0] snoop_stop_way,
    output logic                 snoop_end_valid,
    output logic                 snoop_end_hit,
    output logic [    LTE_W-1:0] snoop_end_lte,
    output logic [  NUM_LTE-1:0] snoop_pin,
    output logic [NUM_BANKS-1:0] snoop_bank_hold,

    // verilator lint_off UNUSEDSIGNAL
    input logic            store_sched_lookup_res_valid,
    input fau_lookup_res_t store_sched_lookup_res,

    input logic                              i_valid,
    input fau_issue_t                        i_issue,
    // verilator lint_on UNUSEDSIGNAL
    input fau_alu_occ_t [ALU_OCC_STAGES-1:0] alu_occ,

    output logic         sched_store_snoop_valid,
    output fau_lte_loc_t sched_store_snoop,
    input  logic         store_sched_snoop_done,
    output logic         sched_agent_snoop_res_valid,
    output fau_snp_res_e sched_agent_snoop_res
);

  localparam logic [LTE_W-1:0] RESERVED = LTE_W'(NUM_LTE - 1);

  typedef enum logic [2:0] {
    SN_IDLE,
    SN_ACT,
    SN_LOOK,
    SN_RES,
    SN_STOP,
    SN_DRAIN,
    SN_DATA
  } snoop_state_e;

  snoop_state_e                 state_q;
  snoop_state_e                 state_d;
  logic         [    LTE_W-1:0] target_q;
  logic         [    LTE_W-1:0] target_d;
  logic         [    WAY_W-1:0] way_q;
  logic         [  NUM_LTE-1:0] hit_vec;
  logic         [    LTE_W-1:0] hit_lte;
  logic                         res_snoop;
  fau_loc_t                     loc;
  logic                         drained;
  logic         [NUM_BANKS-1:0] bank_hold_d;
  logic         [NUM_BANKS-1:0] bank_hold_q;

  assign hit_vec   = snoop_match & ~(NUM_LTE'(1) << RESERVED);
  assign hit_lte   = fau_first_lte(hit_vec);
  assign res_snoop = store_sched_lookup_res_valid && (store_sched_lookup_res.kind == LK_SNOOP);
  assign loc.set   = fau_set_of(snoop_line);
  assign loc.way   = way_q;

  // drain by entry and by location
  always_comb begin
    drained = !(i_valid && ((i_issue.lte == target_q) || (i_issue.loc == loc)));
    for (int s = 0; s < ALU_OCC_STAGES; s++) begin
      if (alu_occ[s].valid && ((alu_occ[s].lte == target_q) || (alu_occ[s].loc == loc))) begin
        drained = 1'b0;
      end
    end
  end

  always_comb begin
    state_d                     = state_q;
    target_d                    = target_q;
    snoop_lookup_valid          = 1'b0;
    snoop_lookup_lte            = target_q;
    snoop_alloc                 = 1'b0;
    snoop_stop_valid            = 1'b0;
    snoop_end_valid             = 1'b0;
    snoop_end_hit               = 1'b0;
    sched_store_snoop_valid     = 1'b0;
    sched_agent_snoop_res_valid = 1'b0;
    sched_agent_snoop_res       = SNP_MISS;
    unique case (state_q)
      SN_IDLE: begin
        if (agent_sched_snoop_valid) state_d = SN_ACT;
      end

      // an entry still waiting for its own lookup result goes first, and a
      // closing entry is left to retire or release
      SN_ACT: begin
        if (hit_vec != '0) begin
          target_d = hit_lte;
          if (!lte_lookup[hit_lte] && !lte_closing[hit_lte]) begin
            snoop_lookup_valid = 1'b1;
            snoop_lookup_lte   = hit_lte;
            state_d            = SN_RES;
          end
        end else begin
          target_d           = RESERVED;
          snoop_alloc        = 1'b1;
          snoop_lookup_valid = 1'b1;
          snoop_lookup_lte   = RESERVED;
          state_d            = SN_RES;
        end
      end

      SN_LOOK: begin
        snoop_lookup_valid = 1'b1;
        state_d            = SN_RES;
      end

      SN_RES: begin
        if (res_snoop) begin
          if (store_sched_lookup_res.hit) begin
            state_d = SN_STOP;
          end else if (store_sched_lookup_res.evicting) begin
            state_d = SN_LOOK;
          end else begin
            sched_agent_snoop_res_valid = 1'b1;
            snoop_end_valid             = 1'b1;
            state_d                     = SN_IDLE;
          end
        end
      end

      SN_STOP: begin
        if ((target_q == RESERVED) || lte_ready[target_q]) begin
          snoop_stop_valid = 1'b1;
          state_d          = SN_DRAIN;
        end
      end

      SN_DRAIN: begin
        if (drained) begin
          sched_store_snoop_valid     = 1'b1;
          sched_agent_snoop_res_valid = 1'b1;
          sched_agent_snoop_res       = SNP_HIT;
          state_d                     = SN_DATA;
        end
      end

      SN_DATA: begin
        if (store_sched_snoop_done) begin
          snoop_end_valid = 1'b1;
          snoop_end_hit   = 1'b1;
          state_d         = SN_IDLE;
        end
      end

      default: state_d = SN_IDLE;
    endcase
  end

  // The snooped line's banks take no new op while the snoop is open. ALU writes
  // outrank the snoop read, so a hot row in one of these banks would otherwise
  // hold off the drain and the read-out past the snoop budget.
  always_comb begin
    bank_hold_d = '0;
    for (int wordpair = 0; wordpair < WORDPAIRS; wordpair++) begin
      bank_hold_d[fau_bank_of(loc, 2'(wordpair)).bank] = (state_d != SN_IDLE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= SN_IDLE;
      target_q    <= '0;
      way_q       <= '0;
      bank_hold_q <= '0;
    end else begin
      state_q     <= state_d;
      target_q    <= target_d;
      bank_hold_q <= bank_hold_d;
      if (res_snoop && store_sched_lookup_res.hit) way_q <= store_sched_lookup_res.way;
    end
  end

  assign snoop_idle = (state_q == SN_IDLE);
  assign snoop_stop_lte = target_q;
  assign snoop_stop_way = way_q;
  assign snoop_end_lte = target_q;
  assign snoop_bank_hold = bank_hold_q;
  assign sched_store_snoop.lte = target_q;
  assign sched_store_snoop.loc = loc;

  always_comb begin
    snoop_pin = '0;
    if (state_q == SN_ACT) snoop_pin = hit_vec;
    else if (state_q != SN_IDLE) snoop_pin[target_q] = 1'b1;
  end

endmodule
