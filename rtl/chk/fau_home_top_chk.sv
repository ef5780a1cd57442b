module fau_home_top_chk
  import fau_home_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      agent_home_req_valid,
    input home_req_t agent_home_req,
    input logic      home_agent_req_ready,

    input logic                   home_agent_fill_valid,
    input home_fill_t             home_agent_fill,
    input logic [HOME_AGENTS-1:0] agent_home_fill_ready,

    input logic      agent_home_ack_valid,
    input home_ack_t agent_home_ack,
    input logic      home_agent_ack_ready,

    input logic     agent_home_wb_valid,
    input home_wb_t agent_home_wb,
    input logic     home_agent_wb_ready,

    input logic                   home_agent_snp_valid,
    input home_snp_t              home_agent_snp,
    input logic [HOME_AGENTS-1:0] agent_home_snp_ready,

    input logic         agent_home_snprsp_valid,
    input home_snprsp_t agent_home_snprsp,
    input logic         home_agent_snprsp_ready,

    input logic [HOME_AGENTS-1:0] agent_home_ready,

    input logic            home_mem_rd_valid,
    input home_mem_rd_t    home_mem_rd,
    input logic            mem_home_rd_ready,
    input logic            mem_home_rdata_valid,
    input home_mem_rdata_t mem_home_rdata,
    input logic            home_mem_rdata_ready,

    input logic           home_mem_wr_valid,
    input home_mem_wr_t   home_mem_wr,
    input logic           mem_home_wr_ready,
    input logic           mem_home_wrsp_valid,
    input home_mem_wrsp_t mem_home_wrsp,
    input logic           home_mem_wrsp_ready,

    input logic home_apb_pready,
    input logic home_ready
);

  localparam int unsigned READY_CYCLES = 136;
  localparam int unsigned COUNT_W = 8;

  localparam int unsigned TRKS = 2 ** HOME_TRK_W;

  typedef logic [HOME_LINE_W-1:0] line_t;

  // transfers
  logic                                            req_take;
  logic                                            fill_take;
  logic                                            ack_take;
  logic                                            wb_take;
  logic                                            snp_take;
  logic                                            snprsp_take;
  logic                                            mem_rd_take;
  logic                                            rdata_take;
  logic                                            mem_wr_take;
  logic                                            wrsp_take;

  // previous cycle of every channel with a hold rule
  logic                                            req_wait_q;
  home_req_t                                       req_last_q;
  logic                                            ack_wait_q;
  home_ack_t                                       ack_last_q;
  logic                                            wb_wait_q;
  home_wb_t                                        wb_last_q;
  logic                                            snprsp_wait_q;
  home_snprsp_t                                    snprsp_last_q;
  logic                                            rdata_wait_q;
  home_mem_rdata_t                                 rdata_last_q;
  logic                                            wrsp_wait_q;
  home_mem_wrsp_t                                  wrsp_last_q;
  logic                                            mem_rd_wait_q;
  home_mem_rd_t                                    mem_rd_last_q;
  logic                                            mem_wr_wait_q;
  home_mem_wr_t                                    mem_wr_last_q;

  // cycles since the reset release, saturating
  logic            [         COUNT_W-1:0]          since_release_q;

  // requests waiting for their fill, by agent and tracker
  logic            [     HOME_AGENTS-1:0][TRKS-1:0]  req_open_q;
  logic            [     HOME_AGENTS-1:0][TRKS-1:0]  req_own_q;
  line_t                                           req_line_q      [HOME_AGENTS][TRKS];

  // fill beats by agent, and agent readies of the cycle before
  logic            [     HOME_AGENTS-1:0]          fill_second_q;
  logic            [      HOME_TRK_W-1:0]          fill_trk_q      [HOME_AGENTS];
  line_t                                           fill_line;
  logic            [     HOME_AGENTS-1:0]          agent_ready_q;

  // CompAcks owed from the first fill beat on, by agent and tracker. A tracker that is reused
  // before the CompAck of its previous fill replaces that record, so the older fill goes unchecked.
  logic            [     HOME_AGENTS-1:0][TRKS-1:0]  ack_owed_q;
  line_t                                           ack_line_q      [HOME_AGENTS][TRKS];
  logic                                            snp_line_owed;

  // open snoops by agent and id
  logic            [     HOME_AGENTS-1:0][HOME_LTE-1:0] snp_open_q;
  line_t                                           snp_line_q      [HOME_AGENTS][HOME_LTE];
  logic                                            snp_line_open;
  logic                                            snp_last_beat;

  // memory reads and writes in flight
  logic            [        HOME_LTE-1:0]          rd_open_q;
  logic            [        HOME_LTE-1:0]          rd_second_q;
  logic            [      HOME_WRITES-1:0]         wr_open_q;
  line_t                                           wr_line_q       [HOME_WRITES];
  logic                                            wr_second_q;
  home_mem_wr_t                                    wr_first_q;
  logic                                            rd_line_written;

  // ids as table indices, range checked by the assertions
  logic [HOME_LTE_W-1:0] snp_id;
  logic [HOME_LTE_W-1:0] snprsp_id;
  logic [HOME_LTE_W-1:0] rd_id;
  logic [HOME_LTE_W-1:0] rdata_id;
  logic [HOME_WRITE_W-1:0] wr_id;
  logic [HOME_WRITE_W-1:0] wrsp_id;

  assign snp_id = home_agent_snp.id[HOME_LTE_W-1:0];
  assign snprsp_id = agent_home_snprsp.id[HOME_LTE_W-1:0];
  assign rd_id = home_mem_rd.id[HOME_LTE_W-1:0];
  assign rdata_id = mem_home_rdata.id[HOME_LTE_W-1:0];
  assign wr_id = home_mem_wr.id[HOME_WRITE_W-1:0];
  assign wrsp_id = mem_home_wrsp.id[HOME_WRITE_W-1:0];

  assign req_take = agent_home_req_valid && home_agent_req_ready;
  assign fill_take = home_agent_fill_valid && agent_home_fill_ready[home_agent_fill.agent];
  assign ack_take = agent_home_ack_valid && home_agent_ack_ready;
  assign wb_take = agent_home_wb_valid && home_agent_wb_ready;
  assign snp_take = home_agent_snp_valid && agent_home_snp_ready[home_agent_snp.agent];
  assign snprsp_take = agent_home_snprsp_valid && home_agent_snprsp_ready;
  assign mem_rd_take = home_mem_rd_valid && mem_home_rd_ready;
  assign rdata_take = mem_home_rdata_valid && home_mem_rdata_ready;
  assign mem_wr_take = home_mem_wr_valid && mem_home_wr_ready;
  assign wrsp_take = mem_home_wrsp_valid && home_mem_wrsp_ready;

  // hold tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q    <= 1'b0;
      ack_wait_q    <= 1'b0;
      wb_wait_q     <= 1'b0;
      snprsp_wait_q <= 1'b0;
      rdata_wait_q  <= 1'b0;
      wrsp_wait_q   <= 1'b0;
      mem_rd_wait_q <= 1'b0;
      mem_wr_wait_q <= 1'b0;
    end else begin
      req_wait_q    <= agent_home_req_valid && !home_agent_req_ready;
      ack_wait_q    <= agent_home_ack_valid && !home_agent_ack_ready;
      wb_wait_q     <= agent_home_wb_valid && !home_agent_wb_ready;
      snprsp_wait_q <= agent_home_snprsp_valid && !home_agent_snprsp_ready;
      rdata_wait_q  <= mem_home_rdata_valid && !home_mem_rdata_ready;
      wrsp_wait_q   <= mem_home_wrsp_valid && !home_mem_wrsp_ready;
      mem_rd_wait_q <= home_mem_rd_valid && !mem_home_rd_ready;
      mem_wr_wait_q <= home_mem_wr_valid && !mem_home_wr_ready;
    end
  end

  always_ff @(posedge clk) begin
    req_last_q    <= agent_home_req;
    ack_last_q    <= agent_home_ack;
    wb_last_q     <= agent_home_wb;
    snprsp_last_q <= agent_home_snprsp;
    rdata_last_q  <= mem_home_rdata;
    wrsp_last_q   <= mem_home_wrsp;
    mem_rd_last_q <= home_mem_rd;
    mem_wr_last_q <= home_mem_wr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_release_q <= '0;
    else if (since_release_q != '1) since_release_q <= since_release_q + 1'b1;
  end

  // requests and fills
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_open_q    <= '0;
      req_own_q     <= '0;
      fill_second_q <= '0;
      agent_ready_q <= '0;
    end else begin
      agent_ready_q <= agent_home_ready;
      if (req_take && agent_home_ready[agent_home_req.agent] &&
          (agent_home_req.op inside {HOME_OP_READ_SHARED, HOME_OP_READ_OWN})) begin
        req_open_q[agent_home_req.agent][agent_home_req.trk] <= 1'b1;
        req_own_q[agent_home_req.agent][agent_home_req.trk] <= agent_home_req.op == HOME_OP_READ_OWN;
      end
      if (fill_take) begin
        fill_second_q[home_agent_fill.agent] <= !home_agent_fill.beat;
        if (home_agent_fill.beat) req_open_q[home_agent_fill.agent][home_agent_fill.trk] <= 1'b0;
      end
      for (int a = 0; a < HOME_AGENTS; a++) begin
        if (!agent_home_ready[a]) begin
          req_open_q[a]    <= '0;
          fill_second_q[a] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_take) req_line_q[agent_home_req.agent][agent_home_req.trk] <= agent_home_req.line;
    if (fill_take) fill_trk_q[home_agent_fill.agent] <= home_agent_fill.trk;
  end

  assign fill_line = req_line_q[home_agent_fill.agent][home_agent_fill.trk];

  // CompAcks owed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_owed_q <= '0;
    end else begin
      if (ack_take) begin
        for (int t = 0; t < TRKS; t++) begin
          if (ack_line_q[agent_home_ack.agent][t] == agent_home_ack.line)
            ack_owed_q[agent_home_ack.agent][t] <= 1'b0;
        end
      end
      if (fill_take && !home_agent_fill.beat) ack_owed_q[home_agent_fill.agent][home_agent_fill.trk] <= 1'b1;
      for (int a = 0; a < HOME_AGENTS; a++) begin
        if (!agent_home_ready[a]) ack_owed_q[a] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_take && !home_agent_fill.beat) ack_line_q[home_agent_fill.agent][home_agent_fill.trk] <= fill_line;
  end

  always_comb begin
    snp_line_owed = 1'b0;
    if (home_agent_snp_valid) begin
      for (int a = 0; a < HOME_AGENTS; a++) begin
        for (int t = 0; t < TRKS; t++) begin
          if (ack_owed_q[a][t] && (ack_line_q[a][t] == home_agent_snp.line)) snp_line_owed = 1'b1;
        end
      end
    end
  end

  // snoops open until their last response beat
  assign snp_last_beat = !agent_home_snprsp.hit || agent_home_snprsp.beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_open_q <= '0;
    end else begin
      if (snprsp_take && snp_last_beat && (int'(agent_home_snprsp.id) < HOME_LTE)) begin
        snp_open_q[agent_home_snprsp.agent][snprsp_id] <= 1'b0;
      end
      if (snp_take && (int'(home_agent_snp.id) < HOME_LTE)) begin
        snp_open_q[home_agent_snp.agent][snp_id] <= 1'b1;
      end
      for (int a = 0; a < HOME_AGENTS; a++) begin
        if (!agent_home_ready[a]) snp_open_q[a] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snp_take && (int'(home_agent_snp.id) < HOME_LTE)) begin
      snp_line_q[home_agent_snp.agent][snp_id] <= home_agent_snp.line;
    end
  end

  always_comb begin
    snp_line_open = 1'b0;
    for (int i = 0; i < HOME_LTE; i++) begin
      if (snp_open_q[home_agent_snp.agent][i] && (snp_line_q[home_agent_snp.agent][i] == home_agent_snp.line))
        snp_line_open = 1'b1;
    end
  end

  // memory reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open_q   <= '0;
      rd_second_q <= '0;
    end else begin
      if (rdata_take && (int'(mem_home_rdata.id) < HOME_LTE)) begin
        rd_second_q[rdata_id] <= !mem_home_rdata.beat;
        if (mem_home_rdata.beat) rd_open_q[rdata_id] <= 1'b0;
      end
      if (mem_rd_take && (int'(home_mem_rd.id) < HOME_LTE)) begin
        rd_open_q[rd_id]   <= 1'b1;
        rd_second_q[rd_id] <= 1'b0;
      end
    end
  end

  // memory writes, open from the first beat to the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open_q   <= '0;
      wr_second_q <= 1'b0;
      wr_first_q  <= '0;
    end else begin
      if (wrsp_take && (int'(mem_home_wrsp.id) < HOME_WRITES)) wr_open_q[wrsp_id] <= 1'b0;
      if (mem_wr_take) begin
        wr_second_q <= !home_mem_wr.beat;
        wr_first_q  <= home_mem_wr;
        if (!home_mem_wr.beat && (int'(home_mem_wr.id) < HOME_WRITES))
          wr_open_q[wr_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mem_wr_take && !home_mem_wr.beat && (int'(home_mem_wr.id) < HOME_WRITES)) begin
      wr_line_q[wr_id] <= home_mem_wr.line;
    end
  end

  always_comb begin
    rd_line_written = 1'b0;
    for (int i = 0; i < HOME_WRITES; i++) begin
      if (wr_open_q[i] && (wr_line_q[i] == home_mem_rd.line)) rd_line_written = 1'b1;
    end
  end

  // disable iff samples rst_n, which lint reports as a synchronous use of the reset
  // verilator lint_off SYNCASYNCNET

  // reset and home_ready, which falls at the second rising edge after rst_n
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> ##2 !home_ready);

  a_ready_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_ready == (since_release_q >= COUNT_W'(READY_CYCLES)));

  a_quiet_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
    !home_ready |-> !req_take && !ack_take && !wb_take && !snprsp_take && !rdata_take &&
        !wrsp_take);

  a_quiet_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
    !home_ready |-> !home_agent_fill_valid && !home_agent_snp_valid && !home_mem_rd_valid &&
        !home_mem_wr_valid && !home_apb_pready);

  // agents hold a waiting transfer unless their ready has fallen
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_wait_q && agent_home_ready[req_last_q.agent] |->
        agent_home_req_valid && agent_home_req == req_last_q);

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ack_wait_q && agent_home_ready[ack_last_q.agent] |->
        agent_home_ack_valid && agent_home_ack == ack_last_q);

  a_wb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_wait_q && agent_home_ready[wb_last_q.agent] |->
        agent_home_wb_valid && agent_home_wb == wb_last_q);

  a_snprsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    snprsp_wait_q && agent_home_ready[snprsp_last_q.agent] |->
        agent_home_snprsp_valid && agent_home_snprsp == snprsp_last_q);

  // memory side holds, both directions
  a_rdata_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdata_wait_q |-> mem_home_rdata_valid && mem_home_rdata == rdata_last_q);

  a_wrsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrsp_wait_q |-> mem_home_wrsp_valid && mem_home_wrsp == wrsp_last_q);

  a_mem_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_rd_wait_q |-> home_mem_rd_valid && home_mem_rd == mem_rd_last_q);

  a_mem_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_wr_wait_q |-> home_mem_wr_valid && home_mem_wr == mem_wr_last_q);

  // fills and snoops reach only agents out of reset, save in the cycle the ready falls, which
  // the home sees one cycle late
  a_fill_agent_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take |-> agent_home_ready[home_agent_fill.agent] || agent_ready_q[home_agent_fill.agent]);

  a_snp_agent_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_take |-> agent_home_ready[home_agent_snp.agent] || agent_ready_q[home_agent_snp.agent]);

  // fill beats, consecutive among the fills of one agent
  a_fill_for_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take |-> req_open_q[home_agent_fill.agent][home_agent_fill.trk]);

  a_fill_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take |-> (home_agent_fill.grant == HOME_GRANT_OWNED) ==
        req_own_q[home_agent_fill.agent][home_agent_fill.trk]);

  a_fill_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take && !fill_second_q[home_agent_fill.agent] |-> !home_agent_fill.beat);

  a_fill_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take && fill_second_q[home_agent_fill.agent] |-> home_agent_fill.beat &&
        home_agent_fill.trk == fill_trk_q[home_agent_fill.agent]);

  // snoops
  a_snp_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_agent_snp_valid |-> int'(home_agent_snp.id) < HOME_LTE);

  a_snp_one_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) snp_take |-> !snp_line_open);

  a_snp_not_before_ack :
  assert property (@(posedge clk) disable iff (!rst_n) snp_take |-> !snp_line_owed);

  // memory reads
  a_mem_rd_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_mem_rd_valid |-> int'(home_mem_rd.id) < HOME_LTE);

  a_mem_rd_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rd_take |-> !rd_open_q[rd_id]);

  a_mem_rd_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rd_take |-> !rd_line_written);

  a_rdata_for_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdata_take |-> int'(mem_home_rdata.id) < HOME_LTE && rd_open_q[rdata_id] &&
        mem_home_rdata.beat == rd_second_q[rdata_id]);

  // memory writes
  a_mem_wr_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    home_mem_wr_valid |-> int'(home_mem_wr.id) < HOME_WRITES);

  a_mem_wr_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_wr_take && !wr_second_q |-> !home_mem_wr.beat && !wr_open_q[wr_id]);

  a_mem_wr_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_wr_take && wr_second_q |-> home_mem_wr.beat && home_mem_wr.id == wr_first_q.id &&
        home_mem_wr.line == wr_first_q.line);

  a_wrsp_for_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrsp_take |-> int'(mem_home_wrsp.id) < HOME_WRITES && wr_open_q[wrsp_id] &&
        !(wr_second_q && mem_home_wrsp.id == wr_first_q.id));

  // verilator lint_on SYNCASYNCNET

endmodule

bind fau_home_top fau_home_top_chk u_fau_home_top_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .agent_home_req_valid   (agent_home_req_valid),
    .agent_home_req         (agent_home_req),
    .home_agent_req_ready   (home_agent_req_ready),
    .home_agent_fill_valid  (home_agent_fill_valid),
    .home_agent_fill        (home_agent_fill),
    .agent_home_fill_ready  (agent_home_fill_ready),
    .agent_home_ack_valid   (agent_home_ack_valid),
    .agent_home_ack         (agent_home_ack),
    .home_agent_ack_ready   (home_agent_ack_ready),
    .agent_home_wb_valid    (agent_home_wb_valid),
    .agent_home_wb          (agent_home_wb),
    .home_agent_wb_ready    (home_agent_wb_ready),
    .home_agent_snp_valid   (home_agent_snp_valid),
    .home_agent_snp         (home_agent_snp),
    .agent_home_snp_ready   (agent_home_snp_ready),
    .agent_home_snprsp_valid(agent_home_snprsp_valid),
    .agent_home_snprsp      (agent_home_snprsp),
    .home_agent_snprsp_ready(home_agent_snprsp_ready),
    .agent_home_ready       (agent_home_ready),
    .home_mem_rd_valid      (home_mem_rd_valid),
    .home_mem_rd            (home_mem_rd),
    .mem_home_rd_ready      (mem_home_rd_ready),
    .mem_home_rdata_valid   (mem_home_rdata_valid),
    .mem_home_rdata         (mem_home_rdata),
    .home_mem_rdata_ready   (home_mem_rdata_ready),
    .home_mem_wr_valid      (home_mem_wr_valid),
    .home_mem_wr            (home_mem_wr),
    .mem_home_wr_ready      (mem_home_wr_ready),
    .mem_home_wrsp_valid    (mem_home_wrsp_valid),
    .mem_home_wrsp          (mem_home_wrsp),
    .home_mem_wrsp_ready    (home_mem_wrsp_ready),
    .home_apb_pready        (home_apb_pready),
    .home_ready             (home_ready)
);
