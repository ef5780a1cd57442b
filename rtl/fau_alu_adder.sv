module fau_alu_adder (
    input  logic [63:0] a,
    input  logic [63:0] b,
    input  logic        carry_in,
    input  logic        split,
    input  logic        split_carry_in,
    output logic [63:0] sum,
    output logic        carry_out_lo,
    output logic        carry_out_hi
);

  localparam int unsigned HALF_W = 32;
  localparam int unsigned LEVELS = $clog2(HALF_W);

  logic [ 1:0][LEVELS:0][HALF_W-1:0] gen;
  logic [ 1:0][LEVELS:0][HALF_W-1:0] prop;
  logic [63:0]                       half_sum;
  logic [63:0]                       carry;
  logic                              carry_mid;

  // bit generate and propagate, carry in folded into bit 0
  assign half_sum = a ^ b;

  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar i = 0; i < HALF_W; i++) begin : g_bit
      if (h == 0 && i == 0) begin : g_cin
        assign gen[h][0][i] = (a[0] & b[0]) | (half_sum[0] & carry_in);
      end else begin : g_plain
        assign gen[h][0][i] = a[h*HALF_W+i] & b[h*HALF_W+i];
      end
      assign prop[h][0][i] = half_sum[h*HALF_W+i];
    end

    // kogge-stone tree over each half
    for (genvar l = 1; l <= LEVELS; l++) begin : g_level
      localparam int unsigned SPAN = 1 << (l - 1);
      for (genvar i = 0; i < HALF_W; i++) begin : g_node
        if (i >= SPAN) begin : g_merge
          assign gen[h][l][i]  = gen[h][l-1][i] | (prop[h][l-1][i] & gen[h][l-1][i-SPAN]);
          assign prop[h][l][i] = prop[h][l-1][i] & prop[h][l-1][i-SPAN];
        end else begin : g_pass
          assign gen[h][l][i]  = gen[h][l-1][i];
          assign prop[h][l][i] = prop[h][l-1][i];
        end
      end
    end
  end

  // carry into the upper half, cut for 32-bit lanes
  assign carry_mid = split ? split_carry_in : gen[0][LEVELS][HALF_W-1];

  for (genvar i = 0; i < HALF_W; i++) begin : g_carry
    if (i == 0) begin : g_first
      assign carry[0]      = carry_in;
      assign carry[HALF_W] = carry_mid;
    end else begin : g_rest
      assign carry[i] = gen[0][LEVELS][i-1];
      assign carry[HALF_W+i] = gen[1][LEVELS][i-1] | (prop[1][LEVELS][i-1] & carry_mid);
    end
  end

  assign sum          = half_sum ^ carry;
  assign carry_out_lo = gen[0][LEVELS][HALF_W-1];
  assign carry_out_hi = gen[1][LEVELS][HALF_W-1] | (prop[1][LEVELS][HALF_W-1] & carry_mid);

endmodule
