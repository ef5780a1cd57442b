module fau_home_mem_write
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
    input home_mem_wrsp_t                        mem_home_wrsp,
    input logic                                  watch
);

  fau_home_mem_env u_env (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .home_ready               (home_ready),
      .table_mem_read_valid     (table_mem_read_valid),
      .table_mem_read           (table_mem_read),
      .table_mem_write_valid    (table_mem_write_valid),
      .table_mem_write          (table_mem_write),
      .data_mem_beat_ready      (data_mem_beat_ready),
      .data_mem_wbuf_rd_ready   (data_mem_wbuf_rd_ready),
      .data_mem_wbuf_rdata_valid(data_mem_wbuf_rdata_valid),
      .data_mem_wbuf_rdata      (data_mem_wbuf_rdata),
      .mem_home_rd_ready        (mem_home_rd_ready),
      .mem_home_rdata_valid     (mem_home_rdata_valid),
      .mem_home_rdata           (mem_home_rdata),
      .mem_home_wr_ready        (mem_home_wr_ready),
      .mem_home_wrsp_valid      (mem_home_wrsp_valid),
      .mem_home_wrsp            (mem_home_wrsp)
  );

  logic                                       watch_take;
  logic                                       watch_open_q;
  logic                                       watch_done_q;
  logic                [  HOME_WRITE_W-1:0]   watch_id_q;
  logic                [   HOME_LINE_W-1:0]   watch_line_q;
  logic                [   HOME_WBUF_W-1:0]   watch_slot_q;
  logic                [               1:0]   read_beats_q;
  logic                [               1:0]   sent_beats_q;
  logic                                       released_q;
  logic                                       data_due_q;
  logic                                       data_beat_q;
  logic                [1:0][HOME_BEAT_W-1:0] data_q;
  logic                                       buf_read;
  logic                                       mem_beat;
  logic                                       slot_release;

  // one tracked write of free choice, from acceptance to its response
  assign watch_take = watch && u_env.write_take && !watch_open_q && !watch_done_q;
  assign buf_read = watch_open_q && !released_q && u_env.wbuf_rd_take &&
      (u_env.mem_data_wbuf_rd.slot == watch_slot_q);
  assign mem_beat = watch_open_q && u_env.wr_take &&
      (u_env.home_mem_wr.id == HOME_MEM_ID_W'(watch_id_q));
  assign slot_release = watch_open_q && !released_q && u_env.mem_data_wbuf_release_valid &&
      (u_env.mem_data_wbuf_release_slot == watch_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_open_q <= 1'b0;
      watch_done_q <= 1'b0;
      watch_id_q   <= '0;
      watch_line_q <= '0;
      watch_slot_q <= '0;
      read_beats_q <= '0;
      sent_beats_q <= '0;
      released_q   <= 1'b0;
      data_due_q   <= 1'b0;
      data_beat_q  <= 1'b0;
    end else begin
      if (watch_take) begin
        watch_open_q <= 1'b1;
        watch_id_q   <= u_env.u_dut.write_alloc;
        watch_line_q <= table_mem_write.line;
        watch_slot_q <= table_mem_write.slot;
      end else if (watch_open_q && u_env.wrsp_take &&
                   (HOME_WRITE_W'(mem_home_wrsp.id) == watch_id_q)) begin
        watch_open_q <= 1'b0;
        watch_done_q <= 1'b1;
      end
      if (buf_read) read_beats_q <= read_beats_q + 1'b1;
      if (mem_beat) sent_beats_q <= sent_beats_q + 1'b1;
      if (slot_release) released_q <= 1'b1;
      data_due_q <= buf_read;
      if (buf_read) data_beat_q <= u_env.mem_data_wbuf_rd.beat;
    end
  end

  always_ff @(posedge clk) begin
    if (data_due_q) data_q[data_beat_q] <= data_mem_wbuf_rdata;
  end

  // checks
  always_comb begin
    if (rst_n) begin
      if (buf_read) begin
        assert (read_beats_q < 2'd2);
        assert (u_env.mem_data_wbuf_rd.beat == read_beats_q[0]);
      end
      if (mem_beat) begin
        assert (sent_beats_q < read_beats_q);
        assert (u_env.home_mem_wr.beat == sent_beats_q[0]);
        assert (u_env.home_mem_wr.line == watch_line_q);
        assert (u_env.home_mem_wr.data == data_q[sent_beats_q[0]]);
      end
      if (slot_release) assert (sent_beats_q == 2'd2);
      if (watch_open_q && u_env.wrsp_take && (HOME_WRITE_W'(mem_home_wrsp.id) == watch_id_q))
        assert (released_q || slot_release);
    end
  end

  // induction strengthening
  always_comb begin
    if (rst_n && !watch_open_q && !watch_done_q) begin
      assert ((read_beats_q == '0) && (sent_beats_q == '0) && !released_q && !data_due_q);
    end
    if (rst_n && watch_open_q) begin
      assert (u_env.u_dut.write_busy_q[watch_id_q]);
      assert (u_env.u_dut.write_line_q[watch_id_q] == watch_line_q);
      assert (u_env.u_dut.write_slot_q[watch_id_q] == watch_slot_q);
      assert (u_env.slot_given_q[watch_id_q] == released_q);
      assert (u_env.beats_read[watch_id_q] == 4'(read_beats_q));
      assert (u_env.write_taken_q[watch_id_q] == sent_beats_q);
      assert (sent_beats_q <= read_beats_q);
      if (released_q) assert (sent_beats_q == 2'd2);
      if (data_due_q) assert (u_env.u_dut.flight_valid_q && (u_env.u_dut.flight_q.id == watch_id_q));
      if (u_env.u_dut.flight_valid_q && (u_env.u_dut.flight_q.id == watch_id_q))
        assert (data_due_q && (u_env.u_dut.flight_q.beat == data_beat_q));
      for (int i = 0; i < 4; i++) begin
        if (u_env.out_slot_valid[i] && (u_env.out_id[i] == HOME_MEM_ID_W'(watch_id_q))) begin
          assert (u_env.u_dut.u_wr_out_fifo.mem_q[i][HOME_WBUF_W-1:0] == watch_slot_q);
          assert (u_env.u_dut.u_wr_out_fifo.mem_q[i][HOME_WBUF_W+HOME_BEAT_W+1+:HOME_LINE_W]
              == watch_line_q);
          assert (u_env.u_dut.u_wr_out_fifo.mem_q[i][HOME_WBUF_W+:HOME_BEAT_W]
              == data_q[u_env.out_beat[i]]);
        end
      end
      if (u_env.u_dut.flight_valid_q && (u_env.u_dut.flight_q.id == watch_id_q)) begin
        assert (u_env.u_dut.flight_q.slot == watch_slot_q);
        assert (u_env.u_dut.flight_q.line == watch_line_q);
      end
      for (int w = 0; w < HOME_WRITES; w++) begin
        if ((w != int'(watch_id_q)) && u_env.u_dut.write_busy_q[w] && !u_env.slot_given_q[w] &&
            !released_q)
          assert (u_env.u_dut.write_slot_q[w] != watch_slot_q);
      end
    end
  end

endmodule
