module fau_home_regs_chk
  import fau_home_pkg::*;
#(
    localparam int unsigned LOG_CNT_W = $clog2(HOME_ERRLOG_DEPTH + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    home_ready,
    input logic                    apb_home_psel,
    input logic                    apb_home_penable,
    input logic                    apb_home_pwrite,
    input logic [            11:0] apb_home_paddr,
    input logic [            31:0] apb_home_pwdata,
    input logic                    home_apb_pready,
    input logic                    home_apb_pslverr,
    input logic                    home_soc_irq,
    input logic                    ingress_regs_err_valid,
    input logic                    table_regs_err_valid,
    input logic                    snoop_regs_err_valid,
    input logic [   LOG_CNT_W-1:0] log_count_q,
    input logic [             7:0] log_lost_q,
    input logic                    log_pop,
    input logic                    log_clear_lost,
    input logic                    irq_en_q,
    input logic                    count_en_q,
    input logic                    count_clear,
    input logic [             4:0] count_event_q,
    input logic [HOME_COUNT_W-1:0] count_q               [5]
);

  logic [               2:0] reports;
  logic                      total_check_q;
  logic [              31:0] total_next_q;
  logic [5*HOME_COUNT_W-1:0] counts;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  assign reports = 3'(ingress_regs_err_valid) + 3'(table_regs_err_valid) + 3'(snoop_regs_err_valid);

  assign counts = {count_q[4], count_q[3], count_q[2], count_q[1], count_q[0]};

  // held plus lost, checked while the lost count can neither clear nor saturate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_check_q <= 1'b0;
      total_next_q  <= '0;
    end else begin
      total_check_q <= !log_clear_lost && (log_lost_q < 8'd253);
      total_next_q  <= 32'(log_count_q) + 32'(log_lost_q) + 32'(reports) - 32'(log_pop);
    end
  end

  // apb
  a_no_pready_while_not_ready :
  assert property (!home_ready |-> !home_apb_pready);

  a_pslverr_in_access :
  assert property (home_apb_pslverr |-> apb_home_psel && apb_home_penable);

  a_apb_setup_first :
  assert property (apb_home_psel && apb_home_penable |-> $past(apb_home_psel));

  a_apb_stable :
  assert property (apb_home_psel && !(apb_home_penable && home_apb_pready) |=>
      apb_home_psel && $stable(
      apb_home_paddr
  ) && $stable(
      apb_home_pwrite
  ) && $stable(
      apb_home_pwdata
  ));

  // error log, every report is held or counted as lost
  a_log_bound :
  assert property (log_count_q <= LOG_CNT_W'(HOME_ERRLOG_DEPTH));

  a_log_accounting :
  assert property (total_check_q |-> 32'(log_count_q) + 32'(log_lost_q) == total_next_q);

  a_lost_saturates :
  assert property ((log_lost_q == '1) && !log_clear_lost |=> log_lost_q == '1);

  a_irq :
  assert property (home_soc_irq == (irq_en_q && (log_count_q != '0)));

  // counters
  a_count_clear :
  assert property (count_clear |=> counts == '0);

  a_event_dropped :
  assert property (!count_en_q || count_clear |=> count_event_q == '0);

  a_count_hold :
  assert property (count_event_q == '0 && !count_clear |=> $stable(counts));

endmodule

bind fau_home_regs fau_home_regs_chk u_fau_home_regs_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .home_ready            (home_ready),
    .apb_home_psel         (apb_home_psel),
    .apb_home_penable      (apb_home_penable),
    .apb_home_pwrite       (apb_home_pwrite),
    .apb_home_paddr        (apb_home_paddr),
    .apb_home_pwdata       (apb_home_pwdata),
    .home_apb_pready       (home_apb_pready),
    .home_apb_pslverr      (home_apb_pslverr),
    .home_soc_irq          (home_soc_irq),
    .ingress_regs_err_valid(ingress_regs_err_valid),
    .table_regs_err_valid  (table_regs_err_valid),
    .snoop_regs_err_valid  (snoop_regs_err_valid),
    .log_count_q           (log_count_q),
    .log_lost_q            (log_lost_q),
    .log_pop               (log_pop),
    .log_clear_lost        (log_clear_lost),
    .irq_en_q              (irq_en_q),
    .count_en_q            (count_en_q),
    .count_clear           (count_clear),
    .count_event_q         (count_event_q),
    .count_q               (count_q)
);
