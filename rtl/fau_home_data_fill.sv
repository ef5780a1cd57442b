module fau_home_data_fill
  import fau_home_pkg::*;
#(
    parameter int unsigned SLOTS = 3,
    parameter int unsigned CMD_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic home_ready,

    // fill commands from the line table
    input  logic            table_data_fill_valid,
    input  home_fill_cmd_t  table_data_fill,
    output logic            data_table_fill_ready,
    output logic            data_table_fill_done_valid,
    output home_fill_done_t data_table_fill_done,

    // source reads, granted by the data path
    output logic                   fill_ram_rd_valid,
    output logic                   fill_ram_rd_wbuf,
    output logic [ HOME_LTE_W-1:0] fill_ram_rd_lte,
    output logic [HOME_WBUF_W-1:0] fill_ram_rd_slot,
    output logic                   fill_ram_rd_beat,
    input  logic                   ram_fill_rd_ready,
    input  logic [HOME_BEAT_W-1:0] fb_fill_rdata,
    input  logic [HOME_BEAT_W-1:0] wbuf_fill_rdata,

    // fill channel
    output logic                         home_agent_fill_valid,
    output home_fill_t                   home_agent_fill,
    input  logic       [HOME_AGENTS-1:0] agent_home_fill_ready,

    input logic [HOME_AGENTS-1:0] agent_home_ready,
    input logic [HOME_AGENTS-1:0] ingress_sweep_mask
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);

  typedef enum logic [2:0] {
    FILL_FREE  = 3'd0,
    FILL_LOAD  = 3'd1,
    FILL_BEAT0 = 3'd2,
    FILL_BEAT1 = 3'd3,
    FILL_DONE  = 3'd4
  } fill_state_e;

  logic                                              cmd_valid;
  home_fill_cmd_t                                    cmd;
  logic                                              cmd_pop;
  logic                                              queue_valid;
  home_fill_cmd_t                                    queue_head;

  fill_state_e                                       slot_state_q    [SLOTS];
  fill_state_e                                       slot_state_d    [SLOTS];
  home_fill_cmd_t                                    slot_cmd_q      [SLOTS];
  logic           [      SLOTS-1:0]                  slot_dropped_q;
  logic           [      SLOTS-1:0]                  slot_dropped_d;
  logic           [      SLOTS-1:0][HOME_BEAT_W-1:0] slot_beat0_q;
  logic           [      SLOTS-1:0][HOME_BEAT_W-1:0] slot_beat1_q;
  logic           [      SLOTS-1:0]                  slot_update;
  logic           [      SLOTS-1:0][      SLOTS-1:0] older_q;
  logic           [      SLOTS-1:0]                  slot_waiting;

  // loader
  logic                                              loading_q;
  logic           [     SLOT_W-1:0]                  load_slot_q;
  logic           [      SLOTS-1:0]                  slot_free;
  logic                                              free_found;
  logic           [     SLOT_W-1:0]                  free_slot;
  logic                                              rd_take;
  logic                                              capture_valid_q;
  logic           [     SLOT_W-1:0]                  capture_slot_q;
  logic                                              capture_beat_q;
  logic                                              capture_wbuf_q;
  logic           [HOME_BEAT_W-1:0]                  capture_data;

  // sender
  logic           [      SLOTS-1:0]                  slot_live_q;
  logic           [HOME_AGENTS-1:0]                  agent_open;
  logic           [      SLOTS-1:0]                  beat0_ready;
  logic           [      SLOTS-1:0]                  beat0_gnt;
  logic                                              beat1_found;
  logic           [     SLOT_W-1:0]                  beat1_slot;
  logic                                              send_found;
  logic           [     SLOT_W-1:0]                  send_slot;
  logic                                              send_beat;
  logic                                              fill_take;

  // done reports
  logic                                              done_found;
  logic           [     SLOT_W-1:0]                  done_slot;

  // command queue, bypassed when empty
  fau_fifo #(
      .DEPTH(CMD_DEPTH),
      .WIDTH($bits(home_fill_cmd_t))
  ) u_cmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(table_data_fill_valid && (queue_valid || !cmd_pop)),
      .push_ready(data_table_fill_ready),
      .push_data (table_data_fill),
      .pop_valid (queue_valid),
      .pop_ready (cmd_pop && queue_valid),
      .pop_data  (queue_head),
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign cmd_valid = queue_valid || table_data_fill_valid;
  assign cmd       = queue_valid ? queue_head : table_data_fill;

  // beat 0 waits for every older fill of its agent to keep each agent's fills in command order
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_free[s]    = (slot_state_q[s] == FILL_FREE);
      slot_waiting[s] = (slot_state_q[s] == FILL_LOAD) || (slot_state_q[s] == FILL_BEAT0);
    end
    for (int s = 0; s < SLOTS; s++) begin
      beat0_ready[s] = (slot_state_q[s] == FILL_BEAT0) && slot_live_q[s] && !slot_dropped_q[s];
      for (int t = 0; t < SLOTS; t++) begin
        if (older_q[t][s] && slot_waiting[t] && (slot_cmd_q[t].agent == slot_cmd_q[s].agent)) begin
          beat0_ready[s] = 1'b0;
        end
      end
    end
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        free_found = 1'b1;
        free_slot  = SLOT_W'(s);
      end
    end
  end

  // loader, beat 0 of the queue head and then beat 1 of the same slot
  assign fill_ram_rd_valid = loading_q || (cmd_valid && free_found);
  assign fill_ram_rd_wbuf  = loading_q ? slot_cmd_q[load_slot_q].from_wbuf : cmd.from_wbuf;
  assign fill_ram_rd_lte   = loading_q ? slot_cmd_q[load_slot_q].lte : cmd.lte;
  assign fill_ram_rd_slot  = loading_q ? slot_cmd_q[load_slot_q].slot : cmd.slot;
  assign fill_ram_rd_beat  = loading_q;
  assign rd_take           = fill_ram_rd_valid && ram_fill_rd_ready;
  assign cmd_pop           = rd_take && !loading_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading_q       <= 1'b0;
      load_slot_q     <= '0;
      capture_valid_q <= 1'b0;
      capture_slot_q  <= '0;
      capture_beat_q  <= 1'b0;
      capture_wbuf_q  <= 1'b0;
      older_q         <= '0;
    end else begin
      if (cmd_pop) begin
        for (int t = 0; t < SLOTS; t++) begin
          older_q[t][free_slot] <= !slot_free[t];
          older_q[free_slot][t] <= 1'b0;
        end
      end
      capture_valid_q <= rd_take;
      if (rd_take) begin
        loading_q      <= !loading_q;
        capture_slot_q <= loading_q ? load_slot_q : free_slot;
        capture_beat_q <= loading_q;
        capture_wbuf_q <= fill_ram_rd_wbuf;
      end
      if (cmd_pop) load_slot_q <= free_slot;
    end
  end

  // The agent ready of each slot is registered from the port here instead of being looked up
  // in the registered copy of ingress, because that copy fans out to every unit and is too slow
  // for the fill channel. Both give the ready of the cycle before.
  // An agent still in the sweep mask has been reset since any fill now waiting here was
  // decided, because the table decides no fill for such an agent, so its fills are dropped too.
  // This catches a fill that waited in a queue through a short agent reset.
  assign agent_open = agent_home_ready & ~ingress_sweep_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_live_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_live_q[s] <= (cmd_pop && (free_slot == SLOT_W'(s))) ? agent_open[cmd.agent] :
            agent_open[slot_cmd_q[s].agent];
      end
    end
  end

  assign capture_data = capture_wbuf_q ? wbuf_fill_rdata : fb_fill_rdata;

  always_ff @(posedge clk) begin
    if (cmd_pop) slot_cmd_q[free_slot] <= cmd;
    if (capture_valid_q && !capture_beat_q) slot_beat0_q[capture_slot_q] <= capture_data;
    if (capture_valid_q && capture_beat_q) slot_beat1_q[capture_slot_q] <= capture_data;
  end

  // sender, a fill with beat 0 taken keeps the channel until beat 1 is taken
  always_comb begin
    beat1_found = 1'b0;
    beat1_slot  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state_q[s] == FILL_BEAT1) begin
        beat1_found = 1'b1;
        beat1_slot  = SLOT_W'(s);
      end
    end
  end

  fau_rr_arb #(
      .N(SLOTS)
  ) u_send_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (beat0_ready),
      .advance(!beat1_found),
      .gnt    (beat0_gnt)
  );

  always_comb begin
    send_found = beat1_found || (beat0_ready != '0);
    send_slot  = beat1_slot;
    send_beat  = beat1_found;
    if (!beat1_found) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (beat0_gnt[s]) send_slot = SLOT_W'(s);
      end
    end
  end

  assign home_agent_fill_valid = home_ready && send_found && slot_live_q[send_slot];
  assign home_agent_fill.agent = slot_cmd_q[send_slot].agent;
  assign home_agent_fill.trk = slot_cmd_q[send_slot].trk;
  assign home_agent_fill.beat = send_beat;
  assign home_agent_fill.grant = slot_cmd_q[send_slot].grant;
  assign home_agent_fill.data = send_beat ? slot_beat1_q[send_slot] : slot_beat0_q[send_slot];
  assign fill_take = home_agent_fill_valid && agent_home_fill_ready[home_agent_fill.agent];

  // done reports, one a cycle
  always_comb begin
    done_found = 1'b0;
    done_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_state_q[s] == FILL_DONE) begin
        done_found = 1'b1;
        done_slot  = SLOT_W'(s);
      end
    end
  end

  assign data_table_fill_done_valid   = done_found;
  assign data_table_fill_done.lte     = slot_cmd_q[done_slot].lte;
  assign data_table_fill_done.dropped = slot_dropped_q[done_slot];

  // slot states
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_state_d[s]   = slot_state_q[s];
      slot_dropped_d[s] = slot_dropped_q[s];
      unique case (slot_state_q[s])
        FILL_FREE: begin
          if (cmd_pop && (free_slot == SLOT_W'(s))) begin
            slot_state_d[s]   = FILL_LOAD;
            slot_dropped_d[s] = 1'b0;
          end
        end
        FILL_LOAD: begin
          if (!slot_live_q[s]) slot_dropped_d[s] = 1'b1;
          if (rd_take && loading_q && (load_slot_q == SLOT_W'(s))) slot_state_d[s] = FILL_BEAT0;
        end
        FILL_BEAT0, FILL_BEAT1: begin
          if (!slot_live_q[s] || slot_dropped_q[s]) begin
            slot_state_d[s]   = FILL_DONE;
            slot_dropped_d[s] = 1'b1;
          end else if (fill_take && (send_slot == SLOT_W'(s))) begin
            slot_state_d[s] = (slot_state_q[s] == FILL_BEAT0) ? FILL_BEAT1 : FILL_DONE;
          end
        end
        FILL_DONE: begin
          if (done_slot == SLOT_W'(s)) slot_state_d[s] = FILL_FREE;
        end
        default: slot_state_d[s] = FILL_FREE;
      endcase
      slot_update[s] = (slot_state_d[s] != slot_state_q[s]) ||
          (slot_dropped_d[s] != slot_dropped_q[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) slot_state_q[s] <= FILL_FREE;
      slot_dropped_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_update[s]) begin
          slot_state_q[s]   <= slot_state_d[s];
          slot_dropped_q[s] <= slot_dropped_d[s];
        end
      end
    end
  end

endmodule
