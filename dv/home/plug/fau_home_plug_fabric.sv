module fau_home_plug_fabric
  import fau_pkg::*;
  import fau_home_pkg::*;
#(
    parameter int unsigned FILL_DEPTH  = 4,
    parameter int unsigned SNOOP_DEPTH = 2
) (
    input logic clk,
    fau_tb_if bus,
    fau_home_plug_if plug
);

  localparam logic [HOME_AGENT_W-1:0] FAU_AGENT = '0;

  home_req_t    fau_req;
  home_ack_t    fau_ack;
  home_wb_t     fau_wb;
  home_snprsp_t fau_snprsp;

  // agent 0 channels with the id added
  always_comb begin
    fau_req.agent = FAU_AGENT;
    fau_req.trk = HOME_TRK_W'(bus.fau_home_req.trk);
    fau_req.op = HOME_OP_READ_OWN;
    fau_req.line = bus.fau_home_req.line;

    fau_ack.agent = FAU_AGENT;
    fau_ack.line = bus.fau_home_ack_line;

    fau_wb.agent = FAU_AGENT;
    fau_wb.line = bus.fau_home_wb.line;
    fau_wb.beat = bus.fau_home_wb.beat;
    fau_wb.dirty = bus.fau_home_wb.dirty;
    fau_wb.data = bus.fau_home_wb.data;

    fau_snprsp.agent = FAU_AGENT;
    fau_snprsp.id = bus.fau_home_snprsp.id;
    fau_snprsp.hit = bus.fau_home_snprsp.hit;
    fau_snprsp.kept = 1'b0;
    fau_snprsp.beat = bus.fau_home_snprsp.beat;
    fau_snprsp.data = bus.fau_home_snprsp.data;
  end

  // upstream channels
  fau_home_plug_mux #(
      .T(home_req_t)
  ) u_req_mux (
      .clk        (clk),
      .rst_n      (plug.rst_n),
      .fau_alive  (bus.fau_ready),
      .fau_valid  (bus.fau_home_req_valid),
      .fau_data   (fau_req),
      .fau_last   (1'b1),
      .fau_ready  (bus.home_fau_req_ready),
      .model_valid(plug.model_fabric_req_valid),
      .model_data (plug.model_fabric_req),
      .model_last (1'b1),
      .model_ready(plug.fabric_model_req_ready),
      .out_valid  (plug.agent_home_req_valid),
      .out_data   (plug.agent_home_req),
      .out_ready  (plug.home_agent_req_ready)
  );

  fau_home_plug_mux #(
      .T(home_ack_t)
  ) u_ack_mux (
      .clk        (clk),
      .rst_n      (plug.rst_n),
      .fau_alive  (bus.fau_ready),
      .fau_valid  (bus.fau_home_ack_valid),
      .fau_data   (fau_ack),
      .fau_last   (1'b1),
      .fau_ready  (bus.home_fau_ack_ready),
      .model_valid(plug.model_fabric_ack_valid),
      .model_data (plug.model_fabric_ack),
      .model_last (1'b1),
      .model_ready(plug.fabric_model_ack_ready),
      .out_valid  (plug.agent_home_ack_valid),
      .out_data   (plug.agent_home_ack),
      .out_ready  (plug.home_agent_ack_ready)
  );

  fau_home_plug_mux #(
      .T(home_wb_t)
  ) u_wb_mux (
      .clk        (clk),
      .rst_n      (plug.rst_n),
      .fau_alive  (bus.fau_ready),
      .fau_valid  (bus.fau_home_wb_valid),
      .fau_data   (fau_wb),
      .fau_last   (bus.fau_home_wb.beat),
      .fau_ready  (bus.home_fau_wb_ready),
      .model_valid(plug.model_fabric_wb_valid),
      .model_data (plug.model_fabric_wb),
      .model_last (plug.model_fabric_wb.beat),
      .model_ready(plug.fabric_model_wb_ready),
      .out_valid  (plug.agent_home_wb_valid),
      .out_data   (plug.agent_home_wb),
      .out_ready  (plug.home_agent_wb_ready)
  );

  fau_home_plug_mux #(
      .T(home_snprsp_t)
  ) u_snprsp_mux (
      .clk        (clk),
      .rst_n      (plug.rst_n),
      .fau_alive  (bus.fau_ready),
      .fau_valid  (bus.fau_home_snprsp_valid),
      .fau_data   (fau_snprsp),
      .fau_last   (!bus.fau_home_snprsp.hit || bus.fau_home_snprsp.beat),
      .fau_ready  (bus.home_fau_snprsp_ready),
      .model_valid(plug.model_fabric_snprsp_valid),
      .model_data (plug.model_fabric_snprsp),
      .model_last (!plug.model_fabric_snprsp.hit || plug.model_fabric_snprsp.beat),
      .model_ready(plug.fabric_model_snprsp_ready),
      .out_valid  (plug.agent_home_snprsp_valid),
      .out_data   (plug.agent_home_snprsp),
      .out_ready  (plug.home_agent_snprsp_ready)
  );

  // Agent 0 queues are emptied while the FAU is in reset. Their readies do not follow the FAU's
  // ready, so a fill or snoop that the home sends in the cycle the ready falls is taken and
  // discarded.
  home_fill_t                         fill_queue          [FILL_DEPTH];
  logic       [$clog2(FILL_DEPTH):0]  fill_count_q;
  logic       [$clog2(FILL_DEPTH)-1:0] fill_head_q;
  home_snp_t                          snoop_queue         [SNOOP_DEPTH];
  logic       [$clog2(SNOOP_DEPTH):0] snoop_count_q;
  logic       [$clog2(SNOOP_DEPTH)-1:0] snoop_head_q;
  logic                               fill_push;
  logic                               fill_pop;
  logic                               snoop_push;
  logic                               snoop_pop;

  assign fill_push = plug.home_agent_fill_valid && (plug.home_agent_fill.agent == FAU_AGENT) &&
      plug.agent_home_fill_ready[0];
  assign fill_pop = bus.home_fau_fill_valid && bus.fau_home_fill_ready;
  assign snoop_push = plug.home_agent_snp_valid && (plug.home_agent_snp.agent == FAU_AGENT) &&
      plug.agent_home_snp_ready[0];
  assign snoop_pop = bus.home_fau_snp_valid && bus.fau_home_snp_ready;

  always_ff @(posedge clk or negedge plug.rst_n) begin
    if (!plug.rst_n) begin
      fill_count_q  <= '0;
      fill_head_q   <= '0;
      snoop_count_q <= '0;
      snoop_head_q  <= '0;
    end else if (!bus.fau_ready) begin
      fill_count_q  <= '0;
      snoop_count_q <= '0;
    end else begin
      fill_count_q  <= fill_count_q + fill_push - fill_pop;
      snoop_count_q <= snoop_count_q + snoop_push - snoop_pop;
      if (fill_pop) fill_head_q <= fill_head_q + 1'b1;
      if (snoop_pop) snoop_head_q <= snoop_head_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_push) fill_queue[fill_head_q+fill_count_q[$clog2(FILL_DEPTH)-1:0]] <= plug.home_agent_fill;
    if (snoop_push)
      snoop_queue[snoop_head_q+snoop_count_q[$clog2(SNOOP_DEPTH)-1:0]] <= plug.home_agent_snp;
  end

  always_comb begin
    bus.home_fau_fill_valid = fill_count_q != 0;
    bus.home_fau_fill.trk = TRK_W'(fill_queue[fill_head_q].trk);
    bus.home_fau_fill.beat = fill_queue[fill_head_q].beat;
    bus.home_fau_fill.data = fill_queue[fill_head_q].data;
    bus.home_fau_snp_valid = snoop_count_q != 0;
    bus.home_fau_snp.line = snoop_queue[snoop_head_q].line;
    bus.home_fau_snp.id = snoop_queue[snoop_head_q].id;
  end

  // per-agent readies, agent 0 from its queues
  always_comb begin
    plug.agent_home_fill_ready = plug.model_fabric_fill_ready;
    plug.agent_home_snp_ready = plug.model_fabric_snp_ready;
    plug.agent_home_ready = plug.model_fabric_agent_ready;
    plug.agent_home_fill_ready[0] = fill_count_q < ($clog2(FILL_DEPTH) + 1)'(FILL_DEPTH);
    plug.agent_home_snp_ready[0] = snoop_count_q < ($clog2(SNOOP_DEPTH) + 1)'(SNOOP_DEPTH);
    plug.agent_home_ready[0] = bus.fau_ready;
  end

endmodule
