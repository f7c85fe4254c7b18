// Rotator input stages: angle and range reduction, then quadrant folding
//
// The first stage forms the VROTK angle, normalizes the VLN input by its
// leading zeros and finds the VEXP multiple of ln 2. The second stage folds
// the quadrant or the sign of x away and builds the start values x0, y0 and z0
// of the iterations.
`include "nvp_assert.svh"

module nvp_cordic_pre
  import nvp_pkg::*;
  import nvp_cordic_pkg::*;
#(
    parameter  int unsigned Width  = NVP_CORDIC_WIDTH,
    localparam int unsigned InnerW = Width + 6
) (
    input logic clk_i,
    input logic advance_i,

    input nvp_rot_e             func_i,
    input logic     [      3:0] log2n_i,
    input logic     [Width-1:0] x_i,
    input logic     [Width-1:0] y_i,
    input logic     [Width-1:0] z_i,

    output nvp_cordic_elem_t              elem_o,
    output logic             [InnerW-1:0] x_o,
    output logic             [InnerW-1:0] y_o,
    output logic             [InnerW-1:0] z_o
);

  localparam int unsigned Guard = NVP_CORDIC_GUARD;
  localparam int unsigned Fraction = Width + Guard - 1;
  localparam int unsigned LogFraction = Width - NVP_CORDIC_LOG_FRACTION_LOSS;
  localparam int unsigned CountW = $clog2(Width);
  localparam int unsigned ProductW = Width + 1 + 11;
  localparam logic [InnerW-1:0] Ln2 = InnerW'(nvp_cordic_scaled(NVP_CORDIC_LN2, Width));

  // first stage
  nvp_cordic_elem_t                          elem;
  logic             [             Width-1:0] angle;
  logic             [            CountW-1:0] x_sign_bits;
  logic             [            CountW-1:0] y_sign_bits;
  logic                                      normalize;
  logic             [            CountW-1:0] zeros;
  logic             [             Width-1:0] x_normal;
  logic             [             Width-1:0] y_normal;
  logic             [               Width:0] exp_arg;
  logic             [          ProductW-1:0] exp_product;
  logic             [NVP_CORDIC_SHIFT_W-1:0] exp_multiple;

  nvp_cordic_elem_t                          elem_q;
  logic             [               Width:0] a_q;
  logic             [             Width-1:0] y_q;
  logic             [             Width-1:0] z_q;

  // second stage
  logic             [            InnerW-1:0] x_wide;
  logic             [            InnerW-1:0] y_wide;
  logic             [            InnerW-1:0] z_wide;
  logic             [            InnerW-1:0] x_start;
  logic             [            InnerW-1:0] y_start;
  logic             [            InnerW-1:0] z_start;
  logic             [            InnerW-1:0] ln2_multiple;
  logic                                      negative;
  nvp_cordic_elem_t                          elem_out;

  // VROTK angle
  // -k * 2^(Width-LOG2N) keeps only the low LOG2N bits of k, so the bits of
  // z above them drop out of the shift.
  always_comb begin
    angle = z_i;
    if (func_i == NVP_ROT_VROTK) begin
      angle = -(z_i << (Width - 32'(log2n_i)));
    end
  end

  // normalization
  // VLN, the rotations and the vectoring functions shift x, and y with it,
  // left by their redundant sign bits, so that small inputs keep their
  // precision. The output stages shift the results back.
  function automatic logic [CountW-1:0] sign_bits(logic [Width-1:0] value);
    logic [Width-2:0] differs;
    logic [CountW-1:0] count;
    logic found;
    differs = value[Width-2:0] ^ {(Width - 1) {value[Width-1]}};
    count   = CountW'(Width - 1);
    found   = 1'b0;
    for (int bit_index = Width - 2; bit_index >= 0; bit_index--) begin
      if (!found && differs[bit_index]) begin
        count = CountW'(Width - 2 - bit_index);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  assign x_sign_bits = sign_bits(x_i);
  assign y_sign_bits = sign_bits(y_i);
  assign normalize   = nvp_cordic_vectoring(func_i) || nvp_cordic_rotating(func_i);

  always_comb begin
    zeros = '0;
    if (func_i == NVP_ROT_VLN) begin
      zeros = x_sign_bits;
    end else if (normalize) begin
      zeros = (x_sign_bits < y_sign_bits) ? x_sign_bits : y_sign_bits;
    end
    x_normal = x_i << zeros;
    y_normal = y_i << zeros;
  end

  // VEXP multiple of ln 2
  always_comb begin
    exp_arg = -{x_i[Width-1], x_i};
    exp_product = ProductW'(exp_arg) * ProductW'(NVP_CORDIC_INV_LN2);
    exp_multiple = NVP_CORDIC_SHIFT_W'(exp_product >> (LogFraction + NVP_CORDIC_INV_LN2_SHIFT));
  end

  always_comb begin
    elem = '0;
    elem.func = func_i;
    elem.mode = nvp_cordic_mode(func_i);
    elem.vectoring = nvp_cordic_vectoring(func_i);
    elem.shift = NVP_CORDIC_SHIFT_W'(zeros);
    unique case (func_i)
      NVP_ROT_VLN: elem.special = x_i[Width-1] || (x_i == '0);
      NVP_ROT_VEXP: begin
        elem.special = !x_i[Width-1] && (x_i != '0);
        elem.shift   = exp_multiple;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      elem_q <= elem;
      y_q <= y_normal;
      unique case (func_i)
        NVP_ROT_VEXP: a_q <= exp_arg;
        default:      a_q <= {x_normal[Width-1], x_normal};
      endcase
      unique case (func_i)
        NVP_ROT_VROTK, NVP_ROT_VROTA, NVP_ROT_VCROT: z_q <= angle;
        NVP_ROT_VMAGPH:                              z_q <= '0;
        default:                                     z_q <= z_i;
      endcase
    end
  end

  // start values
  assign x_wide   = InnerW'(signed'(a_q)) << Guard;
  assign y_wide   = InnerW'(signed'(y_q)) << Guard;
  assign negative = a_q[Width];

  // The VEXP remainder is q * ln 2 - t with t the negated argument.
  always_comb begin
    ln2_multiple = '0;
    for (int unsigned bit_index = 0; bit_index < NVP_CORDIC_SHIFT_W; bit_index++) begin
      if (elem_q.shift[bit_index]) begin
        ln2_multiple += Ln2 << bit_index;
      end
    end
  end

  always_comb begin
    elem_out = elem_q;
    x_start  = x_wide;
    y_start  = y_wide;
    z_wide   = InnerW'(signed'(z_q)) << Guard;
    z_start  = z_wide;
    unique case (elem_q.func)
      NVP_ROT_VROTK, NVP_ROT_VROTA, NVP_ROT_VCROT: begin
        unique case (z_q[Width-1:Width-2])
          2'd1: begin
            x_start = -y_wide;
            y_start = x_wide;
          end
          2'd2: begin
            x_start = -x_wide;
            y_start = -y_wide;
          end
          2'd3: begin
            x_start = y_wide;
            y_start = -x_wide;
          end
          default: ;
        endcase
        z_start = InnerW'(z_q[Width-3:0]) << Guard;
      end
      NVP_ROT_VMAGPH, NVP_ROT_VCVEC: begin
        z_start = InnerW'(z_q) << Guard;
        if (negative) begin
          x_start = -x_wide;
          y_start = -y_wide;
          z_start = (InnerW'(z_q) << Guard) + (InnerW'(1) << Fraction);
        end
        elem_out.negated = negative;
        elem_out.zero = (a_q == '0) && (y_q == '0);
      end
      NVP_ROT_VHVEC, NVP_ROT_VLVEC: begin
        if (negative) begin
          x_start = -x_wide;
          y_start = -y_wide;
        end
        elem_out.negated = negative;
      end
      NVP_ROT_VLN: begin
        x_start = x_wide + (InnerW'(1) << Fraction);
        y_start = x_wide - (InnerW'(1) << Fraction);
        z_start = '0;
      end
      NVP_ROT_VEXP: begin
        x_start = InnerW'(1) << Fraction;
        y_start = InnerW'(1) << Fraction;
        z_start = ln2_multiple - (InnerW'(a_q) << (Fraction - LogFraction));
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      elem_o <= elem_out;
      x_o <= x_start;
      y_o <= y_start;
      z_o <= z_start;
    end
  end

  `NVP_ASSERT_KNOWN(AdvanceKnown, advance_i, clk_i, 1'b1)

endmodule
