`timescale 1ns / 1ps

module fau_gates_reset_tb;
  import fau_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RUN_CYCLES = 4 * READY_DELAY + 64;
  localparam int unsigned CONTROL_W = 12;

  logic                          clk;
  logic                          rst_n;

  logic                          fab_fau_req_valid;
  fau_req_flit_t                 fab_fau_req_flit;
  logic                          fau_fab_req_credit;
  logic                          fau_fab_rsp_valid;
  fau_rsp_t                      fau_fab_rsp;
  logic                          fab_fau_rsp_credit;
  logic                          fau_home_req_valid;
  fau_home_req_t                 fau_home_req;
  logic                          home_fau_req_ready;
  logic                          fau_home_ack_valid;
  logic          [   LINE_W-1:0] fau_home_ack_line;
  logic                          home_fau_ack_ready;
  logic                          home_fau_fill_valid;
  fau_fill_t                     home_fau_fill;
  logic                          fau_home_fill_ready;
  logic                          fau_home_wb_valid;
  fau_wb_t                       fau_home_wb;
  logic                          home_fau_wb_ready;
  logic                          home_fau_snp_valid;
  fau_snp_t                      home_fau_snp;
  logic                          fau_home_snp_ready;
  logic                          fau_home_snprsp_valid;
  fau_snprsp_t                   fau_home_snprsp;
  logic                          home_fau_snprsp_ready;
  logic                          apb_fau_psel;
  logic                          apb_fau_penable;
  logic                          apb_fau_pwrite;
  logic          [         11:0] apb_fau_paddr;
  logic          [         31:0] apb_fau_pwdata;
  logic          [          3:0] apb_fau_pstrb;
  logic          [          2:0] apb_fau_pprot;
  logic          [         31:0] fau_apb_prdata;
  logic                          fau_apb_pready;
  logic                          fau_apb_pslverr;
  logic                          fau_soc_irq;
  logic                          fau_ready;

  logic          [CONTROL_W-1:0] control;
  int unsigned                   failures;

  fau_top dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fab_fau_req_valid    (fab_fau_req_valid),
      .fab_fau_req_flit     (fab_fau_req_flit),
      .fau_fab_req_credit   (fau_fab_req_credit),
      .fau_fab_rsp_valid    (fau_fab_rsp_valid),
      .fau_fab_rsp          (fau_fab_rsp),
      .fab_fau_rsp_credit   (fab_fau_rsp_credit),
      .fau_home_req_valid   (fau_home_req_valid),
      .fau_home_req         (fau_home_req),
      .home_fau_req_ready   (home_fau_req_ready),
      .fau_home_ack_valid   (fau_home_ack_valid),
      .fau_home_ack_line    (fau_home_ack_line),
      .home_fau_ack_ready   (home_fau_ack_ready),
      .home_fau_fill_valid  (home_fau_fill_valid),
      .home_fau_fill        (home_fau_fill),
      .fau_home_fill_ready  (fau_home_fill_ready),
      .fau_home_wb_valid    (fau_home_wb_valid),
      .fau_home_wb          (fau_home_wb),
      .home_fau_wb_ready    (home_fau_wb_ready),
      .home_fau_snp_valid   (home_fau_snp_valid),
      .home_fau_snp         (home_fau_snp),
      .fau_home_snp_ready   (fau_home_snp_ready),
      .fau_home_snprsp_valid(fau_home_snprsp_valid),
      .fau_home_snprsp      (fau_home_snprsp),
      .home_fau_snprsp_ready(home_fau_snprsp_ready),
      .apb_fau_psel         (apb_fau_psel),
      .apb_fau_penable      (apb_fau_penable),
      .apb_fau_pwrite       (apb_fau_pwrite),
      .apb_fau_paddr        (apb_fau_paddr),
      .apb_fau_pwdata       (apb_fau_pwdata),
      .apb_fau_pstrb        (apb_fau_pstrb),
      .apb_fau_pprot        (apb_fau_pprot),
      .fau_apb_prdata       (fau_apb_prdata),
      .fau_apb_pready       (fau_apb_pready),
      .fau_apb_pslverr      (fau_apb_pslverr),
      .fau_soc_irq          (fau_soc_irq),
      .fau_ready            (fau_ready)
  );

  assign control = {
    fau_ready,
    fau_fab_req_credit,
    fau_fab_rsp_valid,
    fau_home_req_valid,
    fau_home_ack_valid,
    fau_home_fill_ready,
    fau_home_wb_valid,
    fau_home_snp_ready,
    fau_home_snprsp_valid,
    fau_apb_pready,
    fau_apb_pslverr,
    fau_soc_irq
  };

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // link partners idle with known valids and unknown payloads
  initial begin
    rst_n = 1'b0;
    fab_fau_req_valid = 1'b0;
    fab_fau_req_flit = 'x;
    fab_fau_rsp_credit = 1'b0;
    home_fau_req_ready = 1'b1;
    home_fau_ack_ready = 1'b1;
    home_fau_fill_valid = 1'b0;
    home_fau_fill = 'x;
    home_fau_wb_ready = 1'b1;
    home_fau_snp_valid = 1'b0;
    home_fau_snp = 'x;
    home_fau_snprsp_ready = 1'b1;
    apb_fau_psel = 1'b0;
    apb_fau_penable = 1'b0;
    apb_fau_pwrite = 'x;
    apb_fau_paddr = 'x;
    apb_fau_pwdata = 'x;
    apb_fau_pstrb = 'x;
    apb_fau_pprot = 'x;

    failures = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // every control output is checked on every cycle after the reset is released
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        failures++;
        if (failures <= 10)
          $display("ERROR cycle %0d after reset: control outputs %b", cycle, control);
      end
    end

    if (fau_ready !== 1'b1) begin
      failures++;
      $display("ERROR fau_ready is %b after %0d cycles", fau_ready, RUN_CYCLES);
    end

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", failures);
    $finish;
  end

endmodule
