// Fixed-point readout: arithmetic right shift, rounding, then saturation or wrap
`include "nvp_assert.svh"

module nvp_mac_round
  import nvp_pkg::*;
#(
    parameter int unsigned Width = 80,
    parameter int unsigned OutWidth = 32,
    parameter int unsigned ShiftW = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     [   Width-1:0] value_i,
    input  logic     [  ShiftW-1:0] shift_i,
    input  nvp_rnd_e                rnd_i,
    input  logic                    sat_i,
    output logic     [OutWidth-1:0] result_o,
    output logic                    saturated_o
);

  localparam logic [OutWidth-1:0] MaxValue = {1'b0, {(OutWidth - 1) {1'b1}}};
  localparam logic [OutWidth-1:0] MinValue = {1'b1, {(OutWidth - 1) {1'b0}}};

  logic [         Width:0] extended;
  logic [         Width:0] shifted;
  logic [       Width-1:0] quotient;
  logic                    half;
  logic [       Width-1:0] below_half_mask;
  logic                    sticky;
  logic                    negative;
  logic                    increment;
  logic [    OutWidth-1:0] quotient_low;
  logic [    OutWidth-1:0] rounded_low;
  logic [Width-OutWidth:0] upper_bits;
  logic                    fits;

  // shift with one guard bit
  // A zero guard bit below the value makes the half bit come out of the same
  // shifter. At a shift of zero it stays zero, so rounding has no effect.
  assign extended = {value_i, 1'b0};
  assign shifted = $unsigned($signed(extended) >>> shift_i);
  assign quotient = shifted[Width:1];
  assign half = shifted[0];
  assign negative = value_i[Width-1];

  // bits below the half bit
  always_comb begin
    for (int unsigned i = 0; i < Width; i++) begin
      below_half_mask[i] = (i + 1) < 32'(shift_i);
    end
  end

  assign sticky = |(value_i & below_half_mask);

  // rounding increment
  always_comb begin
    unique case (rnd_i)
      NVP_RND_FLOOR:     increment = 1'b0;
      NVP_RND_HALF_UP:   increment = half;
      NVP_RND_HALF_EVEN: increment = half && (sticky || quotient[0]);
      NVP_RND_ZERO:      increment = negative && (half || sticky);
      default:           increment = 1'b0;
    endcase
  end

  // saturate or wrap
  // Only the low bits get the increment. The result fits when the upper bits
  // are copies of the sign and the increment does not carry past the maximum.
  // One value below the minimum also fits, because the increment brings it
  // back to the minimum.
  assign quotient_low = quotient[OutWidth-1:0];
  assign rounded_low = quotient_low + OutWidth'(increment);
  assign upper_bits = quotient[Width-1:OutWidth-1];
  assign fits = (((upper_bits == '0) || (upper_bits == '1)) &&
                 !(increment && (quotient_low == MaxValue))) ||
                (increment && (upper_bits == {{(Width - OutWidth) {1'b1}}, 1'b0}) &&
                 (quotient_low == MaxValue));

  always_comb begin
    result_o = rounded_low;
    saturated_o = 1'b0;
    if (sat_i && !fits) begin
      result_o = negative ? MinValue : MaxValue;
      saturated_o = 1'b1;
    end
  end

  `NVP_ASSERT(SaturateOnlyWhenEnabled, !saturated_o || sat_i)
  `NVP_ASSERT(NoRoundingWithoutShift, (shift_i != '0) || !increment)

endmodule
