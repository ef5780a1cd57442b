module fau_store_fold_add
  import fau_pkg::*;
(
    input  logic [ROW_W-1:0] row,
    input  logic [ROW_W-1:0] acc,
    input  logic [      1:0] split,
    output logic [ROW_W-1:0] sum
);

  // a lane used by .W adds carries separately in each 32-bit half
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      if (split[lane]) begin
        sum[lane*64+:32]    = row[lane*64+:32] + acc[lane*64+:32];
        sum[lane*64+32+:32] = row[lane*64+32+:32] + acc[lane*64+32+:32];
      end else begin
        sum[lane*64+:64] = row[lane*64+:64] + acc[lane*64+:64];
      end
    end
  end

endmodule
