// Operand decode of one binary32 lane (UN stage, combinational)
//
// We map every arithmetic function onto x * y + z: an add multiplies by 1.0
// and a multiply adds a zero of the product's sign. Subnormal x and y are
// normalized here so that the product always has its leading one in the top
// two bits, and the alignment shift of z against the product is worked out
// from the exponents. NaN, infinity, compare, min, max, sign operations and
// out-of-range conversions are finished here and ride to the end as a bypass.
`include "nvp_assert.svh"

module nvp_fma_unpack
  import nvp_pkg::*;
  import nvp_fma_pkg::*;
(
    input nvp_fma_e        func_i,
    input logic            ftz_i,
    input nvp_frm_e        frm_i,
    input logic     [31:0] a_i,
    input logic     [31:0] b_i,
    input logic     [31:0] c_i,

    output nvp_fma_unpacked_t unpacked_o
);

  typedef struct packed {
    logic nan;
    logic snan;
    logic infinite;
    logic zero;
  } class_t;

  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] c;
  /* verilator lint_off UNUSEDSIGNAL */
  // Each operand is classified in full, and not every function needs every class.
  class_t a_class;
  class_t b_class;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [31:0] x;
  logic [31:0] y;
  logic [31:0] z;
  logic z_used;
  /* verilator lint_off UNUSEDSIGNAL */
  class_t x_class;
  class_t y_class;
  class_t z_class;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NVP_FMA_SIG_W-1:0] x_sig;
  logic [NVP_FMA_SIG_W-1:0] y_sig;
  logic [NVP_FMA_SIG_W-1:0] z_sig;
  nvp_fma_exp_t x_exp;
  nvp_fma_exp_t y_exp;
  nvp_fma_exp_t z_exp;
  logic product_sign;
  logic product_zero;
  logic product_inf;
  logic any_nan;
  logic any_snan;
  logic invalid_product;
  logic invalid_sum;
  nvp_fma_exp_t shift_raw;
  logic addend_wins;

  logic [31:0] convert_mag;
  logic [NVP_FMA_SIG_W-1:0] a_sig;
  nvp_fma_exp_t a_exp;
  nvp_fma_exp_t int_shift;

  logic a_less;
  logic equal;
  logic less;
  logic compare_nan;
  logic [31:0] smaller;
  logic [31:0] larger;

  logic fused;
  nvp_fma_bypass_t bypass;
  logic bypass_taken;

  function automatic logic [31:0] flush(logic [31:0] value, logic ftz);
    return (ftz && value[30:23] == 8'd0) ? {value[31], 31'd0} : value;
  endfunction

  function automatic class_t classify(logic [30:0] value);
    class_t result;
    result.nan = (&value[30:23]) && (value[22:0] != '0);
    result.snan = result.nan && !value[22];
    result.infinite = (&value[30:23]) && (value[22:0] == '0);
    result.zero = value[30:0] == '0;
    return result;
  endfunction

  function automatic logic [4:0] leading_zeros(logic [NVP_FMA_SIG_W-1:0] value);
    logic [4:0] count;
    count = 5'(NVP_FMA_SIG_W);
    for (int unsigned bit_index = 0; bit_index < NVP_FMA_SIG_W; bit_index++) begin
      if (value[bit_index]) begin
        count = 5'(NVP_FMA_SIG_W - 1 - bit_index);
      end
    end
    return count;
  endfunction

  // Significand with its leading one at the top and the matching unbiased
  // exponent, which goes down to -149 for the smallest subnormal.
  function automatic logic [NVP_FMA_SIG_W+NVP_FMA_EXP_W-1:0] normalize(logic [30:0] value);
    logic [NVP_FMA_SIG_W-1:0] sig;
    logic [4:0] zeros;
    nvp_fma_exp_t exponent;
    if (value[30:23] == 8'd0) begin
      zeros = leading_zeros({1'b0, value[22:0]});
      sig = {1'b0, value[22:0]} << zeros;
      exponent = -nvp_fma_exp_t'(126) - nvp_fma_exp_t'(zeros);
    end else begin
      sig = {1'b1, value[22:0]};
      exponent = nvp_fma_exp_t'(value[30:23]) - nvp_fma_exp_t'(127);
    end
    return {sig, exponent};
  endfunction

  // inputs after flush-to-zero
  assign a = flush(a_i, ftz_i);
  assign b = flush(b_i, ftz_i);
  assign c = flush(c_i, ftz_i);
  assign a_class = classify(a[30:0]);
  assign b_class = classify(b[30:0]);

  // operand mapping onto x * y + z
  always_comb begin
    x = a;
    y = NVP_FMA_ONE;
    z = '0;
    z_used = 1'b1;
    unique case (func_i)
      NVP_FMA_VFADD: z = b;
      NVP_FMA_VFSUB: z = {~b[31], b[30:0]};
      NVP_FMA_VFMUL: begin
        y = b;
        z = {a[31] ^ b[31], 31'd0};
        z_used = 1'b0;
      end
      NVP_FMA_VFMA: begin
        y = b;
        z = c;
      end
      NVP_FMA_VFMS: begin
        y = b;
        z = {~c[31], c[30:0]};
      end
      NVP_FMA_VFNMA: begin
        x = {~a[31], a[30:0]};
        y = b;
        z = c;
      end
      default: z_used = 1'b0;
    endcase
  end

  assign x_class = classify(x[30:0]);
  assign y_class = classify(y[30:0]);
  assign z_class = classify(z[30:0]);
  assign {x_sig, x_exp} = normalize(x[30:0]);
  assign {y_sig, y_exp} = normalize(y[30:0]);
  assign z_sig = (z[30:23] == 8'd0) ? {1'b0, z[22:0]} : {1'b1, z[22:0]};
  assign z_exp = (z[30:23] == 8'd0) ? -nvp_fma_exp_t'(126)
                                    : nvp_fma_exp_t'(z[30:23]) - nvp_fma_exp_t'(127);

  // special cases of the fused path
  assign product_sign = x[31] ^ y[31];
  assign product_zero = x_class.zero || y_class.zero;
  assign any_nan = x_class.nan || y_class.nan || (z_used && z_class.nan);
  assign any_snan = x_class.snan || y_class.snan || (z_used && z_class.snan);
  assign invalid_product = (x_class.infinite && y_class.zero) || (x_class.zero && y_class.infinite);
  assign product_inf = (x_class.infinite || y_class.infinite) && !any_nan && !invalid_product;
  assign invalid_sum = product_inf && z_class.infinite && (product_sign != z[31]);

  // alignment
  // The addend starts with its LSB at field bit 51 and moves right by
  // x_exp + y_exp - z_exp + 27, which puts it level with the product. When the
  // addend is so much larger that the shift would be negative, it stays at the
  // top and the product, now below its guard bit, still counts as sticky.
  assign shift_raw = x_exp + y_exp - z_exp + nvp_fma_exp_t'(27);
  assign addend_wins = product_zero || (!z_class.zero && shift_raw < 0);

  // Q31 conversions
  assign convert_mag = a_i[31] ? -a_i : a_i;
  assign {a_sig, a_exp} = normalize(a[30:0]);
  assign int_shift = nvp_fma_exp_t'(16) - a_exp;

  // compare, min and max
  assign a_less = (a[31] != b[31]) ? a[31] : a[31] ? (a[30:0] > b[30:0]) : (a[30:0] < b[30:0]);
  assign compare_nan = a_class.nan || b_class.nan;
  assign equal = !compare_nan && ((a == b) || (a_class.zero && b_class.zero));
  assign less = !compare_nan && !(a_class.zero && b_class.zero) && a_less;
  assign smaller = a_less ? a : b;
  assign larger = a_less ? b : a;

  always_comb begin
    fused = 1'b0;
    bypass = '0;
    bypass_taken = 1'b1;
    unique case (func_i)
      NVP_FMA_VFMIN, NVP_FMA_VFMAX: begin
        if (a_class.snan || b_class.snan) begin
          bypass.value = NVP_FMA_QNAN;
          bypass.flags.invalid = 1'b1;
        end else if (a_class.nan && b_class.nan) begin
          bypass.value = NVP_FMA_QNAN;
        end else if (a_class.nan) begin
          bypass.value = b;
        end else if (b_class.nan) begin
          bypass.value = a;
        end else begin
          bypass.value = (func_i == NVP_FMA_VFMIN) ? smaller : larger;
        end
      end
      NVP_FMA_VFEQ: begin
        bypass.value = {32{equal}};
        bypass.flags.invalid = a_class.snan || b_class.snan;
      end
      NVP_FMA_VFLT: begin
        bypass.value = {32{less}};
        bypass.flags.invalid = compare_nan;
      end
      NVP_FMA_VFLE: begin
        bypass.value = {32{less || equal}};
        bypass.flags.invalid = compare_nan;
      end
      NVP_FMA_VFABS: bypass.value = a_class.nan ? NVP_FMA_QNAN : {1'b0, a[30:0]};
      NVP_FMA_VFNEG: bypass.value = a_class.nan ? NVP_FMA_QNAN : {~a[31], a[30:0]};
      NVP_FMA_VQCVTF: begin
        if (a_class.nan) begin
          bypass.value = NVP_FMA_Q31_MAX;
          bypass.flags.invalid = 1'b1;
        end else if (a_class.infinite || a_exp > 0) begin
          bypass.value = a[31] ? NVP_FMA_Q31_MIN : NVP_FMA_Q31_MAX;
          bypass.flags.invalid = 1'b1;
        end else if (a_class.zero) begin
          bypass.value = '0;
        end else begin
          bypass_taken = 1'b0;
        end
      end
      NVP_FMA_VFCVTQ: begin
        bypass_taken = 1'b0;
        fused = 1'b1;
      end
      default: begin
        if (any_nan || invalid_product || invalid_sum) begin
          bypass.value = NVP_FMA_QNAN;
          bypass.flags.invalid = any_snan || invalid_product || invalid_sum;
        end else if (product_inf) begin
          bypass.value = {product_sign, 8'hFF, 23'd0};
        end else if (z_class.infinite) begin
          bypass.value = {z[31], 8'hFF, 23'd0};
        end else begin
          bypass_taken = 1'b0;
          fused = 1'b1;
        end
      end
    endcase
  end

  // UN stage result
  always_comb begin
    unpacked_o = '0;
    unpacked_o.carry.bypass = bypass;
    unpacked_o.carry.path = bypass_taken ? NVP_FMA_PATH_BYPASS :
                            fused ? NVP_FMA_PATH_FUSED : NVP_FMA_PATH_INT;
    if (func_i == NVP_FMA_VFCVTQ) begin
      // The Q31 magnitude rides in the two multiplier operands and replaces
      // the product in M1. Its LSB has weight 2^-31, so field bit 0 is 2^-32.
      unpacked_o.convert = 1'b1;
      unpacked_o.sig_x = convert_mag[31:8];
      unpacked_o.sig_y = {16'd0, convert_mag[7:0]};
      unpacked_o.carry.sign_product = a_i[31];
      unpacked_o.carry.sign_addend = a_i[31];
      unpacked_o.carry.zero_sign = 1'b0;
      unpacked_o.carry.limit = nvp_fma_exp_t'(200 - 32);
      unpacked_o.shift = '1;
    end else if (func_i == NVP_FMA_VQCVTF) begin
      // The integer's units bit lands on field bit 27
      unpacked_o.sig_z = a_sig;
      unpacked_o.carry.sign_addend = a[31];
      unpacked_o.shift = (int_shift > nvp_fma_exp_t'(2 ** NVP_FMA_SHIFT_W - 1)) ? '1
                                                                   : NVP_FMA_SHIFT_W'(int_shift);
    end else begin
      unpacked_o.sig_x = x_sig;
      unpacked_o.sig_y = y_sig;
      unpacked_o.sig_z = z_class.zero ? '0 : z_sig;
      unpacked_o.carry.sign_product = product_sign;
      unpacked_o.carry.sign_addend = z[31];
      unpacked_o.carry.subtract = product_sign != z[31];
      unpacked_o.carry.zero_sign = (product_sign == z[31]) ? product_sign : (frm_i == NVP_FRM_RDN);
      // The limit is the largest left shift of the sum that keeps the result
      // exponent at or above -126: 200 plus the exponent of field bit 0.
      if (addend_wins) begin
        unpacked_o.shift = '0;
        unpacked_o.carry.limit = z_exp + nvp_fma_exp_t'(126);
      end else begin
        unpacked_o.shift = (z_class.zero || shift_raw > nvp_fma_exp_t'(2 ** NVP_FMA_SHIFT_W - 1)) ?
            '1 : NVP_FMA_SHIFT_W'(shift_raw);
        unpacked_o.carry.limit = x_exp + y_exp + nvp_fma_exp_t'(153);
      end
    end
  end

endmodule
