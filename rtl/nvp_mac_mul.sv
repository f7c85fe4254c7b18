// Two-stage 32x32 signed multiplier of one lane, built from four 16x16 products
//
// The first stage forms the four partial products of 17x17 signed multipliers,
// where the extra bit makes a low half unsigned for Q31 and signed for Q15.
// The second stage adds them into the 64-bit Q31 product, or passes the low
// and high products of a Q15 pair. The result is sign-extended to the 80-bit
// accumulator layout, with a Q15 pair in the two 40-bit halves.
`include "nvp_assert.svh"

module nvp_mac_mul
  import nvp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        enable_i,
    input logic        q15_i,
    input logic [31:0] a_i,
    input logic [31:0] b_i,

    input  logic                 q15_product_i,
    output logic [NVP_ACC_W-1:0] product_o
);

  localparam int unsigned HalfW = NVP_ACC_W / 2;
  localparam int unsigned PartW = 34;

  logic signed [     16:0] a_low;
  logic signed [     16:0] a_high;
  logic signed [     16:0] b_low;
  logic signed [     16:0] b_high;
  logic                    low_signed;

  logic signed [PartW-1:0] high_high_q;
  logic signed [PartW-1:0] high_low_q;
  logic signed [PartW-1:0] low_high_q;
  logic signed [PartW-1:0] low_low_q;

  logic signed [     63:0] q31_product;

  // operand halves
  assign low_signed = q15_i;
  assign a_low = {low_signed && a_i[15], a_i[15:0]};
  assign b_low = {low_signed && b_i[15], b_i[15:0]};
  assign a_high = {a_i[31], a_i[31:16]};
  assign b_high = {b_i[31], b_i[31:16]};

  // partial products
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      high_high_q <= a_high * b_high;
      high_low_q  <= a_high * b_low;
      low_high_q  <= a_low * b_high;
      low_low_q   <= a_low * b_low;
    end
  end

  // product sum
  assign q31_product = (64'(high_high_q) <<< 32) +
                       ((64'(high_low_q) + 64'(low_high_q)) <<< 16) +
                       64'(low_low_q);

  assign product_o = q15_product_i ? {HalfW'(high_high_q), HalfW'(low_low_q)}
                                   : NVP_ACC_W'(q31_product);

  `NVP_ASSERT_KNOWN(EnableKnown, enable_i)

endmodule
