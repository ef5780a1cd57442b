module fau_home_table_pick #(
    parameter int unsigned N          = 4,
    parameter int unsigned W          = 8,
    parameter bit          LATE_READY = 1'b0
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
  logic         arb_load;
  logic         load;
  logic [N-1:0] arb_gnt;
  logic [W-1:0] pick_data;
  logic [W-1:0] load_data;

  // the pick is registered so that a late requester never changes a waiting command
  // a direct request is loaded only when no requester waits, so it keeps its late valid off the
  // arbiter and cannot starve anyone
  assign arb_load = (want != '0) && open;
  assign direct_gnt = direct_valid && (want == '0) && open;
  assign load = arb_load || direct_gnt;
  assign gnt = arb_load ? arb_gnt : '0;

  fau_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (want),
      .advance(arb_load),
      .gnt    (arb_gnt)
  );

  always_comb begin
    pick_data = '0;
    for (int i = 0; i < N; i++) begin
      if (arb_gnt[i]) pick_data = pick_data | data[i];
    end
  end
  assign load_data = direct_gnt ? direct_data : pick_data;

  if (LATE_READY) begin : g_queue
    logic [1:0]        valid_q;
    logic [1:0][W-1:0] data_q;
    logic              take;

    // A ready that the consumer derives from the offered command arrives too late to steer
    // the arbiter, so a second slot lets the pick load from the slot count alone.
    assign open = !valid_q[1];
    assign take = valid_q[0] && out_ready;
    assign out_valid = valid_q[0];
    assign out_data = data_q[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        if (take) begin
          valid_q[0] <= valid_q[1] || load;
          valid_q[1] <= 1'b0;
        end else if (load) begin
          valid_q[0] <= 1'b1;
          valid_q[1] <= valid_q[0];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_q <= '0;
      end else begin
        if (take) data_q[0] <= valid_q[1] ? data_q[1] : load_data;
        else if (load && !valid_q[0]) data_q[0] <= load_data;
        if (load && valid_q[0] && !take) data_q[1] <= load_data;
      end
    end
  end else begin : g_single
    logic         valid_q;
    logic [W-1:0] data_q;

    assign open = !valid_q || out_ready;
    assign out_valid = valid_q;
    assign out_data = data_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_q <= 1'b0;
      else if (load) valid_q <= 1'b1;
      else if (out_ready) valid_q <= 1'b0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) data_q <= '0;
      else if (load) data_q <= load_data;
    end
  end

endmodule
