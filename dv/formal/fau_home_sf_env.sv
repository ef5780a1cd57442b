module fau_home_sf_env
  import fau_home_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   table_sf_lookup_valid,
    input home_sf_lookup_t        table_sf_lookup,
    input logic                   table_sf_update_valid,
    input home_sf_update_t        table_sf_update,
    input logic [HOME_AGENTS-1:0] ingress_sweep_mask
);

  logic                                   sf_table_lookup_ready;
  logic                                   sf_table_result_valid;
  home_sf_result_t                        sf_table_result;
  logic                                   sf_table_update_ready;
  logic                                   sf_ingress_sweep_done_valid;
  logic            [   HOME_AGENTS-1:0]   sf_ingress_sweep_done_mask;
  logic                                   sf_regs_sweep_busy;
  logic                                   sf_regs_init_done;

  logic                                   started_q = 1'b0;
  logic                                   lookup_take;
  logic                                   result_final;

  // lookups the table has open, and whether each asked for a way
  logic            [      HOME_LTE-1:0]   open_q;
  logic            [      HOME_LTE-1:0]   alloc_q;
  logic            [      HOME_LTE-1:0]   joined_q;
  logic            [      HOME_LTE-1:0][HOME_LINE_W-1:0] line_q;

  fau_home_sf u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .table_sf_lookup_valid      (table_sf_lookup_valid),
      .table_sf_lookup            (table_sf_lookup),
      .sf_table_lookup_ready      (sf_table_lookup_ready),
      .sf_table_result_valid      (sf_table_result_valid),
      .sf_table_result            (sf_table_result),
      .table_sf_update_valid      (table_sf_update_valid),
      .table_sf_update            (table_sf_update),
      .sf_table_update_ready      (sf_table_update_ready),
      .ingress_sweep_mask         (ingress_sweep_mask),
      .sf_ingress_sweep_done_valid(sf_ingress_sweep_done_valid),
      .sf_ingress_sweep_done_mask (sf_ingress_sweep_done_mask),
      .sf_regs_sweep_busy         (sf_regs_sweep_busy),
      .sf_regs_init_done          (sf_regs_init_done)
  );

  assign lookup_take = table_sf_lookup_valid && sf_table_lookup_ready;

  // reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
  end

  // pending transfers stay unchanged
  always_ff @(posedge clk) begin
    if (rst_n && $past(rst_n)) begin
      if ($past(table_sf_lookup_valid && !sf_table_lookup_ready))
        assume (table_sf_lookup_valid && (table_sf_lookup == $past(table_sf_lookup)));
      if ($past(table_sf_update_valid && !sf_table_update_ready))
        assume (table_sf_update_valid && (table_sf_update == $past(table_sf_update)));
    end
  end

  // a lookup stays open until a result that is not a wait, and a waiting lookup gets a
  // second result once a way is given to it
  assign result_final = sf_table_result_valid &&
      !(alloc_q[sf_table_result.lte] && (sf_table_result.kind == HOME_WAY_NONE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= '0;
      alloc_q  <= '0;
      joined_q <= '0;
    end else begin
      if (sf_table_result_valid && !result_final) joined_q[sf_table_result.lte] <= 1'b1;
      if (result_final) begin
        open_q[sf_table_result.lte]   <= 1'b0;
        joined_q[sf_table_result.lte] <= 1'b0;
      end
      if (lookup_take) begin
        open_q[table_sf_lookup.lte]  <= 1'b1;
        alloc_q[table_sf_lookup.lte] <= table_sf_lookup.alloc;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_take) line_q[table_sf_lookup.lte] <= table_sf_lookup.line;
  end

  // the table looks up and updates an entry only while it has no lookup open
  always_comb begin
    if (rst_n && table_sf_lookup_valid) assume (!open_q[table_sf_lookup.lte]);
    if (rst_n && table_sf_update_valid) assume (!open_q[table_sf_update.lte]);
  end

endmodule
