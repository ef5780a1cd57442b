module fau_tb;
  import fau_pkg::*;
  import fau_tb_pkg::*;

  localparam int PERIOD = 2500;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  fau_tb_if bus (.clk(clk));

  fau_top dut (
    .clk                   (clk),
    .rst_n                 (bus.rst_n),
    .fab_fau_req_valid     (bus.fab_fau_req_valid),
    .fab_fau_req_flit      (bus.fab_fau_req_flit),
    .fau_fab_req_credit    (bus.fau_fab_req_credit),
    .fau_fab_rsp_valid     (bus.fau_fab_rsp_valid),
    .fau_fab_rsp           (bus.fau_fab_rsp),
    .fab_fau_rsp_credit    (bus.fab_fau_rsp_credit),
    .fau_home_req_valid    (bus.fau_home_req_valid),
    .fau_home_req          (bus.fau_home_req),
    .home_fau_req_ready    (bus.home_fau_req_ready),
    .fau_home_ack_valid    (bus.fau_home_ack_valid),
    .fau_home_ack_line     (bus.fau_home_ack_line),
    .home_fau_ack_ready    (bus.home_fau_ack_ready),
    .home_fau_fill_valid   (bus.home_fau_fill_valid),
    .home_fau_fill         (bus.home_fau_fill),
    .fau_home_fill_ready   (bus.fau_home_fill_ready),
    .fau_home_wb_valid     (bus.fau_home_wb_valid),
    .fau_home_wb           (bus.fau_home_wb),
    .home_fau_wb_ready     (bus.home_fau_wb_ready),
    .home_fau_snp_valid    (bus.home_fau_snp_valid),
    .home_fau_snp          (bus.home_fau_snp),
    .fau_home_snp_ready    (bus.fau_home_snp_ready),
    .fau_home_snprsp_valid (bus.fau_home_snprsp_valid),
    .fau_home_snprsp       (bus.fau_home_snprsp),
    .home_fau_snprsp_ready (bus.home_fau_snprsp_ready),
    .apb_fau_psel          (bus.apb_fau_psel),
    .apb_fau_penable       (bus.apb_fau_penable),
    .apb_fau_pwrite        (bus.apb_fau_pwrite),
    .apb_fau_paddr         (bus.apb_fau_paddr),
    .apb_fau_pwdata        (bus.apb_fau_pwdata),
    .apb_fau_pstrb         (bus.apb_fau_pstrb),
    .apb_fau_pprot         (bus.apb_fau_pprot),
    .fau_apb_prdata        (bus.fau_apb_prdata),
    .fau_apb_pready        (bus.fau_apb_pready),
    .fau_apb_pslverr       (bus.fau_apb_pslverr),
    .fau_soc_irq           (bus.fau_soc_irq),
    .fau_ready             (bus.fau_ready)
  );

  // PSLVERR is qualified by PSEL and PENABLE, every other output comes from a flop
  `define FAU_FLOP_OUTPUTS {bus.fau_fab_req_credit, bus.fau_fab_rsp_valid, bus.fau_fab_rsp, \
      bus.fau_home_req_valid, bus.fau_home_req, bus.fau_home_ack_valid, bus.fau_home_ack_line, \
      bus.fau_home_fill_ready, bus.fau_home_wb_valid, bus.fau_home_wb, bus.fau_home_snp_ready, \
      bus.fau_home_snprsp_valid, bus.fau_home_snprsp, bus.fau_apb_prdata, bus.fau_apb_pready, \
      bus.fau_soc_irq, bus.fau_ready}

  fau_tb_edge_monitor #(
    .FLOP_W    ($bits(`FAU_FLOP_OUTPUTS)),
    .COMB_IN_W (2),
    .BLOCK_NAME("fau_top")
  ) u_fau_edges (
    .clk         (clk),
    .flop_outputs(`FAU_FLOP_OUTPUTS),
    .comb_outputs(bus.fau_apb_pslverr),
    .comb_inputs ({bus.apb_fau_psel, bus.apb_fau_penable})
  );

  `undef FAU_FLOP_OUTPUTS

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
    bus.home_fau_req_ready = 1'b0;
    bus.home_fau_ack_ready = 1'b0;
    bus.home_fau_fill_valid = 1'b0;
    bus.home_fau_fill = '0;
    bus.home_fau_wb_ready = 1'b0;
    bus.home_fau_snp_valid = 1'b0;
    bus.home_fau_snp = '0;
    bus.home_fau_snprsp_ready = 1'b0;
    bus.apb_fau_psel = 1'b0;
    bus.apb_fau_penable = 1'b0;
    bus.apb_fau_pwrite = 1'b0;
    bus.apb_fau_paddr = '0;
    bus.apb_fau_pwdata = '0;
    bus.apb_fau_pstrb = '0;
    bus.apb_fau_pprot = '0;

    // low ahead of the first rising edge of clk, at which the reset synchronizer takes it
    #(PERIOD / 8);
    bus.rst_n = 1'b0;
  end

  initial begin
    tb_config  cfg;
    fau_env    env;
    fau_tests  tests;
    string     name;
    int unsigned seed;

    seed = 1;
    void'($value$plusargs("verilator+seed+%d", seed));
    void'($value$plusargs("SEED=%d", seed));
    if (!$value$plusargs("TEST=%s", name)) name = "directed_amoadd";
    void'($urandom(seed));

    cfg = new();
    cfg.seed = seed;
    cfg.read_plusargs();
    env = new(bus, cfg);
    tests = new(env);
    $display("INFO  test %s seed %0d", name, seed);

    fork
      env.run();
    join_none
    tests.run(name);
    env.finish();
  end
endmodule
