// ============================================================================
// vmd_spread_remainder.v : whole minus three parts, optionally negated
// ============================================================================

module vmd_spread_remainder (
    whole,
    part_0,
    part_1,
    part_2,
    negate,
    value
);

  parameter WIDTH = 32;

  input wire [WIDTH-1:0] whole;
  input wire [WIDTH-1:0] part_0;
  input wire [WIDTH-1:0] part_1;
  input wire [WIDTH-1:0] part_2;
  input wire negate;
  output wire [WIDTH-1:0] value;

  // The value is whole + ~part_0 + ~part_1 + ~part_2 + 3, or negated
  // ~whole + part_0 + part_1 + part_2 + 1. The constant enters through the low
  // bits of the shifted carries and the carry in, so one carry chain remains.
  wire [WIDTH-1:0] flip = {WIDTH{negate}};
  wire [WIDTH-1:0] term_whole = whole ^ flip;
  wire [WIDTH-1:0] term_0 = part_0 ^ ~flip;
  wire [WIDTH-1:0] term_1 = part_1 ^ ~flip;
  wire [WIDTH-1:0] term_2 = part_2 ^ ~flip;

  // First carry-save level
  wire [WIDTH-1:0] first_sum = term_whole ^ term_0 ^ term_1;
  wire [WIDTH-1:0] first_carry = {
    (term_whole[WIDTH-2:0] & term_0[WIDTH-2:0]) |
        (term_whole[WIDTH-2:0] & term_1[WIDTH-2:0]) |
        (term_0[WIDTH-2:0] & term_1[WIDTH-2:0]),
    !negate
  };

  // Second carry-save level
  wire [WIDTH-1:0] second_sum = first_sum ^ first_carry ^ term_2;
  wire [WIDTH-1:0] second_carry = {
    (first_sum[WIDTH-2:0] & first_carry[WIDTH-2:0]) |
        (first_sum[WIDTH-2:0] & term_2[WIDTH-2:0]) |
        (first_carry[WIDTH-2:0] & term_2[WIDTH-2:0]),
    !negate
  };

  assign value = second_sum + second_carry + {{(WIDTH - 1) {1'b0}}, 1'b1};

endmodule
