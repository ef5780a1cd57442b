module fau_regs_chk
  import fau_pkg::*;
#(
    localparam int unsigned LOG_CNT_W = $clog2(ERRLOG_DEPTH + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ready,
    input logic                          apb_fau_psel,
    input logic                          apb_fau_penable,
    input logic                          apb_fau_pwrite,
    input logic        [           11:0] apb_fau_paddr,
    input logic        [           31:0] apb_fau_pwdata,
    input logic                          fau_apb_pready,
    input logic                          fau_apb_pslverr,
    input fau_region_t [NUM_REGIONS-1:0] regs_ingress_region,
    input logic                          regs_ingress_hold,
    input logic        [NUM_REGIONS-1:0] ingress_regs_region_busy,
    input logic                          ingress_regs_unchecked,
    input logic        [NUM_REGIONS-1:0] sched_regs_region_busy,
    input logic        [NUM_REGIONS-1:0] pending_q,
    input logic                          commit,
    input logic                          wr_apply,
    input logic        [NUM_REGIONS-1:0] apply_mask,
    input logic        [  LOG_CNT_W-1:0] log_count_q,
    input logic        [            7:0] log_lost_q,
    input logic                          log_clear_lost,
    input logic                          irq_en_q,
    input logic                          fau_soc_irq,
    input logic                          regs_sync_bar_reset_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // apb
  a_no_pready_while_not_ready :
  assert property (!ready |-> !fau_apb_pready);

  a_pslverr_in_access :
  assert property (fau_apb_pslverr |-> (apb_fau_psel && apb_fau_penable));

  a_apb_setup_first :
  assert property ((apb_fau_psel && apb_fau_penable) |-> $past(apb_fau_psel));

  a_apb_stable :
  assert property ((apb_fau_psel && !(apb_fau_penable && fau_apb_pready))
                   |=> (apb_fau_psel && $stable(
      apb_fau_paddr
  ) && $stable(
      apb_fau_pwrite
  ) && $stable(
      apb_fau_pwdata
  )));

  // apply
  a_hold_from_apply :
  assert property ((wr_apply && (apply_mask != '0)) |=> regs_ingress_hold);

  a_hold_until_commit :
  assert property ((regs_ingress_hold && !commit) |=> regs_ingress_hold);

  a_hold_ends_at_commit :
  assert property (commit |=> !regs_ingress_hold);

  a_no_hold_without_apply :
  assert property ((!regs_ingress_hold && !(wr_apply && (apply_mask != '0))) |=> !regs_ingress_hold);

  a_commit_not_busy :
  assert property (commit |-> ((pending_q & (ingress_regs_region_busy | sched_regs_region_busy)) == '0));

  a_commit_after_compare :
  assert property (commit |-> !ingress_regs_unchecked);

  a_apply_joins_pending :
  assert property (wr_apply |-> !commit);

  a_table_changes_on_commit :
  assert property (!$stable(regs_ingress_region) |-> $past(commit));

  // error log and interrupt
  a_log_bound :
  assert property (log_count_q <= LOG_CNT_W'(ERRLOG_DEPTH));

  a_lost_saturates :
  assert property (((log_lost_q == '1) && !log_clear_lost) |=> (log_lost_q == '1));

  a_irq :
  assert property (fau_soc_irq == (irq_en_q && (log_count_q != '0)));

  a_bar_reset_pulse :
  assert property (regs_sync_bar_reset_valid |=> !regs_sync_bar_reset_valid);

endmodule

bind fau_regs fau_regs_chk u_regs_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ready                    (ready),
    .apb_fau_psel             (apb_fau_psel),
    .apb_fau_penable          (apb_fau_penable),
    .apb_fau_pwrite           (apb_fau_pwrite),
    .apb_fau_paddr            (apb_fau_paddr),
    .apb_fau_pwdata           (apb_fau_pwdata),
    .fau_apb_pready           (fau_apb_pready),
    .fau_apb_pslverr          (fau_apb_pslverr),
    .regs_ingress_region      (regs_ingress_region),
    .regs_ingress_hold        (regs_ingress_hold),
    .ingress_regs_region_busy (ingress_regs_region_busy),
    .ingress_regs_unchecked   (ingress_regs_unchecked),
    .sched_regs_region_busy   (sched_regs_region_busy),
    .pending_q                (pending_q),
    .commit                   (commit),
    .wr_apply                 (wr_apply),
    .apply_mask               (apply_mask),
    .log_count_q              (log_count_q),
    .log_lost_q               (log_lost_q),
    .log_clear_lost           (log_clear_lost),
    .irq_en_q                 (irq_en_q),
    .fau_soc_irq              (fau_soc_irq),
    .regs_sync_bar_reset_valid(regs_sync_bar_reset_valid)
);
