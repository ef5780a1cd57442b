module fau_home_mem_order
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

  logic                                     read_take;
  logic                                     write_take;
  logic                                     rd_take;
  logic                                     wrsp_take;
  logic                                     watch_take;
  logic                                     watch_open_q;
  logic                                     watch_done_q;
  logic                [HOME_WRITE_W-1:0]   watch_id_q;
  logic                [ HOME_LINE_W-1:0]   watch_line_q;
  logic                [    HOME_LTE-1:0]   older_q;
  logic                [    HOME_LTE-1:0]   pending_q;
  logic                [ HOME_LINE_W-1:0]   pending_line_q [HOME_LTE];

  // read data beats waiting for the fill buffer, per line table entry
  localparam int unsigned RDATA_DEPTH = 2;

  logic                [ RDATA_DEPTH-1:0]   rdata_slot_valid;
  home_mem_rdata_t                          rdata_slot     [RDATA_DEPTH];
  logic                [    HOME_LTE-1:0][1:0] rdata_beats;
  logic                [    HOME_LTE-1:0]   rdata_beat1;

  for (genvar i = 0; i < RDATA_DEPTH; i++) begin : g_rdata_slot
    assign rdata_slot_valid[i] = (2'(1'(1'(i) - u_env.u_dut.u_rdata_fifo.rd_ptr_q)) <
        u_env.u_dut.u_rdata_fifo.count_q);
    assign rdata_slot[i] = u_env.u_dut.u_rdata_fifo.mem_q[i];
  end

  always_comb begin
    for (int e = 0; e < HOME_LTE; e++) begin
      rdata_beats[e] = '0;
      rdata_beat1[e] = 1'b0;
      for (int i = 0; i < RDATA_DEPTH; i++) begin
        if (rdata_slot_valid[i] && (rdata_slot[i].id == HOME_MEM_ID_W'(e))) begin
          rdata_beats[e] = rdata_beats[e] + 1'b1;
          if (rdata_slot[i].beat) rdata_beat1[e] = 1'b1;
        end
      end
    end
  end

  assign read_take  = u_env.read_take;
  assign write_take = u_env.write_take;
  assign rd_take    = u_env.rd_take;
  assign wrsp_take  = u_env.wrsp_take;

  // one tracked write of free choice, known by the id it is given
  assign watch_take = watch && write_take && !watch_open_q && !watch_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_open_q <= 1'b0;
      watch_done_q <= 1'b0;
      watch_id_q   <= '0;
      watch_line_q <= '0;
    end else begin
      if (watch_take) begin
        watch_open_q <= 1'b1;
        watch_id_q   <= u_env.u_dut.write_alloc;
        watch_line_q <= table_mem_write.line;
      end else if (watch_open_q && wrsp_take && (HOME_WRITE_W'(mem_home_wrsp.id) == watch_id_q)) begin
        watch_open_q <= 1'b0;
        watch_done_q <= 1'b1;
      end
    end
  end

  // reads accepted before the tracked write, and reads not yet issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q   <= '0;
      pending_q <= '0;
    end else begin
      for (int e = 0; e < HOME_LTE; e++) begin
        if (watch_take) older_q[e] <= pending_q[e] && (pending_line_q[e] == table_mem_write.line);
        if (rd_take && (HOME_LTE_W'(u_env.home_mem_rd.id) == HOME_LTE_W'(e))) begin
          older_q[e]   <= 1'b0;
          pending_q[e] <= 1'b0;
        end
      end
      if (read_take) pending_q[table_mem_read.lte] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) pending_line_q[table_mem_read.lte] <= table_mem_read.line;
  end

  // checks
  always_comb begin
    if (rst_n) begin
      if (u_env.home_mem_rd_valid && watch_open_q && (u_env.home_mem_rd.line == watch_line_q))
        assert (older_q[HOME_LTE_W'(u_env.home_mem_rd.id)]);
      if (rd_take) begin
        assert (pending_q[HOME_LTE_W'(u_env.home_mem_rd.id)]);
        assert (u_env.home_mem_rd.line == pending_line_q[HOME_LTE_W'(u_env.home_mem_rd.id)]);
      end
    end
  end

  // induction strengthening
  always_comb begin
    if (rst_n) begin
      if (watch_open_q) begin
        assert (u_env.u_dut.write_busy_q[watch_id_q]);
        assert (u_env.u_dut.write_line_q[watch_id_q] == watch_line_q);
      end
      for (int w = 0; w < HOME_WRITES; w++) begin
        if (u_env.write_sent_q[w]) assert (u_env.u_dut.write_busy_q[w]);
      end
      for (int e = 0; e < HOME_LTE; e++) begin
        if (pending_q[e]) assert (u_env.read_open_q[e] && !u_env.read_sent_q[e]);
        if (u_env.read_sent_q[e]) assert (u_env.read_open_q[e]);
        if (older_q[e]) assert (pending_q[e] && (pending_line_q[e] == watch_line_q));
        if (u_env.u_dut.read_pending_q[e]) begin
          assert (pending_q[e] && (u_env.u_dut.read_line_q[e] == pending_line_q[e]));
          assert (!(u_env.u_dut.rd_valid_q && (HOME_LTE_W'(u_env.u_dut.rd_q.id) == HOME_LTE_W'(e))));
          assert (u_env.u_dut.read_blocked_q[e] == (u_env.u_dut.read_block_q[e] != '0));
          if (watch_open_q && !older_q[e] && (pending_line_q[e] == watch_line_q))
            assert (u_env.u_dut.read_block_q[e][watch_id_q]);
        end
        if (pending_q[e] && !u_env.u_dut.read_pending_q[e]) begin
          assert (u_env.u_dut.rd_valid_q && (HOME_LTE_W'(u_env.u_dut.rd_q.id) == HOME_LTE_W'(e)));
          assert (u_env.u_dut.rd_q.line == pending_line_q[e]);
        end
        for (int w = 0; w < HOME_WRITES; w++) begin
          if (u_env.u_dut.read_block_q[e][w]) assert (u_env.u_dut.write_busy_q[w]);
        end
      end
      for (int e = 0; e < HOME_LTE; e++) begin
        if (u_env.read_beat1_q[e]) assert (u_env.read_sent_q[e]);
        if (!u_env.read_open_q[e] || pending_q[e] || (u_env.read_sent_q[e] && !u_env.read_beat1_q[e]))
          assert (rdata_beats[e] == 2'd0);
        else if (u_env.read_sent_q[e]) assert ((rdata_beats[e] <= 2'd1) && !rdata_beat1[e]);
        else assert (rdata_beat1[e] && (rdata_beats[e] >= 2'd1));
      end
      for (int i = 0; i < RDATA_DEPTH; i++) begin
        if (rdata_slot_valid[i]) assert (int'(rdata_slot[i].id) < HOME_LTE);
      end
      if ((u_env.u_dut.u_rdata_fifo.count_q == 2'd2) && (rdata_slot[0].id == rdata_slot[1].id))
        assert (!rdata_slot[u_env.u_dut.u_rdata_fifo.rd_ptr_q].beat);
      assert (u_env.u_dut.u_rdata_fifo.count_q <= 2'(RDATA_DEPTH));
      assert (u_env.u_dut.u_rdata_fifo.wr_ptr_q
          == 1'(u_env.u_dut.u_rdata_fifo.rd_ptr_q + u_env.u_dut.u_rdata_fifo.count_q));
      if (u_env.u_dut.rd_valid_q) begin
        assert (int'(u_env.u_dut.rd_q.id) < HOME_LTE);
        assert (pending_q[HOME_LTE_W'(u_env.u_dut.rd_q.id)]);
        assert (!u_env.u_dut.read_pending_q[HOME_LTE_W'(u_env.u_dut.rd_q.id)]);
      end
    end
  end

endmodule
