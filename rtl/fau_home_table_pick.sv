module fau_home_table_pick #(
    parameter int unsigned N = 4,
    parameter int unsigned W = 8
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [N-1:0]        want,
    input  logic [N-1:0][W-1:0] data,
    input  logic                direct_valid,
    input  logic [W-1:0]        direct_data,
    output logic                direct_gnt,
    input  logic                out_ready,
    output logic                out_valid,
    output logic [W-1:0]        out_data,
    output logic [N-1:0]        gnt
);

  logic         open;
  logic         want_any;
  logic         arb_load;
  logic         load;
  logic [N-1:0] arb_gnt;
  logic [W-1:0] pick_data;
  logic         valid_q;
  logic [W-1:0] data_q;

  // the pick is registered so that a late requester never changes a waiting command
  // a direct request is loaded only when no requester waits, so it keeps its late valid off the
  // arbiter and cannot starve anyone
  assign open = !valid_q || out_ready;
  assign want_any = (want != '0);
  assign arb_load = want_any && open;
  assign direct_gnt = direct_valid && !want_any && open;
  assign load = arb_load || direct_gnt;

  // The arbiter grants nothing without a request, so its grant and advance are gated by the
  // ready alone. A ready that the consumer derives from the offered command then only passes
  // the last gate before the entries.
  assign gnt = open ? arb_gnt : '0;
  assign out_valid = valid_q;
  assign out_data = data_q;

  fau_home_table_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (want),
      .advance(open),
      .gnt    (arb_gnt)
  );

  always_comb begin
    pick_data = '0;
    for (int i = 0; i < N; i++) begin
      if (arb_gnt[i]) pick_data = pick_data | data[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= 1'b0;
    else if (load) valid_q <= 1'b1;
    else if (out_ready) valid_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) data_q <= '0;
    else if (load) data_q <= direct_gnt ? direct_data : pick_data;
  end

endmodule
