// Fixed-point add, shift, compare and logic on one element or one Q15 half
`include "nvp_assert.svh"

module nvp_mac_alu
  import nvp_pkg::*;
#(
    parameter  int unsigned Width   = 32,
    parameter  int unsigned ValueW  = 80,
    localparam int unsigned AmountW = $clog2(Width)
) (
    input logic clk_i,
    input logic rst_ni,

    input  nvp_mac_e               func_i,
    input  logic     [  Width-1:0] a_i,
    input  logic     [  Width-1:0] b_i,
    output logic     [ ValueW-1:0] value_o,
    output logic     [AmountW-1:0] amount_o
);

  logic signed [  Width-1:0] a;
  logic signed [  Width-1:0] b;
  logic signed [    Width:0] sum;
  logic signed [    Width:0] difference;
  logic signed [    Width:0] magnitude;
  logic signed [2*Width-1:0] shifted_left;
  logic                      equal;
  logic                      less;
  logic signed [  Width-1:0] minimum;
  logic signed [  Width-1:0] maximum;
  logic signed [ ValueW-1:0] value;

  assign a = $signed(a_i);
  assign b = $signed(b_i);
  assign amount_o = b_i[AmountW-1:0];

  // arithmetic
  assign sum = (Width + 1)'(a) + (Width + 1)'(b);
  assign difference = (Width + 1)'(a) - (Width + 1)'(b);
  assign magnitude = a[Width-1] ? -(Width + 1)'(a) : (Width + 1)'(a);
  assign shifted_left = (2 * Width)'(a) <<< amount_o;

  // compare
  assign equal = (a == b);
  assign less = (a < b);
  assign minimum = less ? a : b;
  assign maximum = less ? b : a;

  // Every result leaves sign-extended to the accumulator width, so the
  // readout logic saturates it like an accumulator value.
  always_comb begin
    unique case (func_i)
      NVP_MAC_VADD: value = ValueW'(sum);
      NVP_MAC_VSUB: value = ValueW'(difference);
      NVP_MAC_VSHL: value = ValueW'(shifted_left);
      NVP_MAC_VSHR: value = ValueW'(a);
      NVP_MAC_VSEQ: value = equal ? '1 : '0;
      NVP_MAC_VSLT: value = less ? '1 : '0;
      NVP_MAC_VSLE: value = (less || equal) ? '1 : '0;
      NVP_MAC_VMIN: value = ValueW'(minimum);
      NVP_MAC_VMAX: value = ValueW'(maximum);
      NVP_MAC_VABS: value = ValueW'(magnitude);
      NVP_MAC_VAND: value = ValueW'(a & b);
      NVP_MAC_VOR:  value = ValueW'(a | b);
      NVP_MAC_VXOR: value = ValueW'(a ^ b);
      default:      value = '0;
    endcase
  end

  assign value_o = value;

  `NVP_ASSERT(
      CompareIsMask,
      !(func_i inside {NVP_MAC_VSEQ, NVP_MAC_VSLT, NVP_MAC_VSLE}) || (value_o == '0) || (value_o == '1))
  `NVP_ASSERT(MinimumNotAbove, (minimum <= a) && (minimum <= b))

endmodule
