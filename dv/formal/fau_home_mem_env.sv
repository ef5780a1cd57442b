module fau_home_mem_env
  import fau_home_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  home_ready,
    input logic                                  table_mem_read_valid,
    input home_mem_read_cmd_t                    table_mem_read,
    input logic                                  table_mem_write_valid,
    input home_mem_write_cmd_t                   table_mem_write,
    input logic                                  data_mem_beat_ready,
    input logic                                  data_mem_wbuf_rd_ready,
    input logic                                  data_mem_wbuf_rdata_valid,
    input logic                [HOME_BEAT_W-1:0] data_mem_wbuf_rdata,
    input logic                                  mem_home_rd_ready,
    input logic                                  mem_home_rdata_valid,
    input home_mem_rdata_t                       mem_home_rdata,
    input logic                                  mem_home_wr_ready,
    input logic                                  mem_home_wrsp_valid,
    input home_mem_wrsp_t                        mem_home_wrsp
);

  logic                                  mem_table_read_ready;
  logic                                  mem_table_read_done_valid;
  logic                [ HOME_LTE_W-1:0] mem_table_read_done_lte;
  logic                                  mem_table_write_ready;
  logic                                  mem_data_beat_valid;
  home_fb_beat_t                         mem_data_beat;
  logic                                  mem_data_wbuf_rd_valid;
  home_wbuf_rd_t                         mem_data_wbuf_rd;
  logic                                  mem_data_wbuf_release_valid;
  logic                [HOME_WBUF_W-1:0] mem_data_wbuf_release_slot;
  logic                                  home_mem_rd_valid;
  home_mem_rd_t                          home_mem_rd;
  logic                                  home_mem_rdata_ready;
  logic                                  home_mem_wr_valid;
  home_mem_wr_t                          home_mem_wr;
  logic                                  home_mem_wrsp_ready;
  logic                                  mem_regs_read_event;
  logic                                  mem_regs_write_event;

  logic                                  started_q = 1'b0;
  logic                                  read_take;
  logic                                  write_take;
  logic                                  wbuf_rd_take;
  logic                                  rd_take;
  logic                                  rdata_take;
  logic                                  wr_take;
  logic                                  wrsp_take;

  // neighbour state
  logic                [   HOME_LTE-1:0] read_open_q;
  logic                [   HOME_LTE-1:0] read_sent_q;
  logic                [   HOME_LTE-1:0] read_beat1_q;
  logic                [HOME_WBUF_LINES-1:0] slot_busy_q;
  logic                [HOME_WRITES-1:0] write_sent_q;
  logic                                  wbuf_flight_q;

  fau_home_mem u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .home_ready                 (home_ready),
      .table_mem_read_valid       (table_mem_read_valid),
      .table_mem_read             (table_mem_read),
      .mem_table_read_ready       (mem_table_read_ready),
      .mem_table_read_done_valid  (mem_table_read_done_valid),
      .mem_table_read_done_lte    (mem_table_read_done_lte),
      .table_mem_write_valid      (table_mem_write_valid),
      .table_mem_write            (table_mem_write),
      .mem_table_write_ready      (mem_table_write_ready),
      .mem_data_beat_valid        (mem_data_beat_valid),
      .mem_data_beat              (mem_data_beat),
      .data_mem_beat_ready        (data_mem_beat_ready),
      .mem_data_wbuf_rd_valid     (mem_data_wbuf_rd_valid),
      .mem_data_wbuf_rd           (mem_data_wbuf_rd),
      .data_mem_wbuf_rd_ready     (data_mem_wbuf_rd_ready),
      .data_mem_wbuf_rdata_valid  (data_mem_wbuf_rdata_valid),
      .data_mem_wbuf_rdata        (data_mem_wbuf_rdata),
      .mem_data_wbuf_release_valid(mem_data_wbuf_release_valid),
      .mem_data_wbuf_release_slot (mem_data_wbuf_release_slot),
      .home_mem_rd_valid          (home_mem_rd_valid),
      .home_mem_rd                (home_mem_rd),
      .mem_home_rd_ready          (mem_home_rd_ready),
      .mem_home_rdata_valid       (mem_home_rdata_valid),
      .mem_home_rdata             (mem_home_rdata),
      .home_mem_rdata_ready       (home_mem_rdata_ready),
      .home_mem_wr_valid          (home_mem_wr_valid),
      .home_mem_wr                (home_mem_wr),
      .mem_home_wr_ready          (mem_home_wr_ready),
      .mem_home_wrsp_valid        (mem_home_wrsp_valid),
      .mem_home_wrsp              (mem_home_wrsp),
      .home_mem_wrsp_ready        (home_mem_wrsp_ready),
      .mem_regs_read_event        (mem_regs_read_event),
      .mem_regs_write_event       (mem_regs_write_event)
  );

  assign read_take    = table_mem_read_valid && mem_table_read_ready;
  assign write_take   = table_mem_write_valid && mem_table_write_ready;
  assign wbuf_rd_take = mem_data_wbuf_rd_valid && data_mem_wbuf_rd_ready;
  assign rd_take      = home_mem_rd_valid && mem_home_rd_ready;
  assign rdata_take   = mem_home_rdata_valid && home_mem_rdata_ready;
  assign wr_take      = home_mem_wr_valid && mem_home_wr_ready;
  assign wrsp_take    = mem_home_wrsp_valid && home_mem_wrsp_ready;

  // reset in the first cycle only, home_ready stays high once raised
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n && !home_ready);
    else assume (rst_n);
  end

  always_ff @(posedge clk) begin
    if (started_q && $past(home_ready)) assume (home_ready);
  end

  // pending transfers stay unchanged
  always_ff @(posedge clk) begin
    if (rst_n && $past(rst_n)) begin
      if ($past(table_mem_read_valid && !mem_table_read_ready))
        assume (table_mem_read_valid && (table_mem_read == $past(table_mem_read)));
      if ($past(table_mem_write_valid && !mem_table_write_ready))
        assume (table_mem_write_valid && (table_mem_write == $past(table_mem_write)));
      if ($past(mem_home_rdata_valid && !home_mem_rdata_ready))
        assume (mem_home_rdata_valid && (mem_home_rdata == $past(mem_home_rdata)));
      if ($past(mem_home_wrsp_valid && !home_mem_wrsp_ready))
        assume (mem_home_wrsp_valid && (mem_home_wrsp == $past(mem_home_wrsp)));
    end
  end

  // the table asks for one read per entry until its done, and writes a slot only while no
  // tracked write holds it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= '0;
      slot_busy_q <= '0;
    end else begin
      if (mem_table_read_done_valid) read_open_q[mem_table_read_done_lte] <= 1'b0;
      if (read_take) read_open_q[table_mem_read.lte] <= 1'b1;
      if (mem_data_wbuf_release_valid) slot_busy_q[mem_data_wbuf_release_slot] <= 1'b0;
      if (write_take) slot_busy_q[table_mem_write.slot] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && table_mem_read_valid) assume (!read_open_q[table_mem_read.lte]);
    if (rst_n && table_mem_write_valid) assume (!slot_busy_q[table_mem_write.slot]);
  end

  // the write buffer answers a read in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wbuf_flight_q <= 1'b0;
    else wbuf_flight_q <= wbuf_rd_take;
  end

  always_comb begin
    if (rst_n) assume (data_mem_wbuf_rdata_valid == wbuf_flight_q);
  end

  // memory sends both beats of an issued read and answers a write once after its second beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_sent_q  <= '0;
      read_beat1_q <= '0;
      write_sent_q <= '0;
    end else begin
      if (rdata_take) begin
        read_beat1_q[HOME_LTE_W'(mem_home_rdata.id)] <= !mem_home_rdata.beat;
        if (mem_home_rdata.beat) read_sent_q[HOME_LTE_W'(mem_home_rdata.id)] <= 1'b0;
      end
      if (rd_take) read_sent_q[HOME_LTE_W'(home_mem_rd.id)] <= 1'b1;
      if (wrsp_take) write_sent_q[HOME_WRITE_W'(mem_home_wrsp.id)] <= 1'b0;
      if (wr_take && home_mem_wr.beat) write_sent_q[HOME_WRITE_W'(home_mem_wr.id)] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && mem_home_rdata_valid) begin
      assume (int'(mem_home_rdata.id) < HOME_LTE);
      assume (read_sent_q[HOME_LTE_W'(mem_home_rdata.id)]);
      assume (mem_home_rdata.beat == read_beat1_q[HOME_LTE_W'(mem_home_rdata.id)]);
    end
    if (rst_n && mem_home_wrsp_valid) begin
      assume (int'(mem_home_wrsp.id) < HOME_WRITES);
      assume (write_sent_q[HOME_WRITE_W'(mem_home_wrsp.id)]);
    end
  end

  // tracked writes through the send queue, the write-buffer read and the output queue
  localparam int unsigned SEND_DEPTH = HOME_WRITES;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned COPY_W = 4;

  logic [HOME_WRITES-1:0][1:0]        write_taken_q;
  logic [ SEND_DEPTH-1:0]             send_slot_valid;
  logic [  OUT_DEPTH-1:0]             out_slot_valid;
  logic [HOME_WRITES-1:0][COPY_W-1:0] send_copies;
  logic [HOME_WRITES-1:0][COPY_W-1:0] beats_held;
  logic [HOME_WRITES-1:0][COPY_W-1:0] beat0_held;
  logic [HOME_WRITES-1:0][COPY_W-1:0] beat1_held;
  logic [HOME_WRITES-1:0]             beat_order_ok;
  logic [  OUT_DEPTH-1:0][HOME_MEM_ID_W-1:0] out_id;
  logic [  OUT_DEPTH-1:0]             out_beat;
  logic [HOME_WRITES-1:0][COPY_W-1:0] beats_read;

  // a write gives its slot back in the cycle after memory takes its second beat
  logic [HOME_WRITES-1:0]             slot_given_q;
  logic                               give_due_q;
  logic [HOME_WRITE_W-1:0]            give_id_q;
  logic [HOME_WBUF_LINES-1:0]         slot_owned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_taken_q <= '0;
      slot_given_q  <= '0;
      give_due_q    <= 1'b0;
      give_id_q     <= '0;
    end else begin
      if (give_due_q) slot_given_q[give_id_q] <= 1'b1;
      if (wrsp_take) begin
        write_taken_q[HOME_WRITE_W'(mem_home_wrsp.id)] <= '0;
        slot_given_q[HOME_WRITE_W'(mem_home_wrsp.id)]  <= 1'b0;
      end
      if (wr_take) write_taken_q[HOME_WRITE_W'(home_mem_wr.id)] <= 2'(home_mem_wr.beat) + 2'd1;
      give_due_q <= wr_take && home_mem_wr.beat;
      if (wr_take) give_id_q <= HOME_WRITE_W'(home_mem_wr.id);
    end
  end

  for (genvar i = 0; i < SEND_DEPTH; i++) begin : g_send_slot
    assign send_slot_valid[i] = (4'(3'(3'(i) - u_dut.u_send_fifo.rd_ptr_q)) <
        u_dut.u_send_fifo.count_q);
  end

  for (genvar i = 0; i < OUT_DEPTH; i++) begin : g_out_slot
    assign out_slot_valid[i] = (3'(2'(2'(i) - u_dut.u_wr_out_fifo.rd_ptr_q)) <
        u_dut.u_wr_out_fifo.count_q);
  end

  for (genvar i = 0; i < OUT_DEPTH; i++) begin : g_out_fields
    assign out_id[i]   = u_dut.u_wr_out_fifo.mem_q[i][HOME_WBUF_W+HOME_BEAT_W+1+HOME_LINE_W+:HOME_MEM_ID_W];
    assign out_beat[i] = u_dut.u_wr_out_fifo.mem_q[i][HOME_WBUF_W+HOME_BEAT_W];
  end

  // beats of one write in the output queue, in queue order
  always_comb begin
    for (int w = 0; w < HOME_WRITES; w++) begin
      beat0_held[w]    = COPY_W'(write_taken_q[w] != 2'd0);
      beat1_held[w]    = COPY_W'(write_taken_q[w] == 2'd2);
      beat_order_ok[w] = 1'b1;
      for (int p = 0; p < OUT_DEPTH; p++) begin
        automatic int unsigned i = (int'(u_dut.u_wr_out_fifo.rd_ptr_q) + p) % OUT_DEPTH;
        if (out_slot_valid[i] && (out_id[i] == HOME_MEM_ID_W'(w))) begin
          if (out_beat[i]) beat1_held[w] = beat1_held[w] + 1'b1;
          else begin
            if (beat1_held[w] != '0) beat_order_ok[w] = 1'b0;
            beat0_held[w] = beat0_held[w] + 1'b1;
          end
        end
      end
      if (u_dut.flight_valid_q && (u_dut.flight_q.id == HOME_WRITE_W'(w))) begin
        if (u_dut.flight_q.beat) beat1_held[w] = beat1_held[w] + 1'b1;
        else begin
          if (beat1_held[w] != '0) beat_order_ok[w] = 1'b0;
          beat0_held[w] = beat0_held[w] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < HOME_WRITES; w++) begin
      send_copies[w] = '0;
      beats_held[w]  = COPY_W'(write_taken_q[w]);
      for (int i = 0; i < SEND_DEPTH; i++) begin
        if (send_slot_valid[i] && (u_dut.u_send_fifo.mem_q[i] == HOME_WRITE_W'(w)))
          send_copies[w] = send_copies[w] + 1'b1;
      end
      for (int i = 0; i < OUT_DEPTH; i++) begin
        if (out_slot_valid[i] && (u_dut.u_wr_out_fifo.mem_q[i][HOME_WBUF_W+HOME_BEAT_W+1+HOME_LINE_W+:HOME_MEM_ID_W] == HOME_MEM_ID_W'(w)))
          beats_held[w] = beats_held[w] + 1'b1;
      end
      if (u_dut.flight_valid_q && (u_dut.flight_q.id == HOME_WRITE_W'(w)))
        beats_held[w] = beats_held[w] + 1'b1;
      if (send_copies[w] != '0)
        beats_read[w] = COPY_W'(u_dut.send_valid && (u_dut.send_head == HOME_WRITE_W'(w)) &&
                                u_dut.send_beat_q);
      else beats_read[w] = COPY_W'(2);
    end
  end

  always_comb begin
    for (int b = 0; b < HOME_WBUF_LINES; b++) begin
      slot_owned[b] = 1'b0;
      for (int w = 0; w < HOME_WRITES; w++) begin
        if (u_dut.write_busy_q[w] && !slot_given_q[w] && (u_dut.write_slot_q[w] == HOME_WBUF_W'(b)))
          slot_owned[b] = 1'b1;
      end
    end
  end

  // every tracked write is queued once, and each beat read from its slot is held once
  always_comb begin
    if (rst_n) begin
      for (int w = 0; w < HOME_WRITES; w++) begin
        if (u_dut.write_busy_q[w]) begin
          assert (send_copies[w] <= COPY_W'(1));
          assert (beats_held[w] == beats_read[w]);
          assert (beat0_held[w] == COPY_W'(beats_read[w] != '0));
          assert (beat1_held[w] == COPY_W'(beats_read[w] == COPY_W'(2)));
          assert (beat_order_ok[w]);
        end else begin
          assert (send_copies[w] == '0);
          assert (beats_held[w] == '0);
        end
        if (write_sent_q[w]) assert (write_taken_q[w] == 2'd2);
        else assert (write_taken_q[w] != 2'd2);
      end
      assert (u_dut.release_valid_q == give_due_q);
      assert (u_dut.flight_valid_q == wbuf_flight_q);
      if (mem_data_wbuf_release_valid) assert (slot_busy_q[mem_data_wbuf_release_slot]);
      if (give_due_q) begin
        assert (u_dut.write_busy_q[give_id_q] && (write_taken_q[give_id_q] == 2'd2));
        assert (!slot_given_q[give_id_q]);
        assert (u_dut.release_slot_q == u_dut.write_slot_q[give_id_q]);
      end
      for (int w = 0; w < HOME_WRITES; w++) begin
        if (slot_given_q[w]) assert (u_dut.write_busy_q[w] && (write_taken_q[w] == 2'd2));
        if (write_taken_q[w] == 2'd2)
          assert (slot_given_q[w] || (give_due_q && (give_id_q == HOME_WRITE_W'(w))));
        if (u_dut.write_busy_q[w] && !slot_given_q[w]) begin
          assert (slot_busy_q[u_dut.write_slot_q[w]]);
          for (int v = w + 1; v < HOME_WRITES; v++) begin
            if (u_dut.write_busy_q[v] && !slot_given_q[v])
              assert (u_dut.write_slot_q[v] != u_dut.write_slot_q[w]);
          end
        end
      end
      for (int b = 0; b < HOME_WBUF_LINES; b++) begin
        if (slot_busy_q[b]) assert (slot_owned[b]);
      end
      assert (u_dut.u_send_fifo.count_q <= 4'(SEND_DEPTH));
      assert (u_dut.u_wr_out_fifo.count_q <= 3'(OUT_DEPTH));
      assert (u_dut.u_send_fifo.wr_ptr_q == 3'(u_dut.u_send_fifo.rd_ptr_q + u_dut.u_send_fifo.count_q));
      assert (u_dut.u_wr_out_fifo.wr_ptr_q == 2'(u_dut.u_wr_out_fifo.rd_ptr_q + u_dut.u_wr_out_fifo.count_q));
      assert (u_dut.wr_out_count + 3'(u_dut.flight_valid_q) <= 3'(OUT_DEPTH));
      if (u_dut.send_beat_q) assert (u_dut.send_valid);
      for (int i = 0; i < OUT_DEPTH; i++) begin
        if (out_slot_valid[i]) begin
          assert (int'(out_id[i]) < HOME_WRITES);
          assert (u_dut.u_wr_out_fifo.mem_q[i][HOME_WBUF_W-1:0]
              == u_dut.write_slot_q[HOME_WRITE_W'(out_id[i])]);
          assert (u_dut.u_wr_out_fifo.mem_q[i][HOME_WBUF_W+HOME_BEAT_W+1+:HOME_LINE_W]
              == u_dut.write_line_q[HOME_WRITE_W'(out_id[i])]);
        end
      end
      if (u_dut.flight_valid_q) begin
        assert (u_dut.flight_q.slot == u_dut.write_slot_q[u_dut.flight_q.id]);
        assert (u_dut.flight_q.line == u_dut.write_line_q[u_dut.flight_q.id]);
      end
    end
  end

endmodule
