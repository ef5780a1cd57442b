module fau_home_data
  import fau_home_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic home_ready,

    // write-back intake
    input  logic                         ingress_data_wb_valid,
    input  home_wb_t                     ingress_data_wb,
    output logic                         data_ingress_wb_ready,
    output logic         [HOME_WBUF_W:0] data_ingress_wbuf_free,
    output logic                         data_table_wb_valid,
    output home_wb_hdr_t                 data_table_wb,
    input  logic                         table_data_wb_ready,

    // fill buffer writers
    input  logic          snoop_data_beat_valid,
    input  home_fb_beat_t snoop_data_beat,
    output logic          data_snoop_beat_ready,
    input  logic          mem_data_beat_valid,
    input  home_fb_beat_t mem_data_beat,
    output logic          data_mem_beat_ready,

    // fills
    input  logic            table_data_fill_valid,
    input  home_fill_cmd_t  table_data_fill,
    output logic            data_table_fill_ready,
    output logic            data_table_fill_done_valid,
    output home_fill_done_t data_table_fill_done,

    // copies into the write buffer
    input  logic                              table_data_copy_valid,
    input  logic            [ HOME_LTE_W-1:0] table_data_copy_lte,
    output logic                              data_table_copy_ready,
    output logic                              data_table_copy_done_valid,
    output home_copy_done_t                   data_table_copy_done,
    input  logic                              table_data_release_valid,
    input  logic            [HOME_WBUF_W-1:0] table_data_release_slot,

    // write buffer read-out to memory
    input  logic                            mem_data_wbuf_rd_valid,
    input  home_wbuf_rd_t                   mem_data_wbuf_rd,
    output logic                            data_mem_wbuf_rd_ready,
    output logic                            data_mem_wbuf_rdata_valid,
    output logic          [HOME_BEAT_W-1:0] data_mem_wbuf_rdata,
    input  logic                            mem_data_wbuf_release_valid,
    input  logic          [HOME_WBUF_W-1:0] mem_data_wbuf_release_slot,

    // fill channel
    output logic                         home_agent_fill_valid,
    output home_fill_t                   home_agent_fill,
    input  logic       [HOME_AGENTS-1:0] agent_home_fill_ready,

    input logic [HOME_AGENTS-1:0] agent_home_ready,
    input logic [HOME_AGENTS-1:0] ingress_sweep_mask
);

  localparam int unsigned FB_DEPTH = 2 * HOME_LTE;
  localparam int unsigned FB_ADDR_W = $clog2(FB_DEPTH);
  localparam int unsigned WBUF_DEPTH = 2 * HOME_WBUF_LINES;
  localparam int unsigned WBUF_ADDR_W = $clog2(WBUF_DEPTH);

  localparam int unsigned COPY_DEPTH = 2;
  localparam int unsigned COPY_CNT_W = $clog2(COPY_DEPTH + 1);
  localparam int unsigned HDR_DEPTH = 2;

  typedef struct packed {
    logic [HOME_LTE_W-1:0]  lte;
    logic [HOME_WBUF_W-1:0] slot;
    logic                   beat;
    logic [HOME_BEAT_W-1:0] data;
  } copy_beat_t;

  // fill buffer ports
  logic                                  fb_re;
  logic            [      FB_ADDR_W-1:0] fb_raddr;
  logic            [    HOME_BEAT_W-1:0] fb_rdata;
  logic                                  fb_we;
  logic            [      FB_ADDR_W-1:0] fb_waddr;
  logic            [    HOME_BEAT_W-1:0] fb_wdata;
  logic                                  fb_wr_prio_snoop_q;
  logic                                  fb_rd_prio_copy_q;
  logic                                  mem_beat_take;
  logic                                  snoop_beat_take;

  // write buffer ports
  logic                                  wbuf_re;
  logic            [    WBUF_ADDR_W-1:0] wbuf_raddr;
  logic            [    HOME_BEAT_W-1:0] wbuf_rdata;
  logic                                  wbuf_we;
  logic            [    WBUF_ADDR_W-1:0] wbuf_waddr;
  logic            [    HOME_BEAT_W-1:0] wbuf_wdata;
  logic                                  wbuf_wr_prio_copy_q;
  logic                                  wbuf_rd_prio_mem_q;
  logic                                  mem_rd_take;
  logic                                  rdata_valid_q;

  // fill sender reads
  logic                                  fill_ram_rd_valid;
  logic                                  fill_ram_rd_wbuf;
  logic            [     HOME_LTE_W-1:0] fill_ram_rd_lte;
  logic            [    HOME_WBUF_W-1:0] fill_ram_rd_slot;
  logic                                  fill_ram_rd_beat;
  logic                                  ram_fill_rd_ready;
  logic                                  fill_fb_req;
  logic                                  fill_wbuf_req;
  logic                                  fill_fb_gnt;
  logic                                  fill_wbuf_gnt;

  // write buffer slots
  logic            [HOME_WBUF_LINES-1:0] slot_busy_q;
  logic            [HOME_WBUF_LINES-1:0] slot_set;
  logic            [HOME_WBUF_LINES-1:0] slot_clear;
  logic            [HOME_WBUF_LINES-1:0] copy_free;
  logic            [HOME_WBUF_LINES-1:0] wb_free;
  logic            [    HOME_WBUF_W-1:0] copy_pick;
  logic            [    HOME_WBUF_W-1:0] wb_pick;
  logic                                  copy_alloc;

  // write-back intake
  logic            [    HOME_WBUF_W-1:0] wb_slot_q;
  logic            [   HOME_AGENT_W-1:0] wb_agent_q;
  logic            [    HOME_LINE_W-1:0] wb_line_q;
  logic                                  wb_dirty_q;
  logic                                  wb_can;
  logic                                  wb_gnt;
  logic                                  wb_take;
  logic            [    HOME_WBUF_W-1:0] wb_write_slot;
  logic                                  hdr_room;
  home_wb_hdr_t                          hdr_push;

  // copy engine
  logic                                  copy_cmd_valid;
  logic            [     HOME_LTE_W-1:0] copy_cmd_lte;
  logic                                  copy_cmd_pop;
  logic                                  copy_rd_beat_q;
  logic            [    HOME_WBUF_W-1:0] copy_rd_slot_q;
  logic                                  copy_capture_valid_q;
  logic            [     HOME_LTE_W-1:0] copy_capture_lte_q;
  logic            [    HOME_WBUF_W-1:0] copy_capture_slot_q;
  logic                                  copy_capture_beat_q;
  copy_beat_t                            copy_push_beat;
  logic                                  copy_write_valid;
  copy_beat_t                            copy_write_beat;
  logic            [     COPY_CNT_W-1:0] copy_write_count;
  logic                                  copy_room;
  logic                                  copy_done_valid_q;
  home_copy_done_t                       copy_done_q;
  logic                                  copy_fb_req;
  logic                                  copy_fb_gnt;
  logic                                  copy_wbuf_req;
  logic                                  copy_wbuf_gnt;

  fau_ram_1r1w #(
      .DEPTH(FB_DEPTH),
      .WIDTH(HOME_BEAT_W)
  ) u_fill_buf (
      .clk  (clk),
      .re   (fb_re),
      .raddr(fb_raddr),
      .rdata(fb_rdata),
      .we   (fb_we),
      .waddr(fb_waddr),
      .wdata(fb_wdata)
  );

  fau_ram_1r1w #(
      .DEPTH(WBUF_DEPTH),
      .WIDTH(HOME_BEAT_W)
  ) u_write_buf (
      .clk  (clk),
      .re   (wbuf_re),
      .raddr(wbuf_raddr),
      .rdata(wbuf_rdata),
      .we   (wbuf_we),
      .waddr(wbuf_waddr),
      .wdata(wbuf_wdata)
  );

  // fill buffer write, memory data and snoop hit data take turns
  assign data_mem_beat_ready = !(snoop_data_beat_valid && fb_wr_prio_snoop_q);
  assign data_snoop_beat_ready = !(mem_data_beat_valid && !fb_wr_prio_snoop_q);
  assign mem_beat_take = mem_data_beat_valid && data_mem_beat_ready;
  assign snoop_beat_take = snoop_data_beat_valid && data_snoop_beat_ready;

  assign fb_we = mem_beat_take || snoop_beat_take;
  assign fb_waddr = mem_beat_take ? {mem_data_beat.lte, mem_data_beat.beat} :
      {snoop_data_beat.lte, snoop_data_beat.beat};
  assign fb_wdata = mem_beat_take ? mem_data_beat.data : snoop_data_beat.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fb_wr_prio_snoop_q <= 1'b0;
    else if (mem_data_beat_valid && snoop_data_beat_valid)
      fb_wr_prio_snoop_q <= !fb_wr_prio_snoop_q;
  end

  // fill buffer read, fill sender and copy engine take turns
  assign fill_fb_req = fill_ram_rd_valid && !fill_ram_rd_wbuf;
  assign copy_fb_req = copy_cmd_valid && copy_room && (copy_rd_beat_q || (copy_free != '0));
  assign fill_fb_gnt = !(copy_fb_req && fb_rd_prio_copy_q);
  assign copy_fb_gnt = copy_fb_req && !(fill_fb_req && !fb_rd_prio_copy_q);

  assign fb_re = (fill_fb_req && fill_fb_gnt) || copy_fb_gnt;
  assign fb_raddr = copy_fb_gnt ? {copy_cmd_lte, copy_rd_beat_q} :
      {fill_ram_rd_lte, fill_ram_rd_beat};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fb_rd_prio_copy_q <= 1'b0;
    else if (fill_fb_req && copy_fb_req) fb_rd_prio_copy_q <= !fb_rd_prio_copy_q;
  end

  // write buffer read, fill sender and memory read-out take turns
  assign fill_wbuf_req = fill_ram_rd_valid && fill_ram_rd_wbuf;
  assign data_mem_wbuf_rd_ready = home_ready && !(fill_wbuf_req && !wbuf_rd_prio_mem_q);
  assign fill_wbuf_gnt = !(mem_data_wbuf_rd_valid && wbuf_rd_prio_mem_q);
  assign mem_rd_take = mem_data_wbuf_rd_valid && data_mem_wbuf_rd_ready;

  assign wbuf_re = mem_rd_take || (fill_wbuf_req && fill_wbuf_gnt);
  assign wbuf_raddr = mem_rd_take ? {mem_data_wbuf_rd.slot, mem_data_wbuf_rd.beat} :
      {fill_ram_rd_slot, fill_ram_rd_beat};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wbuf_rd_prio_mem_q <= 1'b0;
    else if (fill_wbuf_req && mem_data_wbuf_rd_valid) wbuf_rd_prio_mem_q <= !wbuf_rd_prio_mem_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rdata_valid_q <= 1'b0;
    else rdata_valid_q <= mem_rd_take;
  end

  assign data_mem_wbuf_rdata_valid = rdata_valid_q;
  assign data_mem_wbuf_rdata       = wbuf_rdata;

  assign ram_fill_rd_ready         = fill_ram_rd_wbuf ? fill_wbuf_gnt : fill_fb_gnt;

  // fill sender
  fau_home_data_fill u_fill (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .home_ready                (home_ready),
      .table_data_fill_valid     (table_data_fill_valid),
      .table_data_fill           (table_data_fill),
      .data_table_fill_ready     (data_table_fill_ready),
      .data_table_fill_done_valid(data_table_fill_done_valid),
      .data_table_fill_done      (data_table_fill_done),
      .fill_ram_rd_valid         (fill_ram_rd_valid),
      .fill_ram_rd_wbuf          (fill_ram_rd_wbuf),
      .fill_ram_rd_lte           (fill_ram_rd_lte),
      .fill_ram_rd_slot          (fill_ram_rd_slot),
      .fill_ram_rd_beat          (fill_ram_rd_beat),
      .ram_fill_rd_ready         (ram_fill_rd_ready),
      .fb_fill_rdata             (fb_rdata),
      .wbuf_fill_rdata           (wbuf_rdata),
      .home_agent_fill_valid     (home_agent_fill_valid),
      .home_agent_fill           (home_agent_fill),
      .agent_home_fill_ready     (agent_home_fill_ready),
      .agent_home_ready          (agent_home_ready),
      .ingress_sweep_mask        (ingress_sweep_mask)
  );

  // slot allocation, the copy engine first and the write-back intake from what is left
  always_comb begin
    copy_free = ~slot_busy_q;
    copy_pick = '0;
    for (int s = HOME_WBUF_LINES - 1; s >= 0; s--) begin
      if (copy_free[s]) copy_pick = HOME_WBUF_W'(s);
    end
  end

  assign copy_alloc = copy_fb_gnt && !copy_rd_beat_q;

  always_comb begin
    wb_free = ~slot_busy_q;
    if (copy_alloc) wb_free[copy_pick] = 1'b0;
    wb_pick = '0;
    for (int s = HOME_WBUF_LINES - 1; s >= 0; s--) begin
      if (wb_free[s]) wb_pick = HOME_WBUF_W'(s);
    end
  end

  // free lines for the write-back channel's ready, counted from the slot flops only
  always_comb begin
    data_ingress_wbuf_free = '0;
    for (int s = 0; s < HOME_WBUF_LINES; s++) begin
      data_ingress_wbuf_free = data_ingress_wbuf_free + (HOME_WBUF_W + 1)'(!slot_busy_q[s]);
    end
  end

  // write-back intake
  // Ingress passes beat 0 only once beat 1 has been taken from the channel, so an open
  // write-back is always finished, even if its agent goes down meanwhile. Beat 1 waits for room
  // in the header queue, which keeps the line table's ready out of this cycle.
  assign wb_can = home_ready && (ingress_data_wb.beat ? hdr_room : (wb_free != '0));
  assign copy_wbuf_req = copy_write_valid;
  assign wb_gnt = !(copy_wbuf_req && wbuf_wr_prio_copy_q);
  assign data_ingress_wb_ready = wb_can && wb_gnt;
  assign wb_take = ingress_data_wb_valid && data_ingress_wb_ready;

  assign wb_write_slot = ingress_data_wb.beat ? wb_slot_q : wb_pick;
  assign copy_wbuf_gnt = copy_wbuf_req && !(ingress_data_wb_valid && wb_can && !wbuf_wr_prio_copy_q);

  assign wbuf_we = wb_take || copy_wbuf_gnt;
  assign wbuf_waddr = wb_take ? {wb_write_slot, ingress_data_wb.beat} :
      {copy_write_beat.slot, copy_write_beat.beat};
  assign wbuf_wdata = wb_take ? ingress_data_wb.data : copy_write_beat.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wbuf_wr_prio_copy_q <= 1'b0;
    else if (copy_wbuf_req && ingress_data_wb_valid && wb_can)
      wbuf_wr_prio_copy_q <= !wbuf_wr_prio_copy_q;
  end

  always_ff @(posedge clk) begin
    if (wb_take && !ingress_data_wb.beat) begin
      wb_slot_q  <= wb_write_slot;
      wb_agent_q <= ingress_data_wb.agent;
      wb_line_q  <= ingress_data_wb.line;
      wb_dirty_q <= ingress_data_wb.dirty;
    end
  end

  // header once both beats are in
  assign hdr_push.slot  = wb_slot_q;
  assign hdr_push.agent = wb_agent_q;
  assign hdr_push.line  = wb_line_q;
  assign hdr_push.dirty = wb_dirty_q;

  fau_fifo #(
      .DEPTH(HDR_DEPTH),
      .WIDTH($bits(home_wb_hdr_t))
  ) u_hdr_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wb_take && ingress_data_wb.beat),
      .push_ready(hdr_room),
      .push_data (hdr_push),
      .pop_valid (data_table_wb_valid),
      .pop_ready (table_data_wb_ready),
      .pop_data  (data_table_wb),
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // slot ownership
  always_comb begin
    slot_set   = '0;
    slot_clear = '0;
    if (copy_alloc) slot_set[copy_pick] = 1'b1;
    if (wb_take && !ingress_data_wb.beat) slot_set[wb_pick] = 1'b1;
    if (table_data_release_valid) slot_clear[table_data_release_slot] = 1'b1;
    if (mem_data_wbuf_release_valid) slot_clear[mem_data_wbuf_release_slot] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_busy_q <= '0;
    else if ((slot_set | slot_clear) != '0) slot_busy_q <= (slot_busy_q & ~slot_clear) | slot_set;
  end

  // copy engine, reads of both beats first and then their writes
  fau_fifo #(
      .DEPTH(COPY_DEPTH),
      .WIDTH(HOME_LTE_W)
  ) u_copy_cmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(table_data_copy_valid),
      .push_ready(data_table_copy_ready),
      .push_data (table_data_copy_lte),
      .pop_valid (copy_cmd_valid),
      .pop_ready (copy_cmd_pop),
      .pop_data  (copy_cmd_lte),
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign copy_cmd_pop = copy_fb_gnt && copy_rd_beat_q;

  // a read is issued only with room for its data, because the fill sender reuses the port
  assign copy_room = (32'(copy_write_count) + 32'(copy_capture_valid_q)) < COPY_DEPTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_rd_beat_q <= 1'b0;
      copy_capture_valid_q <= 1'b0;
    end else begin
      if (copy_fb_gnt) copy_rd_beat_q <= !copy_rd_beat_q;
      copy_capture_valid_q <= copy_fb_gnt;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_alloc) copy_rd_slot_q <= copy_pick;
    if (copy_fb_gnt) begin
      copy_capture_lte_q  <= copy_cmd_lte;
      copy_capture_slot_q <= copy_rd_beat_q ? copy_rd_slot_q : copy_pick;
      copy_capture_beat_q <= copy_rd_beat_q;
    end
  end

  assign copy_push_beat.lte  = copy_capture_lte_q;
  assign copy_push_beat.slot = copy_capture_slot_q;
  assign copy_push_beat.beat = copy_capture_beat_q;
  assign copy_push_beat.data = fb_rdata;

  fau_fifo #(
      .DEPTH(COPY_DEPTH),
      .WIDTH($bits(copy_beat_t))
  ) u_copy_write_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(copy_capture_valid_q),
      // verilator lint_off PINCONNECTEMPTY
      .push_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .push_data (copy_push_beat),
      .pop_valid (copy_write_valid),
      .pop_ready (copy_wbuf_gnt),
      .pop_data  (copy_write_beat),
      .count     (copy_write_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy_done_valid_q <= 1'b0;
    else copy_done_valid_q <= copy_wbuf_gnt && copy_write_beat.beat;
  end

  always_ff @(posedge clk) begin
    if (copy_wbuf_gnt && copy_write_beat.beat) begin
      copy_done_q.lte  <= copy_write_beat.lte;
      copy_done_q.slot <= copy_write_beat.slot;
    end
  end

  assign data_table_copy_done_valid = copy_done_valid_q;
  assign data_table_copy_done       = copy_done_q;

endmodule
