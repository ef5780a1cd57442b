module fau_sync_barrier
  import fau_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   arrive_valid,
    input  logic [      BAR_W-1:0] arrive_id,
    input  logic [BAR_COUNT_W-1:0] arrive_count,
    input  logic                   table_full,
    input  logic                   reset_valid,
    input  logic [      BAR_W-1:0] reset_id,
    output logic                   result_err,
    output logic                   result_last,
    output logic                   result_park,
    output logic [  BAR_GEN_W-1:0] result_gen
);

  typedef struct packed {
    logic [BAR_COUNT_W-1:0] count;
    logic [BAR_COUNT_W-1:0] arrived;
    logic [BAR_GEN_W-1:0]   gen;
  } context_t;

  context_t context_q [NUM_BARRIERS];
  context_t current;
  context_t updated;
  logic     count_bad;

  // a reset in the same cycle is applied before the arrival
  always_comb begin
    current = context_q[arrive_id];
    if (reset_valid && (reset_id == arrive_id)) current = '0;

    count_bad = (arrive_count == '0) || ((current.count != '0) && (current.count != arrive_count));
    result_err = count_bad;
    result_last = !count_bad && (current.arrived + 1'b1 == arrive_count);
    result_park = !count_bad && !result_last && !table_full;
    result_gen = current.gen;
  end

  always_comb begin
    updated = current;
    if (result_last) begin
      updated.count   = '0;
      updated.arrived = '0;
      updated.gen     = current.gen + 1'b1;
    end else if (result_park) begin
      updated.count   = arrive_count;
      updated.arrived = current.arrived + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_BARRIERS; id++) context_q[id] <= '0;
    end else begin
      if (reset_valid) context_q[reset_id] <= '0;
      if (arrive_valid && (result_last || result_park)) context_q[arrive_id] <= updated;
    end
  end

endmodule
