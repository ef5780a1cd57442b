module fau_home_plug_mux #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic fau_alive,
    input  logic fau_valid,
    input  T     fau_data,
    input  logic fau_last,
    output logic fau_ready,

    input  logic model_valid,
    input  T     model_data,
    input  logic model_last,
    output logic model_ready,

    output logic out_valid,
    output T     out_data,
    input  logic out_ready
);

  logic lock_q;
  logic owner_model_q;
  logic turn_model_q;
  logic locked;
  logic sel_model;
  logic take;
  logic last;

  // The source that won keeps the channel until its last beat is taken, so write-back and hit
  // beats stay consecutive. A lock held for the FAU ends with its reset, because the FAU
  // withdraws everything then.
  assign locked = lock_q && (owner_model_q || fau_alive);
  assign sel_model = locked ? owner_model_q : model_valid && (!fau_valid || !fau_alive || turn_model_q);
  assign out_valid = sel_model ? model_valid : fau_valid && fau_alive;
  assign out_data = sel_model ? model_data : fau_data;
  assign fau_ready = !sel_model && fau_alive && out_ready;
  assign model_ready = sel_model && out_ready;
  assign take = out_valid && out_ready;
  assign last = sel_model ? model_last : fau_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q        <= 1'b0;
      owner_model_q <= 1'b0;
      turn_model_q  <= 1'b0;
    end else begin
      owner_model_q <= sel_model;
      if (take && last) begin
        lock_q       <= 1'b0;
        turn_model_q <= !sel_model;
      end else if (out_valid) begin
        lock_q <= 1'b1;
      end else begin
        lock_q <= locked;
      end
    end
  end

endmodule
