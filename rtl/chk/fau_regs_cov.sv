module fau_regs_cov
  import fau_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic        [NUM_REGIONS-1:0] pending_q,
    input fau_region_t [NUM_REGIONS-1:0] shadow_q,
    input fau_region_t [NUM_REGIONS-1:0] active_q,
    input logic        [NUM_REGIONS-1:0] ingress_regs_region_busy,
    input logic        [NUM_REGIONS-1:0] sched_regs_region_busy
);

  logic [NUM_REGIONS-1:0] held;
  logic [NUM_REGIONS-1:0] to_passthru;
  logic [NUM_REGIONS-1:0] to_owned;

  // a pending apply that waits for operations of a region whose mode changes
  always_comb begin
    held = pending_q & (ingress_regs_region_busy | sched_regs_region_busy);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      to_passthru[r] = active_q[r].mode == MODE_OWNED && shadow_q[r].mode == MODE_PASSTHRU;
      to_owned[r]    = active_q[r].mode == MODE_PASSTHRU && shadow_q[r].mode == MODE_OWNED;
    end
  end

  apply_owned_to_passthru_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) (held & to_passthru) != '0);

  apply_passthru_to_owned_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) (held & to_owned) != '0);

endmodule

bind fau_regs fau_regs_cov u_fau_regs_cov (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pending_q               (pending_q),
    .shadow_q                (shadow_q),
    .active_q                (active_q),
    .ingress_regs_region_busy(ingress_regs_region_busy),
    .sched_regs_region_busy  (sched_regs_region_busy)
);
