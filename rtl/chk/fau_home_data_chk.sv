module fau_home_data_chk
  import fau_home_pkg::*;
#(
    parameter int unsigned COPY_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic home_ready,

    // whole channels come in and only some fields are checked here
    // verilator lint_off UNUSEDSIGNAL
    input logic         ingress_data_wb_valid,
    input home_wb_t     ingress_data_wb,
    input logic         data_ingress_wb_ready,
    input logic         data_table_wb_valid,
    input home_wb_hdr_t data_table_wb,
    input logic         table_data_wb_ready,

    input logic          snoop_data_beat_valid,
    input home_fb_beat_t snoop_data_beat,
    input logic          data_snoop_beat_ready,
    input logic          mem_data_beat_valid,
    input home_fb_beat_t mem_data_beat,
    input logic          data_mem_beat_ready,

    input logic            table_data_fill_valid,
    input home_fill_cmd_t  table_data_fill,
    input logic            data_table_fill_ready,
    input logic            data_table_fill_done_valid,
    input home_fill_done_t data_table_fill_done,

    input logic                              table_data_copy_valid,
    input logic            [ HOME_LTE_W-1:0] table_data_copy_lte,
    input logic                              data_table_copy_ready,
    input logic                              data_table_copy_done_valid,
    input home_copy_done_t                   data_table_copy_done,
    input logic                              table_data_release_valid,
    input logic            [HOME_WBUF_W-1:0] table_data_release_slot,

    input logic                            mem_data_wbuf_rd_valid,
    input home_wbuf_rd_t                   mem_data_wbuf_rd,
    input logic                            data_mem_wbuf_rd_ready,
    input logic                            data_mem_wbuf_rdata_valid,
    input logic          [HOME_BEAT_W-1:0] data_mem_wbuf_rdata,
    input logic                            mem_data_wbuf_release_valid,
    input logic          [HOME_WBUF_W-1:0] mem_data_wbuf_release_slot,

    input logic                         home_agent_fill_valid,
    input home_fill_t                   home_agent_fill,
    input logic       [HOME_AGENTS-1:0] agent_home_fill_ready,

    input logic [HOME_AGENTS-1:0] agent_home_ready,

    input logic [       HOME_WBUF_LINES-1:0] slot_busy_q,
    input logic [       HOME_WBUF_LINES-1:0] slot_set,
    input logic                              copy_capture_valid_q,
    input logic [$clog2(COPY_DEPTH + 1)-1:0] copy_write_count
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned FB_DEPTH = 2 * HOME_LTE;
  localparam int unsigned WBUF_DEPTH = 2 * HOME_WBUF_LINES;
  localparam int unsigned HDR_DEPTH = 2;

  typedef struct packed {
    logic [HOME_AGENT_W-1:0] agent;
    logic [HOME_LINE_W-1:0]  line;
    logic [HOME_BEAT_W-1:0]  beat0;
    logic [HOME_BEAT_W-1:0]  beat1;
  } hdr_expect_t;

  logic                              wb_take;
  logic                              hdr_take;
  logic                              mem_beat_take;
  logic                              snoop_beat_take;
  logic                              fill_cmd_take;
  logic                              fill_take;
  logic                              copy_take;
  logic                              mem_rd_take;

  // shadow copies of both buffers, written from the inputs
  logic           [ HOME_BEAT_W-1:0] fb_shadow_q     [  FB_DEPTH];
  logic           [ HOME_BEAT_W-1:0] wbuf_shadow_q   [WBUF_DEPTH];
  logic           [ HOME_BEAT_W-1:0] rdata_expect_q;

  // write-back being received
  logic                              wb_open_q;
  logic           [HOME_AGENT_W-1:0] wb_agent_q;
  logic           [ HOME_LINE_W-1:0] wb_line_q;
  logic           [ HOME_BEAT_W-1:0] wb_beat0_q;
  logic           [ HOME_AGENTS-1:0] agent_ready_q;
  hdr_expect_t                       hdr_q           [ HDR_DEPTH];
  logic           [             1:0] hdr_count_q;
  logic                              hdr_push;
  hdr_expect_t                       hdr_new;

  // fills and copies in flight, by line table entry
  logic           [    HOME_LTE-1:0] fill_open_q;
  home_fill_cmd_t                    fill_cmd_q      [  HOME_LTE];
  logic           [    HOME_LTE-1:0] copy_open_q;
  logic                              fill_second_q;
  logic           [HOME_AGENT_W-1:0] fill_agent_q;
  logic           [  HOME_TRK_W-1:0] fill_trk_q;
  logic           [    HOME_LTE-1:0] fill_match;
  logic           [  HOME_LTE_W-1:0] fill_lte;
  logic           [ HOME_BEAT_W-1:0] fill_expect;
  logic           [    HOME_LTE-1:0] fill_started_q;
  logic           [            31:0] fill_seq_q      [  HOME_LTE];
  logic           [            31:0] fill_count_q;
  logic                              fill_overtakes;

  assign wb_take         = ingress_data_wb_valid && data_ingress_wb_ready;
  assign hdr_take        = data_table_wb_valid && table_data_wb_ready;
  assign mem_beat_take   = mem_data_beat_valid && data_mem_beat_ready;
  assign snoop_beat_take = snoop_data_beat_valid && data_snoop_beat_ready;
  assign fill_cmd_take   = table_data_fill_valid && data_table_fill_ready;
  assign fill_take       = home_agent_fill_valid && agent_home_fill_ready[home_agent_fill.agent];
  assign copy_take       = table_data_copy_valid && data_table_copy_ready;
  assign mem_rd_take     = mem_data_wbuf_rd_valid && data_mem_wbuf_rd_ready;

  // headers expected in the order their beat 1 was taken
  assign hdr_push        = wb_take && ingress_data_wb.beat;
  assign hdr_new.agent   = wb_agent_q;
  assign hdr_new.line    = wb_line_q;
  assign hdr_new.beat0   = wb_beat0_q;
  assign hdr_new.beat1   = ingress_data_wb.data;

  always_ff @(posedge clk) begin
    if (mem_beat_take) fb_shadow_q[{mem_data_beat.lte, mem_data_beat.beat}] <= mem_data_beat.data;
    if (snoop_beat_take) begin
      fb_shadow_q[{snoop_data_beat.lte, snoop_data_beat.beat}] <= snoop_data_beat.data;
    end
    if (mem_rd_take)
      rdata_expect_q <= wbuf_shadow_q[{mem_data_wbuf_rd.slot, mem_data_wbuf_rd.beat}];
    if (wb_take && !ingress_data_wb.beat) begin
      wb_agent_q <= ingress_data_wb.agent;
      wb_line_q  <= ingress_data_wb.line;
      wb_beat0_q <= ingress_data_wb.data;
    end
    if (hdr_take) hdr_q[0] <= hdr_q[1];
    if (hdr_push) hdr_q[32'(hdr_count_q)-32'(hdr_take)] <= hdr_new;
    if (data_table_copy_done_valid) begin
      wbuf_shadow_q[{
        data_table_copy_done.slot, 1'b0
      }] <= fb_shadow_q[{
        data_table_copy_done.lte, 1'b0
      }];
      wbuf_shadow_q[{
        data_table_copy_done.slot, 1'b1
      }] <= fb_shadow_q[{
        data_table_copy_done.lte, 1'b1
      }];
    end
    if (hdr_take) begin
      wbuf_shadow_q[{data_table_wb.slot, 1'b0}] <= hdr_q[0].beat0;
      wbuf_shadow_q[{data_table_wb.slot, 1'b1}] <= hdr_q[0].beat1;
    end
    if (fill_cmd_take) begin
      fill_cmd_q[table_data_fill.lte] <= table_data_fill;
      fill_seq_q[table_data_fill.lte] <= fill_count_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agent_ready_q  <= '0;
      wb_open_q      <= 1'b0;
      hdr_count_q    <= '0;
      fill_open_q    <= '0;
      copy_open_q    <= '0;
      fill_second_q  <= 1'b0;
      fill_agent_q   <= '0;
      fill_trk_q     <= '0;
      fill_started_q <= '0;
      fill_count_q   <= '0;
    end else begin
      if (fill_cmd_take) begin
        fill_count_q <= fill_count_q + 1'b1;
        fill_started_q[table_data_fill.lte] <= 1'b0;
      end
      if (fill_take && !home_agent_fill.beat) fill_started_q[fill_lte] <= 1'b1;
      agent_ready_q <= agent_home_ready;
      if (wb_take) wb_open_q <= !ingress_data_wb.beat;
      if (hdr_push != hdr_take) hdr_count_q <= hdr_push ? hdr_count_q + 2'd1 : hdr_count_q - 2'd1;

      if (data_table_fill_done_valid) fill_open_q[data_table_fill_done.lte] <= 1'b0;
      if (fill_cmd_take) fill_open_q[table_data_fill.lte] <= 1'b1;
      if (data_table_copy_done_valid) copy_open_q[data_table_copy_done.lte] <= 1'b0;
      if (copy_take) copy_open_q[table_data_copy_lte] <= 1'b1;

      if (fill_second_q && !agent_ready_q[fill_agent_q]) fill_second_q <= 1'b0;
      if (fill_take) begin
        fill_second_q <= !home_agent_fill.beat;
        fill_agent_q  <= home_agent_fill.agent;
        fill_trk_q    <= home_agent_fill.trk;
      end
    end
  end

  // the fill on the channel belongs to exactly one open command
  always_comb begin
    fill_match = '0;
    fill_lte   = '0;
    for (int j = 0; j < HOME_LTE; j++) begin
      if (fill_open_q[j] && (fill_cmd_q[j].agent == home_agent_fill.agent)
          && (fill_cmd_q[j].trk == home_agent_fill.trk)) begin
        fill_match[j] = 1'b1;
        fill_lte      = HOME_LTE_W'(j);
      end
    end
    fill_overtakes = 1'b0;
    for (int j = 0; j < HOME_LTE; j++) begin
      if (fill_open_q[j] && !fill_started_q[j] && (fill_cmd_q[j].agent == home_agent_fill.agent)
          && (fill_seq_q[j] < fill_seq_q[fill_lte])) begin
        fill_overtakes = 1'b1;
      end
    end
    fill_expect = fill_cmd_q[fill_lte].from_wbuf ?
        wbuf_shadow_q[{fill_cmd_q[fill_lte].slot, home_agent_fill.beat}] :
        fb_shadow_q[{fill_lte, home_agent_fill.beat}];
  end

  // disable iff samples rst_n, which lint reports as a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET

  // fill buffer writers
  a_fb_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(mem_beat_take && snoop_beat_take));

  a_fb_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_data_beat_valid && snoop_data_beat_valid |-> mem_beat_take || snoop_beat_take);

  // write-back intake
  a_wb_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_set & slot_busy_q) == '0);

  a_wb_hdr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_table_wb_valid && !table_data_wb_ready |=> data_table_wb_valid && $stable(
      data_table_wb
  ));

  a_wb_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) wb_take |-> ingress_data_wb.beat == wb_open_q);

  a_wb_hdr_after_beat1 :
  assert property (@(posedge clk) disable iff (!rst_n) data_table_wb_valid == (hdr_count_q != '0));

  a_wb_hdr_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_table_wb_valid |-> data_table_wb.agent == hdr_q[0].agent &&
        data_table_wb.line == hdr_q[0].line && slot_busy_q[data_table_wb.slot]);

  a_wb_hdr_room :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_push |-> int'(hdr_count_q) < HDR_DEPTH);

  a_wb_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !home_ready |-> !data_ingress_wb_ready);

  // slot releases
  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_data_release_valid |-> slot_busy_q[table_data_release_slot]);

  a_mem_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_data_wbuf_release_valid |-> slot_busy_q[mem_data_wbuf_release_slot]);

  a_release_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_data_release_valid && mem_data_wbuf_release_valid |->
        table_data_release_slot != mem_data_wbuf_release_slot);

  // memory read-out
  a_rdata_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) data_mem_wbuf_rdata_valid == $past(
      mem_rd_take
  ));

  a_rdata_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_mem_wbuf_rdata_valid |-> data_mem_wbuf_rdata == rdata_expect_q);

  // fills
  a_fill_cmd_lte_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_cmd_take |-> !fill_open_q[table_data_fill.lte]);

  a_fill_done_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_table_fill_done_valid |-> fill_open_q[data_table_fill_done.lte]);

  a_fill_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_fill_valid |-> home_ready && agent_ready_q[home_agent_fill.agent]);

  a_fill_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) home_agent_fill_valid |-> $onehot(
      fill_match
  ));

  a_fill_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_fill_valid |-> home_agent_fill.grant == fill_cmd_q[fill_lte].grant &&
        home_agent_fill.data == fill_expect);

  a_fill_agent_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_fill_valid && !home_agent_fill.beat |-> !fill_overtakes);

  a_fill_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_fill_valid && !fill_second_q |-> !home_agent_fill.beat);

  a_fill_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_fill_valid && fill_second_q |-> home_agent_fill.beat &&
        home_agent_fill.agent == fill_agent_q && home_agent_fill.trk == fill_trk_q);

  // copies
  a_copy_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_capture_valid_q |-> int'(copy_write_count) < COPY_DEPTH);

  a_copy_lte_free :
  assert property (@(posedge clk) disable iff (!rst_n) copy_take |-> !copy_open_q[table_data_copy_lte]);

  a_copy_done_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_table_copy_done_valid |-> copy_open_q[data_table_copy_done.lte] &&
        slot_busy_q[data_table_copy_done.slot]);

  // verilator lint_on SYNCASYNCNET

endmodule

bind fau_home_data fau_home_data_chk #(
    .COPY_DEPTH(COPY_DEPTH)
) u_fau_home_data_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .home_ready                 (home_ready),
    .ingress_data_wb_valid      (ingress_data_wb_valid),
    .ingress_data_wb            (ingress_data_wb),
    .data_ingress_wb_ready      (data_ingress_wb_ready),
    .data_table_wb_valid        (data_table_wb_valid),
    .data_table_wb              (data_table_wb),
    .table_data_wb_ready        (table_data_wb_ready),
    .snoop_data_beat_valid      (snoop_data_beat_valid),
    .snoop_data_beat            (snoop_data_beat),
    .data_snoop_beat_ready      (data_snoop_beat_ready),
    .mem_data_beat_valid        (mem_data_beat_valid),
    .mem_data_beat              (mem_data_beat),
    .data_mem_beat_ready        (data_mem_beat_ready),
    .table_data_fill_valid      (table_data_fill_valid),
    .table_data_fill            (table_data_fill),
    .data_table_fill_ready      (data_table_fill_ready),
    .data_table_fill_done_valid (data_table_fill_done_valid),
    .data_table_fill_done       (data_table_fill_done),
    .table_data_copy_valid      (table_data_copy_valid),
    .table_data_copy_lte        (table_data_copy_lte),
    .data_table_copy_ready      (data_table_copy_ready),
    .data_table_copy_done_valid (data_table_copy_done_valid),
    .data_table_copy_done       (data_table_copy_done),
    .table_data_release_valid   (table_data_release_valid),
    .table_data_release_slot    (table_data_release_slot),
    .mem_data_wbuf_rd_valid     (mem_data_wbuf_rd_valid),
    .mem_data_wbuf_rd           (mem_data_wbuf_rd),
    .data_mem_wbuf_rd_ready     (data_mem_wbuf_rd_ready),
    .data_mem_wbuf_rdata_valid  (data_mem_wbuf_rdata_valid),
    .data_mem_wbuf_rdata        (data_mem_wbuf_rdata),
    .mem_data_wbuf_release_valid(mem_data_wbuf_release_valid),
    .mem_data_wbuf_release_slot (mem_data_wbuf_release_slot),
    .home_agent_fill_valid      (home_agent_fill_valid),
    .home_agent_fill            (home_agent_fill),
    .agent_home_fill_ready      (agent_home_fill_ready),
    .agent_home_ready           (agent_home_ready),
    .slot_busy_q                (slot_busy_q),
    .slot_set                   (slot_set),
    .copy_capture_valid_q       (copy_capture_valid_q),
    .copy_write_count           (copy_write_count)
);
