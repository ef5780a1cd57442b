module fau_home_mem
  import fau_home_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  home_ready,
    input  logic                                  table_mem_read_valid,
    input  home_mem_read_cmd_t                    table_mem_read,
    output logic                                  mem_table_read_ready,
    output logic                                  mem_table_read_done_valid,
    output logic                [ HOME_LTE_W-1:0] mem_table_read_done_lte,
    input  logic                                  table_mem_write_valid,
    // verilator lint_off UNUSEDSIGNAL
    // a write is known by its tracked entry, so its line table entry is not kept
    input  home_mem_write_cmd_t                   table_mem_write,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                  mem_table_write_ready,
    output logic                                  mem_data_beat_valid,
    output home_fb_beat_t                         mem_data_beat,
    input  logic                                  data_mem_beat_ready,
    output logic                                  mem_data_wbuf_rd_valid,
    output home_wbuf_rd_t                         mem_data_wbuf_rd,
    input  logic                                  data_mem_wbuf_rd_ready,
    input  logic                                  data_mem_wbuf_rdata_valid,
    input  logic                [HOME_BEAT_W-1:0] data_mem_wbuf_rdata,
    output logic                                  mem_data_wbuf_release_valid,
    output logic                [HOME_WBUF_W-1:0] mem_data_wbuf_release_slot,
    output logic                                  home_mem_rd_valid,
    output home_mem_rd_t                          home_mem_rd,
    input  logic                                  mem_home_rd_ready,
    input  logic                                  mem_home_rdata_valid,
    input  home_mem_rdata_t                       mem_home_rdata,
    output logic                                  home_mem_rdata_ready,
    output logic                                  home_mem_wr_valid,
    output home_mem_wr_t                          home_mem_wr,
    input  logic                                  mem_home_wr_ready,
    input  logic                                  mem_home_wrsp_valid,
    input  home_mem_wrsp_t                        mem_home_wrsp,
    output logic                                  home_mem_wrsp_ready,
    output logic                                  mem_regs_read_event,
    output logic                                  mem_regs_write_event
);

  localparam int unsigned RDATA_DEPTH = 2;
  localparam int unsigned RDATA_W = $bits(home_mem_rdata_t);
  localparam int unsigned RDATA_CNT_W = $clog2(RDATA_DEPTH + 1);
  localparam int unsigned WR_OUT_DEPTH = 4;
  localparam int unsigned WR_OUT_CNT_W = $clog2(WR_OUT_DEPTH + 1);
  localparam int unsigned SEND_CNT_W = $clog2(HOME_WRITES + 1);

  // write-buffer read in flight, its data arrives one cycle after the read
  typedef struct packed {
    logic [HOME_WRITE_W-1:0] id;
    logic [HOME_LINE_W-1:0]  line;
    logic [HOME_WBUF_W-1:0]  slot;
    logic                    beat;
  } wbuf_flight_t;

  // memory write beat with the write-buffer slot it came from
  typedef struct packed {
    home_mem_wr_t           wr;
    logic [HOME_WBUF_W-1:0] slot;
  } wr_out_t;

  localparam int unsigned WR_OUT_W = $bits(wr_out_t);

  // read slots, one per line table entry
  logic                               read_take;
  logic            [    HOME_LTE-1:0] read_pending_q;
  logic            [ HOME_LINE_W-1:0] read_line_q       [   HOME_LTE];
  logic            [ HOME_WRITES-1:0] read_block_q      [   HOME_LTE];
  logic            [ HOME_WRITES-1:0] read_block_new;
  logic            [ HOME_WRITES-1:0] read_block_next   [   HOME_LTE];
  logic            [    HOME_LTE-1:0] read_blocked_q;
  logic            [    HOME_LTE-1:0] read_eligible;
  logic            [    HOME_LTE-1:0] read_grant;
  logic                               read_load;
  logic                               read_pick;
  logic                               read_direct;
  logic            [  HOME_LTE_W-1:0] read_pick_lte;
  logic            [ HOME_LINE_W-1:0] read_pick_line;
  logic                               rd_valid_q;
  home_mem_rd_t                       rd_q;
  logic                               rd_take;

  // read data
  logic                               rdata_push_ready;
  logic                               rdata_pop_valid;
  logic                               rdata_pop;
  logic            [     RDATA_W-1:0] rdata_pop_bits;
  home_mem_rdata_t                    rdata_head;
  // verilator lint_off UNUSEDSIGNAL
  // queue levels and push readies are only watched by the checker
  logic            [ RDATA_CNT_W-1:0] rdata_count;
  // verilator lint_on UNUSEDSIGNAL

  // tracked writes
  logic                               write_take;
  logic            [ HOME_WRITES-1:0] write_busy_q;
  logic            [ HOME_LINE_W-1:0] write_line_q      [HOME_WRITES];
  logic            [ HOME_WBUF_W-1:0] write_slot_q      [HOME_WRITES];
  logic                               write_free_found;
  logic            [HOME_WRITE_W-1:0] write_alloc;
  logic            [ HOME_WRITES-1:0] write_alloc_mask;
  logic            [ HOME_WRITES-1:0] write_done_mask;
  logic                               wrsp_take;
  logic            [HOME_WRITE_W-1:0] wrsp_id;

  // write sender
  logic                               send_valid;
  logic                               send_pop;
  logic            [HOME_WRITE_W-1:0] send_head;
  // verilator lint_off UNUSEDSIGNAL
  // read by the checker only
  logic                               send_push_ready;
  logic            [  SEND_CNT_W-1:0] send_count;
  logic                               wr_out_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                               send_beat_q;
  logic                               send_room;
  logic                               wbuf_rd_take;
  logic                               flight_valid_q;
  wbuf_flight_t                       flight_q;
  wr_out_t                            wr_out_push;
  wr_out_t                            wr_out_head;
  logic                               release_valid_q;
  logic            [ HOME_WBUF_W-1:0] release_slot_q;
  logic                               wr_out_pop_valid;
  logic                               wr_out_pop;
  logic            [    WR_OUT_W-1:0] wr_out_pop_bits;
  logic            [WR_OUT_CNT_W-1:0] wr_out_count;

  // read intake
  // the read is blocked by every tracked write of its line, including one taken
  // in the same cycle, and by none whose response arrives in that cycle
  assign mem_table_read_ready = home_ready;
  assign read_take = table_mem_read_valid && mem_table_read_ready;

  always_comb begin
    for (int w = 0; w < HOME_WRITES; w++) begin
      read_block_new[w] = (write_busy_q[w] || write_alloc_mask[w]) &&
          (write_alloc_mask[w] ? (table_mem_write.line == table_mem_read.line) :
                                 (write_line_q[w] == table_mem_read.line));
    end
    read_block_new = read_block_new & ~write_done_mask;
  end

  // the blocked flag is kept beside the mask to keep its wide OR out of the arbiter path
  always_comb begin
    for (int e = 0; e < HOME_LTE; e++) begin
      if (read_take && (table_mem_read.lte == HOME_LTE_W'(e))) read_block_next[e] = read_block_new;
      else read_block_next[e] = read_block_q[e] & ~write_done_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= '0;
      read_blocked_q <= '0;
      for (int e = 0; e < HOME_LTE; e++) read_block_q[e] <= '0;
    end else begin
      for (int e = 0; e < HOME_LTE; e++) begin
        if (read_take && !read_direct && (table_mem_read.lte == HOME_LTE_W'(e)))
          read_pending_q[e] <= 1'b1;
        else if (read_pick && (read_pick_lte == HOME_LTE_W'(e))) read_pending_q[e] <= 1'b0;
        if (read_take || wrsp_take) begin
          read_block_q[e]   <= read_block_next[e];
          read_blocked_q[e] <= (read_block_next[e] != '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) read_line_q[table_mem_read.lte] <= table_mem_read.line;
  end

  // read issue, round robin over the unblocked slots
  assign read_eligible = read_pending_q & ~read_blocked_q;

  fau_rr_arb #(
      .N(HOME_LTE)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (read_eligible),
      .advance(read_pick),
      .gnt    (read_grant)
  );

  always_comb begin
    read_pick_lte  = '0;
    read_pick_line = '0;
    for (int e = 0; e < HOME_LTE; e++) begin
      if (read_grant[e]) begin
        read_pick_lte  = read_pick_lte | HOME_LTE_W'(e);
        read_pick_line = read_pick_line | read_line_q[e];
      end
    end
  end

  assign rd_take = rd_valid_q && mem_home_rd_ready;
  assign read_load = !rd_valid_q || rd_take;
  assign read_pick = home_ready && read_load && (read_eligible != '0);

  // an unblocked read that finds nothing waiting goes straight to the issue register
  assign read_direct = read_take && read_load && (read_eligible == '0) && (read_block_new == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_valid_q <= 1'b0;
    else if (read_load) rd_valid_q <= read_pick || read_direct;
  end

  always_ff @(posedge clk) begin
    if (read_pick) begin
      rd_q.id   <= HOME_MEM_ID_W'(read_pick_lte);
      rd_q.line <= read_pick_line;
    end else if (read_direct) begin
      rd_q.id   <= HOME_MEM_ID_W'(table_mem_read.lte);
      rd_q.line <= table_mem_read.line;
    end
  end

  assign home_mem_rd_valid   = rd_valid_q;
  assign home_mem_rd         = rd_q;
  assign mem_regs_read_event = rd_take;

  // read data, registered on the way to the fill buffer
  fau_fifo #(
      .DEPTH(RDATA_DEPTH),
      .WIDTH(RDATA_W)
  ) u_rdata_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mem_home_rdata_valid && home_ready),
      .push_ready(rdata_push_ready),
      .push_data (mem_home_rdata),
      .pop_valid (rdata_pop_valid),
      .pop_ready (data_mem_beat_ready),
      .pop_data  (rdata_pop_bits),
      .count     (rdata_count)
  );

  assign home_mem_rdata_ready      = home_ready && rdata_push_ready;
  assign rdata_head                = rdata_pop_bits;
  assign rdata_pop                 = rdata_pop_valid && data_mem_beat_ready;

  assign mem_data_beat_valid       = rdata_pop_valid;
  assign mem_data_beat.lte         = HOME_LTE_W'(rdata_head.id);
  assign mem_data_beat.beat        = rdata_head.beat;
  assign mem_data_beat.data        = rdata_head.data;

  // the done goes out with the write of beat 1, which the fill buffer holds by the next cycle
  assign mem_table_read_done_valid = rdata_pop && rdata_head.beat;
  assign mem_table_read_done_lte   = HOME_LTE_W'(rdata_head.id);

  // tracked write allocation, lowest free entry
  always_comb begin
    write_free_found = 1'b0;
    write_alloc      = '0;
    for (int w = HOME_WRITES - 1; w >= 0; w--) begin
      if (!write_busy_q[w]) begin
        write_free_found = 1'b1;
        write_alloc      = HOME_WRITE_W'(w);
      end
    end
  end

  assign mem_table_write_ready = home_ready && write_free_found;
  assign write_take = table_mem_write_valid && mem_table_write_ready;
  assign write_alloc_mask = HOME_WRITES'(write_take) << write_alloc;

  assign home_mem_wrsp_ready = home_ready;
  assign wrsp_take = mem_home_wrsp_valid && home_mem_wrsp_ready;
  assign wrsp_id = HOME_WRITE_W'(mem_home_wrsp.id);
  assign write_done_mask = HOME_WRITES'(wrsp_take) << wrsp_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_busy_q <= '0;
    else if (write_take || wrsp_take)
      write_busy_q <= (write_busy_q & ~write_done_mask) | write_alloc_mask;
  end

  always_ff @(posedge clk) begin
    if (write_take) begin
      write_line_q[write_alloc] <= table_mem_write.line;
      write_slot_q[write_alloc] <= table_mem_write.slot;
    end
  end

  // writes wait in acceptance order, so the queue never holds more than the tracked entries
  fau_fifo #(
      .DEPTH(HOME_WRITES),
      .WIDTH(HOME_WRITE_W)
  ) u_send_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_take),
      .push_ready(send_push_ready),
      .push_data (write_alloc),
      .pop_valid (send_valid),
      .pop_ready (send_pop),
      .pop_data  (send_head),
      .count     (send_count)
  );

  // write-buffer reads
  // a read is only issued with room for its data in the output queue, because
  // the write buffer returns data one cycle later with no way to hold it back
  assign send_room = (WR_OUT_CNT_W'(wr_out_count) + WR_OUT_CNT_W'(flight_valid_q)) <
      WR_OUT_CNT_W'(WR_OUT_DEPTH);
  assign mem_data_wbuf_rd_valid = home_ready && send_valid && send_room;
  assign mem_data_wbuf_rd.slot = write_slot_q[send_head];
  assign mem_data_wbuf_rd.beat = send_beat_q;
  assign wbuf_rd_take = mem_data_wbuf_rd_valid && data_mem_wbuf_rd_ready;
  assign send_pop = wbuf_rd_take && send_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_beat_q    <= 1'b0;
      flight_valid_q <= 1'b0;
    end else begin
      if (wbuf_rd_take) send_beat_q <= !send_beat_q;
      flight_valid_q <= wbuf_rd_take;
    end
  end

  always_ff @(posedge clk) begin
    if (wbuf_rd_take) begin
      flight_q.id   <= send_head;
      flight_q.line <= write_line_q[send_head];
      flight_q.slot <= write_slot_q[send_head];
      flight_q.beat <= send_beat_q;
    end
  end

  // write beats to memory
  assign wr_out_push.wr.id   = HOME_MEM_ID_W'(flight_q.id);
  assign wr_out_push.wr.line = flight_q.line;
  assign wr_out_push.wr.beat = flight_q.beat;
  assign wr_out_push.wr.data = data_mem_wbuf_rdata;
  assign wr_out_push.slot    = flight_q.slot;

  fau_fifo #(
      .DEPTH(WR_OUT_DEPTH),
      .WIDTH(WR_OUT_W)
  ) u_wr_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(data_mem_wbuf_rdata_valid),
      .push_ready(wr_out_push_ready),
      .push_data (wr_out_push),
      .pop_valid (wr_out_pop_valid),
      .pop_ready (wr_out_pop),
      .pop_data  (wr_out_pop_bits),
      .count     (wr_out_count)
  );

  assign wr_out_head = wr_out_pop_bits;
  assign wr_out_pop = wr_out_pop_valid && home_ready && mem_home_wr_ready;
  assign home_mem_wr_valid = wr_out_pop_valid && home_ready;
  assign home_mem_wr = wr_out_head.wr;
  assign mem_regs_write_event = wr_out_pop && wr_out_head.wr.beat;

  // the slot is kept until memory has taken the second beat, so that a full
  // write buffer holds back the write-back channel as long as memory stalls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_slot_q  <= '0;
    end else begin
      release_valid_q <= wr_out_pop && wr_out_head.wr.beat;
      if (wr_out_pop && wr_out_head.wr.beat) release_slot_q <= wr_out_head.slot;
    end
  end

  assign mem_data_wbuf_release_valid = release_valid_q;
  assign mem_data_wbuf_release_slot  = release_slot_q;

endmodule
