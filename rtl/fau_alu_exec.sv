module fau_alu_exec
  import fau_pkg::*;
(
    input  logic [ROW_W-1:0] row_read,
    input  logic [ROW_W-1:0] row_forward,
    input  logic             forward,
    input  logic             half,
    input  logic             lane,
    input  logic             split,
    input  logic             quad,
    input  logic [     63:0] operand_a,
    input  logic [     63:0] operand_a_hi,
    input  logic [     63:0] addend,
    input  logic             subtract,
    input  logic [ROW_W-1:0] operand_b,
    input  logic [      3:0] word_mask,
    input  logic             sel_swap,
    input  logic             sel_add,
    input  logic             sel_and,
    input  logic             sel_or,
    input  logic             sel_xor,
    input  logic             sel_min,
    input  logic             sel_max,
    input  logic             cmp_signed,
    input  logic             is_cas,
    output logic [ROW_W-1:0] row_new,
    output logic [ROW_W-1:0] old_value,
    output logic             equal
);

  logic [ROW_W-1:0] row;
  logic [     63:0] word;
  logic [     63:0] sum;
  logic             carry_lo;
  logic             carry_hi;
  logic [      1:0] less_unsigned;
  logic [      1:0] less_signed;
  logic [      1:0] less;
  logic [      1:0] take_a;
  logic [     63:0] result;
  logic             equal_lo;
  logic             equal_hi;
  logic             equal_other;
  logic [      3:0] word_write;

  // operand row and the targeted 64-bit half
  assign row  = forward ? row_forward : row_read;
  assign word = half ? row[127:64] : row[63:0];

  fau_alu_adder u_adder (
      .a             (word),
      .b             (addend),
      .carry_in      (subtract),
      .split         (split),
      .split_carry_in(subtract),
      .sum           (sum),
      .carry_out_lo  (carry_lo),
      .carry_out_hi  (carry_hi)
  );

  // compare by subtraction, per 32-bit lane for W
  assign less_unsigned[1] = ~carry_hi;
  assign less_unsigned[0] = split ? ~carry_lo : ~carry_hi;
  assign less_signed[1]   = less_unsigned[1] ^ word[63] ^ operand_a[63];
  assign less_signed[0]   = split ? (less_unsigned[0] ^ word[31] ^ operand_a[31]) : less_signed[1];
  assign less             = cmp_signed ? less_signed : less_unsigned;
  assign take_a           = ({2{sel_min}} & ~less) | ({2{sel_max}} & less);

  for (genvar k = 0; k < 2; k++) begin : g_lane
    logic [31:0] w;
    logic [31:0] a;

    assign w = word[32*k+:32];
    assign a = operand_a[32*k+:32];

    assign result[32*k+:32] = ({32{sel_swap}} & a)
                            | ({32{sel_add}} & sum[32*k+:32])
                            | ({32{sel_and}} & (w & a))
                            | ({32{sel_or}} & (w | a))
                            | ({32{sel_xor}} & (w ^ a))
                            | ({32{take_a[k]}} & a)
                            | ({32{(sel_min | sel_max) & ~take_a[k]}} & w);
  end

  // equality for CAS and WAITNE
  assign equal_lo = (word[31:0] == operand_a[31:0]);
  assign equal_hi = (word[63:32] == operand_a[63:32]);
  assign equal_other = (row[127:64] == operand_a_hi);
  assign equal       = split ? (lane ? equal_hi : equal_lo)
                             : (equal_lo & equal_hi & (~quad | equal_other));

  // row merge, a failed CAS leaves the row unchanged
  assign word_write = word_mask & {4{~is_cas | equal}};

  for (genvar j = 0; j < 4; j++) begin : g_merge
    logic [31:0] source;

    assign source = is_cas ? operand_b[32*j+:32] : result[32*(j%2)+:32];
    assign row_new[32*j+:32] = word_write[j] ? source : row[32*j+:32];
  end

  // old operand bytes, zero-extended
  assign old_value[127:64] = quad ? row[127:64] : 64'd0;
  assign old_value[63:32]  = split ? 32'd0 : word[63:32];
  assign old_value[31:0]   = (split && lane) ? word[63:32] : word[31:0];

endmodule
