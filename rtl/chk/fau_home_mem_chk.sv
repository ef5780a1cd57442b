module fau_home_mem_chk
  import fau_home_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  home_ready,
    input logic                                  table_mem_read_valid,
    input home_mem_read_cmd_t                    table_mem_read,
    input logic                                  mem_table_read_ready,
    input logic                                  mem_table_read_done_valid,
    input logic                [ HOME_LTE_W-1:0] mem_table_read_done_lte,
    input logic                                  table_mem_write_valid,
    input home_mem_write_cmd_t                   table_mem_write,
    input logic                                  mem_table_write_ready,
    input logic                                  mem_data_beat_valid,
    input home_fb_beat_t                         mem_data_beat,
    input logic                                  data_mem_beat_ready,
    input logic                                  mem_data_wbuf_rd_valid,
    input home_wbuf_rd_t                         mem_data_wbuf_rd,
    input logic                                  data_mem_wbuf_rd_ready,
    input logic                                  data_mem_wbuf_rdata_valid,
    input logic                                  mem_data_wbuf_release_valid,
    input logic                [HOME_WBUF_W-1:0] mem_data_wbuf_release_slot,
    input logic                                  home_mem_rd_valid,
    input home_mem_rd_t                          home_mem_rd,
    input logic                                  mem_home_rd_ready,
    input logic                                  mem_home_rdata_valid,
    input home_mem_rdata_t                       mem_home_rdata,
    input logic                                  home_mem_rdata_ready,
    input logic                                  home_mem_wr_valid,
    input home_mem_wr_t                          home_mem_wr,
    input logic                                  mem_home_wr_ready,
    input logic                                  mem_home_wrsp_valid,
    input home_mem_wrsp_t                        mem_home_wrsp,
    input logic                                  home_mem_wrsp_ready,
    input logic                                  mem_regs_read_event,
    input logic                                  mem_regs_write_event,
    input logic                [HOME_WRITES-1:0] write_busy_q,
    input logic                [HOME_LINE_W-1:0] write_line_q               [HOME_WRITES],
    input logic                                  flight_valid_q,
    input logic                                  send_push_ready,
    input logic                                  wr_out_push_ready,
    input logic                [HOME_BEAT_W-1:0] data_mem_wbuf_rdata,
    input logic                [HOME_WRITE_W-1:0] write_alloc
);

  logic                     read_take;
  logic                     read_issue;
  logic                     rdata_take;
  logic                     beat_take;
  logic                     write_take;
  logic                     wr_take;
  logic                     wrsp_take;

  // reads by line table entry: accepted, issued, next data beat
  logic [     HOME_LTE-1:0] read_open_q;
  logic [     HOME_LTE-1:0] read_issued_q;
  logic [     HOME_LTE-1:0] read_beat1_q;
  logic [  HOME_LINE_W-1:0] read_line_q        [HOME_LTE];
  logic                     read_line_clash;
  logic                     issue_write_clash;

  // writes by memory id: both beats sent
  logic [  HOME_WRITES-1:0] write_sent_q;
  logic                     wr_beat1_q;
  logic [HOME_MEM_ID_W-1:0] wr_id_q;
  logic [  HOME_LINE_W-1:0] wr_line_q;
  logic                     release_expected_q;
  logic [  HOME_WBUF_W-1:0] release_slot_q;
  logic [  HOME_WBUF_W-1:0] wbuf_read_slots    [       $];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  assign read_take  = table_mem_read_valid && mem_table_read_ready;
  assign read_issue = home_mem_rd_valid && mem_home_rd_ready;
  assign rdata_take = mem_home_rdata_valid && home_mem_rdata_ready;
  assign beat_take  = mem_data_beat_valid && data_mem_beat_ready;
  assign write_take = table_mem_write_valid && mem_table_write_ready;
  assign wr_take    = home_mem_wr_valid && mem_home_wr_ready;
  assign wrsp_take  = mem_home_wrsp_valid && home_mem_wrsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q   <= '0;
      read_issued_q <= '0;
      read_beat1_q  <= '0;
    end else begin
      if (read_take) read_open_q[table_mem_read.lte] <= 1'b1;
      if (read_issue) read_issued_q[HOME_LTE_W'(home_mem_rd.id)] <= 1'b1;
      if (beat_take) read_beat1_q[mem_data_beat.lte] <= !mem_data_beat.beat;
      if (beat_take && mem_data_beat.beat) begin
        read_open_q[mem_data_beat.lte]   <= 1'b0;
        read_issued_q[mem_data_beat.lte] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) read_line_q[table_mem_read.lte] <= table_mem_read.line;
  end

  always_comb begin
    read_line_clash = 1'b0;
    for (int e = 0; e < HOME_LTE; e++) begin
      if (read_open_q[e] && (read_line_q[e] == table_mem_write.line)) read_line_clash = 1'b1;
    end
    issue_write_clash = 1'b0;
    for (int w = 0; w < HOME_WRITES; w++) begin
      if (write_busy_q[w] && (write_line_q[w] == home_mem_rd.line)) issue_write_clash = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sent_q       <= '0;
      wr_beat1_q         <= 1'b0;
      wr_id_q            <= '0;
      wr_line_q          <= '0;
      release_expected_q <= 1'b0;
      release_slot_q     <= '0;
      wbuf_read_slots.delete();
    end else begin
      if (wr_take && home_mem_wr.beat) write_sent_q[HOME_WRITE_W'(home_mem_wr.id)] <= 1'b1;
      if (wrsp_take) write_sent_q[HOME_WRITE_W'(mem_home_wrsp.id)] <= 1'b0;
      if (wr_take) begin
        wr_beat1_q <= !home_mem_wr.beat;
        wr_id_q    <= home_mem_wr.id;
        wr_line_q  <= home_mem_wr.line;
      end
      release_expected_q <= wr_take && home_mem_wr.beat;
      if (wr_take && home_mem_wr.beat && (wbuf_read_slots.size() != 0)) begin
        release_slot_q <= wbuf_read_slots.pop_front();
      end
      if (mem_data_wbuf_rd_valid && data_mem_wbuf_rd_ready && mem_data_wbuf_rd.beat) begin
        wbuf_read_slots.push_back(mem_data_wbuf_rd.slot);
      end
    end
  end

  // tracked writes as taken from the table, by the id each is given
  logic [     HOME_WRITES-1:0]                  track_busy_q;
  logic [     HOME_LINE_W-1:0]                  track_line_q       [HOME_WRITES];
  logic [     HOME_WBUF_W-1:0]                  track_slot_q       [HOME_WRITES];
  logic [     HOME_WRITES-1:0][            1:0] track_read_q;
  logic [     HOME_WRITES-1:0][            1:0] track_sent_q;
  logic [     HOME_WRITES-1:0]                  track_given_q;
  logic [     HOME_BEAT_W-1:0]                  track_data_q       [HOME_WRITES][2];
  logic [     HOME_WRITES-1:0]                  older_write_q      [   HOME_LTE];
  logic [     HOME_WRITES-1:0]                  older_write_new;
  logic [     HOME_WRITES-1:0]                  track_done_mask;
  logic                                         slot_read_found;
  logic [    HOME_WRITE_W-1:0]                  slot_read_id;
  logic                                         slot_release_found;
  logic [    HOME_WRITE_W-1:0]                  slot_release_id;
  logic                                         data_due_q;
  logic [    HOME_WRITE_W-1:0]                  data_id_q;
  logic                                         data_beat_q;
  logic                                         give_due_q;
  logic [    HOME_WRITE_W-1:0]                  give_id_q;
  logic [    HOME_WRITE_W-1:0]                  wr_write;
  logic [    HOME_WRITE_W-1:0]                  wrsp_write;

  assign wr_write        = HOME_WRITE_W'(home_mem_wr.id);
  assign wrsp_write      = HOME_WRITE_W'(mem_home_wrsp.id);
  assign track_done_mask = wrsp_take ? (HOME_WRITES'(1) << wrsp_write) : '0;

  // writes of the read's line that were taken before it, or in its cycle
  always_comb begin
    for (int w = 0; w < HOME_WRITES; w++) begin
      older_write_new[w] = track_busy_q[w] && (track_line_q[w] == table_mem_read.line);
    end
    if (write_take && (table_mem_write.line == table_mem_read.line)) older_write_new[write_alloc] = 1'b1;
    older_write_new = older_write_new & ~track_done_mask;
  end

  // the write that a write-buffer read or a slot release belongs to
  always_comb begin
    slot_read_found    = 1'b0;
    slot_read_id       = '0;
    slot_release_found = 1'b0;
    slot_release_id    = '0;
    for (int w = 0; w < HOME_WRITES; w++) begin
      if (track_busy_q[w] && !track_given_q[w] && (track_slot_q[w] == mem_data_wbuf_rd.slot)) begin
        slot_read_found = 1'b1;
        slot_read_id    = HOME_WRITE_W'(w);
      end
      if (track_busy_q[w] && !track_given_q[w] &&
          (track_slot_q[w] == mem_data_wbuf_release_slot)) begin
        slot_release_found = 1'b1;
        slot_release_id    = HOME_WRITE_W'(w);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_busy_q  <= '0;
      track_read_q  <= '0;
      track_sent_q  <= '0;
      track_given_q <= '0;
      data_due_q    <= 1'b0;
      give_due_q    <= 1'b0;
      for (int e = 0; e < HOME_LTE; e++) older_write_q[e] <= '0;
    end else begin
      for (int e = 0; e < HOME_LTE; e++) older_write_q[e] <= older_write_q[e] & ~track_done_mask;
      if (read_take) older_write_q[table_mem_read.lte] <= older_write_new;
      if (mem_data_wbuf_rd_valid && data_mem_wbuf_rd_ready && slot_read_found)
        track_read_q[slot_read_id] <= track_read_q[slot_read_id] + 1'b1;
      if (wr_take) track_sent_q[wr_write] <= track_sent_q[wr_write] + 1'b1;
      if (mem_data_wbuf_release_valid && slot_release_found) track_given_q[slot_release_id] <= 1'b1;

      // the response is applied last, because memory can answer a write in the cycle that
      // releases its slot
      if (wrsp_take) begin
        track_busy_q[wrsp_write]  <= 1'b0;
        track_given_q[wrsp_write] <= 1'b0;
        track_read_q[wrsp_write]  <= '0;
        track_sent_q[wrsp_write]  <= '0;
      end
      if (write_take) track_busy_q[write_alloc] <= 1'b1;
      data_due_q <= mem_data_wbuf_rd_valid && data_mem_wbuf_rd_ready && slot_read_found;
      give_due_q <= wr_take && home_mem_wr.beat;
    end
  end

  always_ff @(posedge clk) begin
    if (write_take) begin
      track_line_q[write_alloc] <= table_mem_write.line;
      track_slot_q[write_alloc] <= table_mem_write.slot;
    end
    if (mem_data_wbuf_rd_valid && data_mem_wbuf_rd_ready) begin
      data_id_q   <= slot_read_id;
      data_beat_q <= mem_data_wbuf_rd.beat;
    end
    if (data_due_q) track_data_q[data_id_q][data_beat_q] <= data_mem_wbuf_rdata;
    if (wr_take) give_id_q <= wr_write;
  end

  // a read leaves only once every write of its line taken before it has its response
  a_read_after_older_writes :
  assert property (home_mem_rd_valid |-> older_write_q[HOME_LTE_W'(home_mem_rd.id)] == '0);

  // every tracked write reads its slot once per beat, sends each beat once with its line and
  // the data read, and gives its slot back once, after its second beat
  a_write_id_free :
  assert property (write_take |-> !track_busy_q[write_alloc]);

  a_write_slot_read_once :
  assert property (mem_data_wbuf_rd_valid && data_mem_wbuf_rd_ready |-> slot_read_found &&
      track_read_q[slot_read_id] < 2'd2 && mem_data_wbuf_rd.beat == track_read_q[slot_read_id][0]);

  a_write_beat_once :
  assert property (wr_take |-> track_busy_q[wr_write] &&
      track_sent_q[wr_write] < track_read_q[wr_write] &&
      home_mem_wr.beat == track_sent_q[wr_write][0] && home_mem_wr.line == track_line_q[wr_write]);

  a_write_data_unchanged :
  assert property (wr_take |-> home_mem_wr.data == track_data_q[wr_write][home_mem_wr.beat]);

  a_write_slot_given_once :
  assert property (mem_data_wbuf_release_valid |-> give_due_q && slot_release_found &&
      slot_release_id == give_id_q && track_sent_q[slot_release_id] == 2'd2);

  a_write_given_before_response :
  assert property (wrsp_take |-> track_given_q[wrsp_write] ||
      (mem_data_wbuf_release_valid && slot_release_found && slot_release_id == wrsp_write));

  // quiet while the home is not ready
  a_quiet :
  assert property (!home_ready |-> !mem_table_read_ready && !mem_table_write_ready &&
      !home_mem_rdata_ready && !home_mem_wrsp_ready && !home_mem_rd_valid && !home_mem_wr_valid);

  // reads
  a_read_one_per_entry :
  assert property (read_take |-> !read_open_q[table_mem_read.lte]);

  a_read_lte_range :
  assert property (read_take |-> int'(table_mem_read.lte) < HOME_LTE);

  a_write_not_over_pending_read :
  assert property (write_take |-> !read_line_clash);

  a_read_after_write :
  assert property (home_mem_rd_valid |-> !issue_write_clash);

  a_read_issued_once :
  assert property (read_issue |-> read_open_q[HOME_LTE_W'(home_mem_rd.id)] &&
      !read_issued_q[HOME_LTE_W'(home_mem_rd.id)] &&
      home_mem_rd.line == read_line_q[HOME_LTE_W'(home_mem_rd.id)]);

  a_rd_stable :
  assert property (home_mem_rd_valid && !mem_home_rd_ready |=> home_mem_rd_valid && $stable(
      home_mem_rd
  ));

  a_rdata_for_issued_read :
  assert property (rdata_take |-> int'(mem_home_rdata.id) < HOME_LTE);

  a_beat_for_issued_read :
  assert property (beat_take |-> read_issued_q[mem_data_beat.lte] &&
      mem_data_beat.beat == read_beat1_q[mem_data_beat.lte]);

  a_beat_stable :
  assert property (mem_data_beat_valid && !data_mem_beat_ready |=> mem_data_beat_valid && $stable(
      mem_data_beat
  ));

  a_read_done_with_beat1 :
  assert property (mem_table_read_done_valid == (beat_take && mem_data_beat.beat));

  a_read_done_lte :
  assert property (mem_table_read_done_valid |-> mem_table_read_done_lte == mem_data_beat.lte);

  a_read_event :
  assert property (mem_regs_read_event == read_issue);

  // writes
  a_write_tracked :
  assert property (wr_take |-> write_busy_q[HOME_WRITE_W'(home_mem_wr.id)]);

  a_wr_id_range :
  assert property (home_mem_wr_valid |-> int'(home_mem_wr.id) < HOME_WRITES);

  a_wr_beat_order :
  assert property (wr_take |-> home_mem_wr.beat == wr_beat1_q);

  a_wr_beat1_same_write :
  assert property (wr_take && home_mem_wr.beat |-> home_mem_wr.id == wr_id_q &&
      home_mem_wr.line == wr_line_q);

  a_wr_stable :
  assert property (home_mem_wr_valid && !mem_home_wr_ready |=> home_mem_wr_valid && $stable(
      home_mem_wr
  ));

  a_wrsp_for_sent_write :
  assert property (wrsp_take |-> int'(mem_home_wrsp.id) < HOME_WRITES &&
      write_sent_q[HOME_WRITE_W'(mem_home_wrsp.id)]);

  a_write_event :
  assert property (mem_regs_write_event == (wr_take && home_mem_wr.beat));

  // write buffer reads
  a_wbuf_data_when_read :
  assert property (data_mem_wbuf_rdata_valid == flight_valid_q);

  // a slot is released once memory has taken the second beat read from it
  a_release_after_beat1 :
  assert property (mem_data_wbuf_release_valid == release_expected_q);

  a_release_slot :
  assert property (mem_data_wbuf_release_valid |-> mem_data_wbuf_release_slot == release_slot_q);

  a_send_queue_room :
  assert property (write_take |-> send_push_ready);

  a_wr_out_room :
  assert property (data_mem_wbuf_rdata_valid |-> wr_out_push_ready);

  a_wbuf_rd_stable :
  assert property (mem_data_wbuf_rd_valid && !data_mem_wbuf_rd_ready && home_ready |=>
      mem_data_wbuf_rd_valid && $stable(
      mem_data_wbuf_rd
  ));

endmodule

bind fau_home_mem fau_home_mem_chk u_fau_home_mem_chk (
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
    .mem_regs_write_event       (mem_regs_write_event),
    .write_busy_q               (write_busy_q),
    .write_line_q               (write_line_q),
    .flight_valid_q             (flight_valid_q),
    .send_push_ready            (send_push_ready),
    .wr_out_push_ready          (wr_out_push_ready),
    .data_mem_wbuf_rdata        (data_mem_wbuf_rdata),
    .write_alloc                (write_alloc)
);
