// Normalization of one binary32 lane (NM stage, combinational)
//
// The sum is shifted left by its leading-zero count, but never further than
// the limit that keeps the exponent at -126, so a subnormal result comes out
// already denormalized. A negative limit means the whole field lies below the
// subnormal range, and then it is shifted right instead, with the lost bits
// going to the sticky bit. The Q31 result of VQCVTF is negated and clamped
// here and leaves as a bypass.
`include "nvp_assert.svh"

module nvp_fma_norm
  import nvp_pkg::*;
  import nvp_fma_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // The operand signs were used up by the add.
    input nvp_fma_carry_t                       carry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [NVP_FMA_FIELD_W-1:0] mag_i,
    input logic                                 sign_i,

    output nvp_fma_normal_t normal_o
);

  localparam int unsigned FieldW = NVP_FMA_FIELD_W;
  localparam int unsigned SigW = NVP_FMA_SIG_W;
  // A right shift past the significand, guard and round bits leaves only sticky
  localparam int unsigned RightMax = SigW + 3;

  logic [NVP_FMA_LZC_W-1:0] zeros;
  nvp_fma_exp_t zeros_wide;
  logic zero;
  logic normal;
  logic [NVP_FMA_LZC_W-1:0] left_amount;
  nvp_fma_exp_t right_wide;
  logic [4:0] right_amount;
  logic [FieldW-1:0] left_shifted;
  logic [FieldW+RightMax-1:0] right_shifted;
  logic [FieldW-1:0] shifted;
  logic lost;
  nvp_fma_exp_t exp_less_one;

  logic [32:0] int_mag;
  logic int_clamp;
  logic [31:0] int_value;
  nvp_fma_bypass_t int_bypass;

  function automatic logic [NVP_FMA_LZC_W-1:0] leading_zeros(logic [FieldW-1:0] value);
    logic [NVP_FMA_LZC_W-1:0] count;
    count = NVP_FMA_LZC_W'(FieldW);
    for (int unsigned bit_index = 0; bit_index < FieldW; bit_index++) begin
      if (value[bit_index]) begin
        count = NVP_FMA_LZC_W'(FieldW - 1 - bit_index);
      end
    end
    return count;
  endfunction

  // leading zeros and shift amount
  assign zeros = leading_zeros(mag_i);
  assign zeros_wide = nvp_fma_exp_t'({1'b0, zeros});
  assign zero = mag_i == '0;
  assign normal = !carry_i.limit[NVP_FMA_EXP_W-1] && zeros_wide <= carry_i.limit;
  assign left_amount = normal ? zeros : NVP_FMA_LZC_W'(carry_i.limit);
  assign right_wide = -carry_i.limit;
  assign right_amount = (right_wide > nvp_fma_exp_t'(RightMax)) ? 5'(RightMax) : 5'(right_wide);

  // shift
  assign left_shifted = mag_i << left_amount;
  assign right_shifted = {mag_i, RightMax'(0)} >> right_amount;

  always_comb begin
    if (carry_i.limit[NVP_FMA_EXP_W-1]) begin
      shifted = right_shifted[FieldW+RightMax-1:RightMax];
      lost = |right_shifted[RightMax-1:0];
    end else begin
      shifted = left_shifted;
      lost = 1'b0;
    end
  end

  assign exp_less_one = carry_i.limit - zeros_wide;

  // Q31 result
  // The rounded magnitude is at most 2^32, and the clamp is decided on it
  // before the sign is applied.
  assign int_mag = mag_i[32:0];
  assign int_clamp = sign_i ? (int_mag > 33'h0_8000_0000) : (int_mag > 33'h0_7FFF_FFFF);
  assign int_value = sign_i ? -int_mag[31:0] : int_mag[31:0];

  always_comb begin
    int_bypass = '0;
    if (int_clamp) begin
      int_bypass.value = sign_i ? NVP_FMA_Q31_MIN : NVP_FMA_Q31_MAX;
      int_bypass.flags.invalid = 1'b1;
    end else begin
      int_bypass.value = int_value;
      int_bypass.flags.inexact = mag_i[FieldW-1];
    end
  end

  // NM stage result
  always_comb begin
    normal_o = '0;
    normal_o.path = carry_i.path;
    normal_o.bypass = carry_i.bypass;
    normal_o.sign = zero ? carry_i.zero_sign : sign_i;
    normal_o.zero = zero;
    normal_o.sig = shifted[FieldW-1-:SigW];
    normal_o.guard = shifted[FieldW-1-SigW];
    normal_o.round = shifted[FieldW-2-SigW];
    normal_o.sticky = (|shifted[FieldW-3-SigW:0]) || lost;
    normal_o.exp_less_one = normal ? NVP_FMA_BEXP_W'(exp_less_one) : '0;
    normal_o.denormal = !normal;
    normal_o.one_short = exp_less_one == -nvp_fma_exp_t'(1);
    if (carry_i.path == NVP_FMA_PATH_INT) begin
      normal_o.path   = NVP_FMA_PATH_BYPASS;
      normal_o.bypass = int_bypass;
    end
  end

endmodule
