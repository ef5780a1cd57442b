module fau_home_data_fill_equiv
  import fau_home_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   home_ready,
    input logic                   table_data_fill_valid,
    input home_fill_cmd_t         table_data_fill,
    input logic                   ram_fill_rd_ready,
    input logic [HOME_BEAT_W-1:0] fb_fill_rdata,
    input logic [HOME_BEAT_W-1:0] wbuf_fill_rdata,
    input logic [HOME_AGENTS-1:0] agent_home_fill_ready,
    input logic [HOME_AGENTS-1:0] agent_home_ready,
    input logic [HOME_AGENTS-1:0] ingress_sweep_mask
);

  localparam int unsigned SLOTS = 3;
  localparam int unsigned DEPTH = 2;

  logic                   design_fill_ready;
  logic                   mutant_fill_ready;
  logic                   design_done_valid;
  logic                   mutant_done_valid;
  home_fill_done_t        design_done;
  home_fill_done_t        mutant_done;
  logic                   design_rd_valid;
  logic                   mutant_rd_valid;
  logic                   design_rd_wbuf;
  logic                   mutant_rd_wbuf;
  logic [ HOME_LTE_W-1:0] design_rd_lte;
  logic [ HOME_LTE_W-1:0] mutant_rd_lte;
  logic [HOME_WBUF_W-1:0] design_rd_slot;
  logic [HOME_WBUF_W-1:0] mutant_rd_slot;
  logic                   design_rd_beat;
  logic                   mutant_rd_beat;
  logic                   design_fill_valid;
  logic                   mutant_fill_valid;
  home_fill_t             design_fill;
  home_fill_t             mutant_fill;
  logic                   started_q = 1'b0;
  logic [            1:0] since_reset_q = '0;

  fau_home_data_fill u_design (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .home_ready                (home_ready),
      .table_data_fill_valid     (table_data_fill_valid),
      .table_data_fill           (table_data_fill),
      .data_table_fill_ready     (design_fill_ready),
      .data_table_fill_done_valid(design_done_valid),
      .data_table_fill_done      (design_done),
      .fill_ram_rd_valid         (design_rd_valid),
      .fill_ram_rd_wbuf          (design_rd_wbuf),
      .fill_ram_rd_lte           (design_rd_lte),
      .fill_ram_rd_slot          (design_rd_slot),
      .fill_ram_rd_beat          (design_rd_beat),
      .ram_fill_rd_ready         (ram_fill_rd_ready),
      .fb_fill_rdata             (fb_fill_rdata),
      .wbuf_fill_rdata           (wbuf_fill_rdata),
      .home_agent_fill_valid     (design_fill_valid),
      .home_agent_fill           (design_fill),
      .agent_home_fill_ready     (agent_home_fill_ready),
      .agent_home_ready          (agent_home_ready),
      .ingress_sweep_mask        (ingress_sweep_mask)
  );

  fau_home_data_fill_mutant u_mutant (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .home_ready                (home_ready),
      .table_data_fill_valid     (table_data_fill_valid),
      .table_data_fill           (table_data_fill),
      .data_table_fill_ready     (mutant_fill_ready),
      .data_table_fill_done_valid(mutant_done_valid),
      .data_table_fill_done      (mutant_done),
      .fill_ram_rd_valid         (mutant_rd_valid),
      .fill_ram_rd_wbuf          (mutant_rd_wbuf),
      .fill_ram_rd_lte           (mutant_rd_lte),
      .fill_ram_rd_slot          (mutant_rd_slot),
      .fill_ram_rd_beat          (mutant_rd_beat),
      .ram_fill_rd_ready         (ram_fill_rd_ready),
      .fb_fill_rdata             (fb_fill_rdata),
      .wbuf_fill_rdata           (wbuf_fill_rdata),
      .home_agent_fill_valid     (mutant_fill_valid),
      .home_agent_fill           (mutant_fill),
      .agent_home_fill_ready     (agent_home_fill_ready),
      .agent_home_ready          (agent_home_ready),
      .ingress_sweep_mask        (ingress_sweep_mask)
  );

  // reset in the first cycle, free afterwards
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset_q <= '0;
    else if (since_reset_q != 2'd3) since_reset_q <= since_reset_q + 2'd1;
  end

  // a beat counts once it has been captured for the slot's current command, because neither
  // copy resets the beat registers (slot states 0 free, 1 load, 2 beat 0, 3 beat 1)
  function automatic logic beat0_held(int s);
    return (u_design.slot_state_q[s] == 3'd1 || u_design.slot_state_q[s] == 3'd2 ||
            u_design.slot_state_q[s] == 3'd3) &&
        !(u_design.capture_valid_q && u_design.capture_slot_q == 2'(s) && !u_design.capture_beat_q);
  endfunction

  function automatic logic beat1_held(int s);
    return (u_design.slot_state_q[s] == 3'd2 || u_design.slot_state_q[s] == 3'd3) &&
        !(u_design.capture_valid_q && u_design.capture_slot_q == 2'(s) && u_design.capture_beat_q);
  endfunction

  // the copies may differ only in the capture flag of the first cycle after a reset
  logic same;

  always_comb begin
    same = (u_design.loading_q == u_mutant.loading_q) &&
        (u_design.load_slot_q == u_mutant.load_slot_q) &&
        (u_design.capture_slot_q == u_mutant.capture_slot_q) &&
        (u_design.capture_beat_q == u_mutant.capture_beat_q) &&
        (u_design.capture_wbuf_q == u_mutant.capture_wbuf_q) &&
        (u_design.older_q == u_mutant.older_q) &&
        (u_design.u_send_arb.mask_q == u_mutant.u_send_arb.mask_q) &&
        (u_design.u_cmd_fifo.wr_ptr_q == u_mutant.u_cmd_fifo.wr_ptr_q) &&
        (u_design.u_cmd_fifo.rd_ptr_q == u_mutant.u_cmd_fifo.rd_ptr_q) &&
        (u_design.u_cmd_fifo.count_q == u_mutant.u_cmd_fifo.count_q);
    for (int i = 0; i < DEPTH; i++) begin
      if (2'((i + DEPTH - int'(u_design.u_cmd_fifo.rd_ptr_q)) % DEPTH) < u_design.u_cmd_fifo.count_q)
        same = same && (u_design.u_cmd_fifo.mem_q[i] == u_mutant.u_cmd_fifo.mem_q[i]);
    end
    for (int s = 0; s < SLOTS; s++) begin
      same = same && (u_design.slot_state_q[s] == u_mutant.slot_state_q[s]);
      if (u_design.slot_state_q[s] != 3'd0) begin
        same = same && (u_design.slot_cmd_q[s] == u_mutant.slot_cmd_q[s]);
        same = same && (u_design.slot_dropped_q[s] == u_mutant.slot_dropped_q[s]);
      end
      if (beat0_held(s)) same = same && (u_design.slot_beat0_q[s] == u_mutant.slot_beat0_q[s]);
      if (beat1_held(s)) same = same && (u_design.slot_beat1_q[s] == u_mutant.slot_beat1_q[s]);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (same);
      if (since_reset_q != 2'd0) assert (u_design.capture_valid_q == u_mutant.capture_valid_q);
    end
  end

  // lemmas that keep the induction to reachable states
  always_comb begin
    if (rst_n) begin
      if (since_reset_q == 2'd0) begin
        assert (!u_design.loading_q && !u_design.capture_valid_q);
        assert (u_design.capture_slot_q == '0 && !u_design.capture_beat_q);
        assert (u_design.u_cmd_fifo.count_q == '0);
        for (int s = 0; s < SLOTS; s++) assert (u_design.slot_state_q[s] == 3'd0);
      end
      assert (u_design.u_cmd_fifo.count_q <= 2'(DEPTH));
      assert (1'(u_design.u_cmd_fifo.wr_ptr_q - u_design.u_cmd_fifo.rd_ptr_q) ==
              u_design.u_cmd_fifo.count_q[0]);
      for (int s = 0; s < SLOTS; s++) assert (u_design.slot_state_q[s] <= 3'd4);
      assert (u_design.load_slot_q < 2'(SLOTS) && u_design.capture_slot_q < 2'(SLOTS));
      if (u_design.loading_q) assert (u_design.slot_state_q[u_design.load_slot_q] == 3'd1);
    end
  end

  // every output, data while its valid is high
  always_comb begin
    if (rst_n) begin
      assert (design_fill_ready == mutant_fill_ready);
      assert (design_done_valid == mutant_done_valid);
      if (design_done_valid) assert (design_done == mutant_done);
      assert (design_rd_valid == mutant_rd_valid);
      if (design_rd_valid) begin
        assert (design_rd_wbuf == mutant_rd_wbuf);
        assert (design_rd_lte == mutant_rd_lte);
        assert (design_rd_slot == mutant_rd_slot);
        assert (design_rd_beat == mutant_rd_beat);
      end
      assert (design_fill_valid == mutant_fill_valid);
      if (design_fill_valid) assert (design_fill == mutant_fill);
    end
  end

endmodule
