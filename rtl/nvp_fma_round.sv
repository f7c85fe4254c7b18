// Rounding of one binary32 lane (RN step before the WR registers, combinational)
//
// The rounded value is the biased exponent less one, shifted into place, plus
// the significand and the round-up bit, so a carry out of the significand or
// out of a subnormal moves the exponent by itself. Tininess is judged after
// rounding: a result one position short of normal is not tiny when its
// normalized significand would round up to 2^24.
`include "nvp_assert.svh"

module nvp_fma_round
  import nvp_pkg::*;
  import nvp_fma_pkg::*;
(
    input nvp_fma_normal_t normal_i,
    input nvp_frm_e        frm_i,
    input logic            ftz_i,

    output logic           [31:0] result_o,
    output nvp_fma_flags_t        flags_o
);

  localparam int unsigned FracW = NVP_FMA_SIG_W - 1;
  localparam int unsigned SumW = NVP_FMA_BEXP_W + FracW;

  logic sign;
  logic inexact;
  logic round_up;
  logic [SumW-1:0] sum;
  logic overflow;
  logic unbounded_up;
  logic tiny;
  logic flush;
  logic [31:0] overflow_value;

  function automatic logic rounds_up(nvp_frm_e frm, logic negative, logic lsb, logic guard,
                                     logic sticky);
    unique case (frm)
      NVP_FRM_RNE: return guard && (sticky || lsb);
      NVP_FRM_RDN: return negative && (guard || sticky);
      NVP_FRM_RUP: return !negative && (guard || sticky);
      default:     return 1'b0;
    endcase
  endfunction

  assign sign = normal_i.sign;
  assign inexact = normal_i.guard || normal_i.round || normal_i.sticky;
  assign round_up = rounds_up(
      frm_i, sign, normal_i.sig[0], normal_i.guard, normal_i.round || normal_i.sticky
  );

  // rounded value
  assign sum = {normal_i.exp_less_one, FracW'(0)} + SumW'(normal_i.sig) + SumW'(round_up);
  assign overflow = sum[SumW-1:FracW] >= NVP_FMA_BEXP_W'(255);

  // tininess after rounding
  assign unbounded_up = (&{normal_i.sig[FracW-1:0], normal_i.guard}) && rounds_up(
      frm_i, sign, normal_i.guard, normal_i.round, normal_i.sticky
  );
  assign tiny = normal_i.denormal && !(normal_i.one_short && unbounded_up);
  assign flush = ftz_i && !overflow && (sum[SumW-1:FracW] == '0) && (sum[FracW-1:0] != '0);

  always_comb begin
    unique case (frm_i)
      NVP_FRM_RTZ: overflow_value = {sign, 31'h7F7F_FFFF};
      NVP_FRM_RDN: overflow_value = sign ? 32'hFF80_0000 : 32'h7F7F_FFFF;
      NVP_FRM_RUP: overflow_value = sign ? 32'hFF7F_FFFF : 32'h7F80_0000;
      default:     overflow_value = {sign, 31'h7F80_0000};
    endcase
  end

  // result and flags
  always_comb begin
    result_o = '0;
    flags_o  = '0;
    if (normal_i.path == NVP_FMA_PATH_BYPASS) begin
      result_o = normal_i.bypass.value;
      flags_o  = normal_i.bypass.flags;
    end else if (normal_i.zero) begin
      result_o = {sign, 31'd0};
    end else if (overflow) begin
      result_o = overflow_value;
      flags_o.overflow = 1'b1;
      flags_o.inexact = 1'b1;
    end else if (flush) begin
      result_o = {sign, 31'd0};
      flags_o.underflow = 1'b1;
      flags_o.inexact = 1'b1;
    end else begin
      result_o = {sign, sum[30:0]};
      flags_o.underflow = tiny && inexact;
      flags_o.inexact = inexact;
    end
  end

endmodule
