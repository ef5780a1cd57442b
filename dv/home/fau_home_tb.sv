module fau_home_tb;
  import fau_home_pkg::*;
  import fau_home_tb_pkg::*;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1250ps clk = ~clk;
  end

  fau_home_tb_if bus (.clk(clk));

  fau_home_top dut (
    .clk                    (clk),
    .rst_n                  (bus.rst_n),
    .agent_home_req_valid   (bus.agent_home_req_valid),
    .agent_home_req         (bus.agent_home_req),
    .home_agent_req_ready   (bus.home_agent_req_ready),
    .home_agent_fill_valid  (bus.home_agent_fill_valid),
    .home_agent_fill        (bus.home_agent_fill),
    .agent_home_fill_ready  (bus.agent_home_fill_ready),
    .agent_home_ack_valid   (bus.agent_home_ack_valid),
    .agent_home_ack         (bus.agent_home_ack),
    .home_agent_ack_ready   (bus.home_agent_ack_ready),
    .agent_home_wb_valid    (bus.agent_home_wb_valid),
    .agent_home_wb          (bus.agent_home_wb),
    .home_agent_wb_ready    (bus.home_agent_wb_ready),
    .home_agent_snp_valid   (bus.home_agent_snp_valid),
    .home_agent_snp         (bus.home_agent_snp),
    .agent_home_snp_ready   (bus.agent_home_snp_ready),
    .agent_home_snprsp_valid(bus.agent_home_snprsp_valid),
    .agent_home_snprsp      (bus.agent_home_snprsp),
    .home_agent_snprsp_ready(bus.home_agent_snprsp_ready),
    .agent_home_ready       (bus.agent_home_ready),
    .home_mem_rd_valid      (bus.home_mem_rd_valid),
    .home_mem_rd            (bus.home_mem_rd),
    .mem_home_rd_ready      (bus.mem_home_rd_ready),
    .mem_home_rdata_valid   (bus.mem_home_rdata_valid),
    .mem_home_rdata         (bus.mem_home_rdata),
    .home_mem_rdata_ready   (bus.home_mem_rdata_ready),
    .home_mem_wr_valid      (bus.home_mem_wr_valid),
    .home_mem_wr            (bus.home_mem_wr),
    .mem_home_wr_ready      (bus.mem_home_wr_ready),
    .mem_home_wrsp_valid    (bus.mem_home_wrsp_valid),
    .mem_home_wrsp          (bus.mem_home_wrsp),
    .home_mem_wrsp_ready    (bus.home_mem_wrsp_ready),
    .apb_home_psel          (bus.apb_home_psel),
    .apb_home_penable       (bus.apb_home_penable),
    .apb_home_pwrite        (bus.apb_home_pwrite),
    .apb_home_paddr         (bus.apb_home_paddr),
    .apb_home_pwdata        (bus.apb_home_pwdata),
    .apb_home_pstrb         (bus.apb_home_pstrb),
    .apb_home_pprot         (bus.apb_home_pprot),
    .home_apb_prdata        (bus.home_apb_prdata),
    .home_apb_pready        (bus.home_apb_pready),
    .home_apb_pslverr       (bus.home_apb_pslverr),
    .home_soc_irq           (bus.home_soc_irq),
    .home_ready             (bus.home_ready)
  );

  // A snoop is timed from its job, which only the line table and the snoop engine see.
  assign bus.table_snoop_job_take = dut.table_snoop_job_valid && dut.snoop_table_job_ready;
  assign bus.table_snoop_job = dut.table_snoop_job;

  // every output of the home comes from a flop
  `define HOME_OUTPUTS {bus.home_agent_req_ready, bus.home_agent_fill_valid, bus.home_agent_fill, \
      bus.home_agent_ack_ready, bus.home_agent_wb_ready, bus.home_agent_snp_valid, \
      bus.home_agent_snp, bus.home_agent_snprsp_ready, bus.home_mem_rd_valid, bus.home_mem_rd, \
      bus.home_mem_rdata_ready, bus.home_mem_wr_valid, bus.home_mem_wr, bus.home_mem_wrsp_ready, \
      bus.home_apb_prdata, bus.home_apb_pready, bus.home_apb_pslverr, bus.home_soc_irq, \
      bus.home_ready}

  fau_tb_edge_monitor #(
    .FLOP_W    ($bits(`HOME_OUTPUTS)),
    .BLOCK_NAME("fau_home_top")
  ) u_home_edges (
    .clk         (clk),
    .flop_outputs(`HOME_OUTPUTS),
    .comb_outputs(1'b0),
    .comb_inputs (1'b0)
  );

  `undef HOME_OUTPUTS

  logic [HOME_AGENTS-1:0] ready_fall_hold;

  fau_home_tb_race u_ready_race (
    .clk             (clk),
    .agent_home_ready(bus.agent_home_ready),
    .fall_hold       (ready_fall_hold)
  );

  always @(ready_fall_hold) begin
    if (ready_fall_hold != '0)
      force dut.u_ingress.agent_fell = dut.u_ingress.agent_ready_q &
          ~dut.u_ingress.agent_home_ready & ~ready_fall_hold;
    else release dut.u_ingress.agent_fell;
  end

  fau_home_mem_model mem (
    .clk                 (clk),
    .rst_n               (bus.rst_n),
    .home_mem_rd_valid   (bus.home_mem_rd_valid),
    .home_mem_rd         (bus.home_mem_rd),
    .mem_home_rd_ready   (bus.mem_home_rd_ready),
    .mem_home_rdata_valid(bus.mem_home_rdata_valid),
    .mem_home_rdata      (bus.mem_home_rdata),
    .home_mem_rdata_ready(bus.home_mem_rdata_ready),
    .home_mem_wr_valid   (bus.home_mem_wr_valid),
    .home_mem_wr         (bus.home_mem_wr),
    .mem_home_wr_ready   (bus.mem_home_wr_ready),
    .mem_home_wrsp_valid (bus.mem_home_wrsp_valid),
    .mem_home_wrsp       (bus.mem_home_wrsp),
    .home_mem_wrsp_ready (bus.home_mem_wrsp_ready)
  );

  class memory_port extends home_mem_access;
    virtual function line_data_t initial_line(line_t line);
      return mem.initial_line(line);
    endfunction

    virtual function line_data_t peek(line_t line);
      return mem.peek(line);
    endfunction

    virtual function void poke(line_t line, line_data_t data);
      mem.poke(line, data);
    endfunction

    virtual function longint last_write_cycle(line_t line);
      return mem.last_write_cycle(line);
    endfunction

    virtual function longint reads();
      return mem.reads;
    endfunction

    virtual function longint writes();
      return mem.writes;
    endfunction

    virtual function int unsigned outstanding();
      return mem.outstanding_reads() + mem.outstanding_writes();
    endfunction

    virtual function int unsigned errors();
      return mem.errors;
    endfunction

    virtual function int unsigned read_latency();
      return mem.read_latency;
    endfunction

    virtual function void set_latency(int unsigned read_cycles, int unsigned write_cycles);
      mem.read_latency  = read_cycles;
      mem.write_latency = write_cycles;
    endfunction

    virtual function void set_ready(int unsigned read_pct, int unsigned write_pct);
      mem.rd_ready_pct = read_pct;
      mem.wr_ready_pct = write_pct;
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

  // agents idle until the first reset
  initial begin
    bus.rst_n = 1'b1;
    bus.agent_home_req_valid = 1'b0;
    bus.agent_home_req = '0;
    bus.agent_home_ack_valid = 1'b0;
    bus.agent_home_ack = '0;
    bus.agent_home_wb_valid = 1'b0;
    bus.agent_home_wb = '0;
    bus.agent_home_snprsp_valid = 1'b0;
    bus.agent_home_snprsp = '0;
    bus.agent_home_fill_ready = '0;
    bus.agent_home_snp_ready = '0;
    bus.agent_home_ready = '0;
    bus.apb_home_psel = 1'b0;
    bus.apb_home_penable = 1'b0;
    bus.apb_home_pwrite = 1'b0;
    bus.apb_home_paddr = '0;
    bus.apb_home_pwdata = '0;
    bus.apb_home_pstrb = '0;
    bus.apb_home_pprot = '0;

    // A real falling edge for the flops that rst_n resets itself, under random initial state, and
    // low ahead of the first rising edge of clk, at which the reset synchronizer takes it.
    #312ps;
    bus.rst_n = 1'b0;
  end

  initial begin
    home_config  cfg;
    memory_port  port;
    home_env     env;
    home_tests   tests;
    string       name;
    int unsigned seed;

    seed = 1;
    void'($value$plusargs("verilator+seed+%d", seed));
    if (!$value$plusargs("TEST=%s", name)) name = "grant_not_held_shared";
    void'($urandom(seed));

    cfg = new();
    cfg.seed = seed;
    cfg.read_plusargs();
    port = new();
    env = new(bus, cfg, port);
    tests = new(env);
    $display("INFO  test %s seed %0d", name, seed);

    fork
      env.run();
    join_none
    tests.run(name);
    env.finish();
  end
endmodule
