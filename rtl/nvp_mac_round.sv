// Fixed-point readout: arithmetic right shift, rounding, then saturation or wrap
//
// One 80-bit shifter serves a Q31 value and a Q15 pair. For a pair each
// 40-bit half shifts by its own amount, and the low half fills with its own
// sign instead of taking bits from the high half. The half and sticky bits
// are picked from the value before the shift, by position against the amount.
// Past the top of the value the half bit is a copy of the sign.
`include "nvp_assert.svh"

module nvp_mac_round
  import nvp_pkg::*;
#(
    parameter int unsigned ShiftW = 6
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     [NVP_ACC_W-1:0] value_i,
    input  logic                     q15_i,
    input  logic     [   ShiftW-1:0] shift_low_i,
    input  logic     [   ShiftW-1:0] shift_high_i,
    input  nvp_rnd_e                 rnd_i,
    input  logic                     sat_i,
    output logic     [         31:0] result_o,
    output logic                     saturated_o
);

  localparam int unsigned Width = NVP_ACC_W;
  localparam int unsigned HalfW = Width / 2;
  localparam int unsigned SumW = 33;

  logic [Width-1:0] shifted;
  logic [Width-1:0] half_position;
  logic [Width-1:0] below_half;
  logic             half_low;
  logic             half_high;
  logic             sticky_low;
  logic             sticky_high;
  logic             negative_low;
  logic             negative_high;
  logic             increment_low;
  logic             increment_high;

  logic [     31:0] quotient;
  logic [ SumW-1:0] rounded_a;
  logic [ SumW-1:0] rounded_b;
  /* verilator lint_off UNUSEDSIGNAL */
  // The spare bit's own sum is dropped.
  logic [ SumW-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             fits_q31;
  logic             fits_low;
  logic             fits_high;
  logic             saturate_low;
  logic             saturate_high;

  // shifter
  always_comb begin
    shifted = value_i;
    for (int unsigned stage = 0; stage < ShiftW; stage++) begin
      logic [Width-1:0] next;
      for (int unsigned i = 0; i < Width; i++) begin
        logic source;
        logic take;
        source = (i + 2 ** stage < Width) ? shifted[i+2**stage] : shifted[Width-1];
        if (q15_i && i < HalfW && i + 2 ** stage >= HalfW) source = shifted[HalfW-1];
        take = (i < HalfW) ? shift_low_i[stage] : shift_high_i[stage];
        next[i] = take ? source : shifted[i];
      end
      shifted = next;
    end
  end

  // half and sticky bits
  // Bit i of a half is the half bit when i + 1 equals the amount, and goes to
  // the sticky bit when i + 1 is below it.
  always_comb begin
    for (int unsigned i = 0; i < Width; i++) begin
      int unsigned place;
      int unsigned amount;
      place = (q15_i && i >= HalfW) ? i - HalfW + 1 : i + 1;
      amount = (i < HalfW) ? 32'(shift_low_i) : 32'(shift_high_i);
      half_position[i] = place == amount;
      below_half[i] = place < amount;
    end
  end

  assign negative_low = q15_i ? value_i[HalfW-1] : value_i[Width-1];
  assign negative_high = value_i[Width-1];
  assign half_low = |(value_i[HalfW-1:0] & half_position[HalfW-1:0]) ||
                    (negative_low && (32'(shift_low_i) > (q15_i ? HalfW : Width)));
  assign half_high = |(value_i[Width-1:HalfW] & half_position[Width-1:HalfW]) ||
                     (negative_high && q15_i && (32'(shift_high_i) > HalfW));
  assign sticky_low = |(value_i[HalfW-1:0] & below_half[HalfW-1:0]);
  assign sticky_high = |(value_i[Width-1:HalfW] & below_half[Width-1:HalfW]);

  // rounding increment
  function automatic logic round_up(nvp_rnd_e rnd, logic half, logic sticky, logic odd,
                                    logic negative);
    logic increment;
    unique case (rnd)
      NVP_RND_FLOOR:     increment = 1'b0;
      NVP_RND_HALF_UP:   increment = half;
      NVP_RND_HALF_EVEN: increment = half && (sticky || odd);
      NVP_RND_ZERO:      increment = negative && (half || sticky);
      default:           increment = 1'b0;
    endcase
    return increment;
  endfunction

  assign increment_low = q15_i ? round_up(
      rnd_i, half_low, sticky_low, shifted[0], negative_low
  ) : round_up(
      rnd_i, half_low || half_high, sticky_low || sticky_high, shifted[0], negative_high
  );
  assign increment_high = round_up(rnd_i, half_high, sticky_high, shifted[HalfW], negative_high);

  // increment
  // The two spare bits between the halves pass the carry for Q31 and bring
  // in the high half's own increment for Q15.
  assign quotient = q15_i ? {shifted[HalfW+15:HalfW], shifted[15:0]} : shifted[31:0];

  always_comb begin
    rounded_a = {quotient[31:16], 1'b1, quotient[15:0]};
    rounded_b = '0;
    if (q15_i) begin
      rounded_a[16] = increment_high;
      rounded_b[16] = increment_high;
    end
  end

  nvp_mac_add #(
      .Width(SumW)
  ) u_increment (
      .a_i    (rounded_a),
      .b_i    (rounded_b),
      .carry_i(increment_low),
      .sum_o  (rounded)
  );

  // saturate or wrap
  // The rounded value fits when the bits above the result, plus any carry out
  // of it, are all copies of its sign. With a carry that means every one of
  // them but the lowest is set.
  function automatic logic fits(logic [Width-1:0] upper, int unsigned upper_w, logic carry);
    logic ones_above;
    logic zeros_above;
    logic lowest;
    ones_above  = 1'b1;
    zeros_above = 1'b1;
    for (int unsigned i = 1; i < upper_w; i++) begin
      ones_above  = ones_above && upper[i];
      zeros_above = zeros_above && !upper[i];
    end
    lowest = upper[0];
    return carry ? ones_above : ((ones_above && lowest) || (zeros_above && !lowest));
  endfunction

  assign fits_q31 = fits(
      Width'(shifted[Width-1:31]), Width - 31, increment_low && (&shifted[30:0])
  );
  assign fits_low = fits(
      Width'(shifted[HalfW-1:15]), HalfW - 15, increment_low && (&shifted[14:0])
  );
  assign fits_high = fits(
      Width'(shifted[Width-1:HalfW+15]), HalfW - 15, increment_high && (&shifted[HalfW+14:HalfW])
  );

  assign saturate_low = sat_i && (q15_i ? !fits_low : !fits_q31);
  assign saturate_high = sat_i && (q15_i ? !fits_high : !fits_q31);

  always_comb begin
    result_o = {rounded[SumW-1:17], rounded[15:0]};
    if (q15_i) begin
      if (saturate_low) result_o[15:0] = negative_low ? 16'h8000 : 16'h7fff;
      if (saturate_high) result_o[31:16] = negative_high ? 16'h8000 : 16'h7fff;
    end else if (saturate_low) begin
      result_o = negative_high ? 32'h8000_0000 : 32'h7fff_ffff;
    end
  end

  assign saturated_o = saturate_low || saturate_high;

  `NVP_ASSERT(SaturateOnlyWhenEnabled, !saturated_o || sat_i)
  `NVP_ASSERT(NoRoundingWithoutShift, (shift_low_i != '0) || !increment_low)

endmodule
