module fau_home_fau_tb;
  import fau_pkg::*;
  import fau_home_pkg::*;
  import fau_home_plug_pkg::*;
  import fau_tb_pkg::line_t;
  import fau_tb_pkg::line_data_t;

  localparam int PERIOD = 2500;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  fau_tb_if bus (.clk(clk));
  fau_home_plug_if plug (.clk(clk));

  fau_top dut (
      .clk                  (clk),
      .rst_n                (bus.rst_n),
      .fab_fau_req_valid    (bus.fab_fau_req_valid),
      .fab_fau_req_flit     (bus.fab_fau_req_flit),
      .fau_fab_req_credit   (bus.fau_fab_req_credit),
      .fau_fab_rsp_valid    (bus.fau_fab_rsp_valid),
      .fau_fab_rsp          (bus.fau_fab_rsp),
      .fab_fau_rsp_credit   (bus.fab_fau_rsp_credit),
      .fau_home_req_valid   (bus.fau_home_req_valid),
      .fau_home_req         (bus.fau_home_req),
      .home_fau_req_ready   (bus.home_fau_req_ready),
      .fau_home_ack_valid   (bus.fau_home_ack_valid),
      .fau_home_ack_line    (bus.fau_home_ack_line),
      .home_fau_ack_ready   (bus.home_fau_ack_ready),
      .home_fau_fill_valid  (bus.home_fau_fill_valid),
      .home_fau_fill        (bus.home_fau_fill),
      .fau_home_fill_ready  (bus.fau_home_fill_ready),
      .fau_home_wb_valid    (bus.fau_home_wb_valid),
      .fau_home_wb          (bus.fau_home_wb),
      .home_fau_wb_ready    (bus.home_fau_wb_ready),
      .home_fau_snp_valid   (bus.home_fau_snp_valid),
      .home_fau_snp         (bus.home_fau_snp),
      .fau_home_snp_ready   (bus.fau_home_snp_ready),
      .fau_home_snprsp_valid(bus.fau_home_snprsp_valid),
      .fau_home_snprsp      (bus.fau_home_snprsp),
      .home_fau_snprsp_ready(bus.home_fau_snprsp_ready),
      .apb_fau_psel         (bus.apb_fau_psel),
      .apb_fau_penable      (bus.apb_fau_penable),
      .apb_fau_pwrite       (bus.apb_fau_pwrite),
      .apb_fau_paddr        (bus.apb_fau_paddr),
      .apb_fau_pwdata       (bus.apb_fau_pwdata),
      .apb_fau_pstrb        (bus.apb_fau_pstrb),
      .apb_fau_pprot        (bus.apb_fau_pprot),
      .fau_apb_prdata       (bus.fau_apb_prdata),
      .fau_apb_pready       (bus.fau_apb_pready),
      .fau_apb_pslverr      (bus.fau_apb_pslverr),
      .fau_soc_irq          (bus.fau_soc_irq),
      .fau_ready            (bus.fau_ready)
  );

  fau_home_plug_fabric u_fabric (
      .clk (clk),
      .bus (bus),
      .plug(plug)
  );

  fau_home_plug_perf u_perf (
      .clk (clk),
      .bus (bus),
      .plug(plug)
  );

  fau_home_top u_home (
      .clk                    (clk),
      .rst_n                  (plug.rst_n),
      .agent_home_req_valid   (plug.agent_home_req_valid),
      .agent_home_req         (plug.agent_home_req),
      .home_agent_req_ready   (plug.home_agent_req_ready),
      .home_agent_fill_valid  (plug.home_agent_fill_valid),
      .home_agent_fill        (plug.home_agent_fill),
      .agent_home_fill_ready  (plug.agent_home_fill_ready),
      .agent_home_ack_valid   (plug.agent_home_ack_valid),
      .agent_home_ack         (plug.agent_home_ack),
      .home_agent_ack_ready   (plug.home_agent_ack_ready),
      .agent_home_wb_valid    (plug.agent_home_wb_valid),
      .agent_home_wb          (plug.agent_home_wb),
      .home_agent_wb_ready    (plug.home_agent_wb_ready),
      .home_agent_snp_valid   (plug.home_agent_snp_valid),
      .home_agent_snp         (plug.home_agent_snp),
      .agent_home_snp_ready   (plug.agent_home_snp_ready),
      .agent_home_snprsp_valid(plug.agent_home_snprsp_valid),
      .agent_home_snprsp      (plug.agent_home_snprsp),
      .home_agent_snprsp_ready(plug.home_agent_snprsp_ready),
      .agent_home_ready       (plug.agent_home_ready),
      .home_mem_rd_valid      (plug.home_mem_rd_valid),
      .home_mem_rd            (plug.home_mem_rd),
      .mem_home_rd_ready      (plug.mem_home_rd_ready),
      .mem_home_rdata_valid   (plug.mem_home_rdata_valid),
      .mem_home_rdata         (plug.mem_home_rdata),
      .home_mem_rdata_ready   (plug.home_mem_rdata_ready),
      .home_mem_wr_valid      (plug.home_mem_wr_valid),
      .home_mem_wr            (plug.home_mem_wr),
      .mem_home_wr_ready      (plug.mem_home_wr_ready),
      .mem_home_wrsp_valid    (plug.mem_home_wrsp_valid),
      .mem_home_wrsp          (plug.mem_home_wrsp),
      .home_mem_wrsp_ready    (plug.home_mem_wrsp_ready),
      .apb_home_psel          (plug.apb_home_psel),
      .apb_home_penable       (plug.apb_home_penable),
      .apb_home_pwrite        (plug.apb_home_pwrite),
      .apb_home_paddr         (plug.apb_home_paddr),
      .apb_home_pwdata        (plug.apb_home_pwdata),
      .apb_home_pstrb         (plug.apb_home_pstrb),
      .apb_home_pprot         (plug.apb_home_pprot),
      .home_apb_prdata        (plug.home_apb_prdata),
      .home_apb_pready        (plug.home_apb_pready),
      .home_apb_pslverr       (plug.home_apb_pslverr),
      .home_soc_irq           (plug.home_soc_irq),
      .home_ready             (plug.home_ready)
  );

  // outputs of the FAU that the home side samples
  `define FAU_HOME_OUTPUTS {bus.fau_ready, bus.fau_home_req_valid, bus.fau_home_req, \
      bus.fau_home_ack_valid, bus.fau_home_ack_line, bus.fau_home_fill_ready, \
      bus.fau_home_wb_valid, bus.fau_home_wb, bus.fau_home_snp_ready, \
      bus.fau_home_snprsp_valid, bus.fau_home_snprsp}

  fau_tb_edge_monitor #(
      .FLOP_W    ($bits(`FAU_HOME_OUTPUTS)),
      .BLOCK_NAME("fau_top")
  ) u_fau_edges (
      .clk         (clk),
      .flop_outputs(`FAU_HOME_OUTPUTS),
      .comb_outputs(1'b0),
      .comb_inputs (1'b0)
  );

  `undef FAU_HOME_OUTPUTS

  logic [HOME_AGENTS-1:0] ready_fall_hold;

  fau_home_tb_race u_ready_race (
      .clk             (clk),
      .agent_home_ready(plug.agent_home_ready),
      .fall_hold       (ready_fall_hold)
  );

  always @(ready_fall_hold) begin
    if (ready_fall_hold != '0)
      force u_home.u_ingress.agent_fell = u_home.u_ingress.agent_ready_q &
          ~u_home.u_ingress.agent_home_ready & ~ready_fall_hold;
    else release u_home.u_ingress.agent_fell;
  end

  fau_home_mem_model u_mem (
      .clk                 (clk),
      .rst_n               (plug.rst_n),
      .home_mem_rd_valid   (plug.home_mem_rd_valid),
      .home_mem_rd         (plug.home_mem_rd),
      .mem_home_rd_ready   (plug.mem_home_rd_ready),
      .mem_home_rdata_valid(plug.mem_home_rdata_valid),
      .mem_home_rdata      (plug.mem_home_rdata),
      .home_mem_rdata_ready(plug.home_mem_rdata_ready),
      .home_mem_wr_valid   (plug.home_mem_wr_valid),
      .home_mem_wr         (plug.home_mem_wr),
      .mem_home_wr_ready   (plug.mem_home_wr_ready),
      .mem_home_wrsp_valid (plug.mem_home_wrsp_valid),
      .mem_home_wrsp       (plug.mem_home_wrsp),
      .home_mem_wrsp_ready (plug.home_mem_wrsp_ready)
  );

  class mem_backdoor extends plug_backdoor;
    virtual function line_data_t initial_line(line_t line);
      return u_mem.initial_line(line);
    endfunction

    virtual function line_data_t peek(line_t line);
      return u_mem.peek(line);
    endfunction

    virtual function void poke(line_t line, line_data_t data);
      u_mem.poke(line, data);
    endfunction

    virtual function int unsigned outstanding_writes();
      return u_mem.outstanding_writes();
    endfunction
  endclass

  // The units are in an unknown state until the reset synchronizer has taken rst_n low at two
  // rising edges of clk, so the bound checkers start at the falling edge after the second.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // link partners idle until the first reset
  initial begin
    bus.rst_n = 1'b1;
    bus.fab_fau_req_valid = 1'b0;
    bus.fab_fau_req_flit = '0;
    bus.fab_fau_rsp_credit = 1'b0;
    bus.apb_fau_psel = 1'b0;
    bus.apb_fau_penable = 1'b0;
    bus.apb_fau_pwrite = 1'b0;
    bus.apb_fau_paddr = '0;
    bus.apb_fau_pwdata = '0;
    bus.apb_fau_pstrb = '0;
    bus.apb_fau_pprot = '0;

    plug.rst_n = 1'b1;
    plug.apb_home_psel = 1'b0;
    plug.apb_home_penable = 1'b0;
    plug.apb_home_pwrite = 1'b0;
    plug.apb_home_paddr = '0;
    plug.apb_home_pwdata = '0;
    plug.apb_home_pstrb = 4'hf;
    plug.apb_home_pprot = '0;
    plug.model_fabric_req_valid = 1'b0;
    plug.model_fabric_req = '0;
    plug.model_fabric_ack_valid = 1'b0;
    plug.model_fabric_ack = '0;
    plug.model_fabric_wb_valid = 1'b0;
    plug.model_fabric_wb = '0;
    plug.model_fabric_snprsp_valid = 1'b0;
    plug.model_fabric_snprsp = '0;
    plug.model_fabric_fill_ready = '0;
    plug.model_fabric_snp_ready = '0;
    plug.model_fabric_agent_ready = '1;
    plug.perf_window = 1'b0;

    // Real falling edges for the flops that rst_n resets itself, under random initial state, and
    // low ahead of the first rising edge of clk, at which the reset synchronizers take them.
    #(PERIOD / 8);
    bus.rst_n  = 1'b0;
    plug.rst_n = 1'b0;
  end

  initial begin
    tb_config    cfg;
    fau_env      env;
    plug_tests   tests;
    mem_backdoor backdoor;
    string       name;
    int unsigned seed;

    seed = 1;
    void'($value$plusargs("verilator+seed+%d", seed));
    void'($value$plusargs("SEED=%d", seed));
    if (!$value$plusargs("TEST=%s", name)) name = "plug_directed_amoadd";
    void'($urandom(seed));

    cfg = new();
    cfg.seed = seed;
    cfg.read_plusargs();
    env = new(bus, cfg);
    backdoor = new();
    env.home.port = plug;
    env.home.backdoor = backdoor;
    tests = new(env);
    $display("INFO  test %s seed %0d", name, seed);

    fork
      env.run();
    join_none
    tests.run(name);
    env.finish();
  end
endmodule
