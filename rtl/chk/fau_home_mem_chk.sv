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
    input logic                                  wr_out_push_ready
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
    .wr_out_push_ready          (wr_out_push_ready)
);
