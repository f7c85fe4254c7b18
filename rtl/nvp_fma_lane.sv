// One binary32 lane: decode, multiply, align, add, normalize and round
//
// Raw operands enter the OP registers and are decoded into UN. M1 holds the
// four 12x12 partial products beside the addend, already shifted into the
// sum field, and M2 holds the 48-bit product. AD adds or subtracts the two,
// computing P - C and C - P at once so that the magnitude needs no second
// pass. NM normalizes, and the WR queue keeps rounded elements and their
// flags until the register file takes the group. Control and the stage enables come from
// nvp_fma.
`include "nvp_assert.svh"

module nvp_fma_lane
  import nvp_pkg::*;
  import nvp_fma_pkg::*;
#(
    parameter int unsigned WrDepth = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // OP stage
    input logic        skid_load_i,
    input logic        skid_take_i,
    input logic        op_load_i,
    input logic [31:0] a_i,
    input logic [31:0] b_i,
    input logic [31:0] c_i,

    // UN stage
    input logic     un_load_i,
    input nvp_fma_e un_func_i,
    input logic     un_ftz_i,
    input nvp_frm_e un_frm_i,

    // M1, M2, AD and NM stages
    input logic     m1_load_i,
    input logic     m2_load_i,
    input logic     ad_load_i,
    input nvp_frm_e ad_frm_i,
    input logic     nm_load_i,

    // WR queue
    input  logic           [WrDepth-1:0]       wr_load_i,
    input  logic           [WrDepth-2:0]       wr_from_next_i,
    input  nvp_frm_e                           wr_frm_i,
    input  logic                               wr_ftz_i,
    output logic           [WrDepth-1:0][31:0] result_o,
    output nvp_fma_flags_t [WrDepth-1:0]       flags_o
);

  localparam int unsigned SigW = NVP_FMA_SIG_W;
  localparam int unsigned HalfW = SigW / 2;
  localparam int unsigned PartW = NVP_FMA_PART_W;
  localparam int unsigned ProdW = NVP_FMA_PROD_W;
  localparam int unsigned FieldW = NVP_FMA_FIELD_W;
  // The addend's LSB sits at field bit 51 before the shift
  localparam int unsigned AddendLsb = FieldW - SigW;
  // Past this shift the whole addend is sticky
  localparam int unsigned ShiftOut = FieldW;
  // VQCVTF puts the integer's units bit on field bit 27
  localparam int unsigned IntLsb = 27;

  // OP registers
  logic              [               31:0]       a_skid_q;
  logic              [               31:0]       b_skid_q;
  logic              [               31:0]       c_skid_q;
  logic              [               31:0]       a_q;
  logic              [               31:0]       b_q;
  logic              [               31:0]       c_q;

  // UN registers
  nvp_fma_unpacked_t                             unpacked;
  nvp_fma_unpacked_t                             un_q;

  // M1 registers
  logic              [          PartW-1:0]       high_high_q;
  logic              [          PartW-1:0]       high_low_q;
  logic              [          PartW-1:0]       low_high_q;
  logic              [          PartW-1:0]       low_low_q;
  logic              [         FieldW-1:0]       addend_m1_q;
  nvp_fma_carry_t                                carry_m1_q;

  // M2 registers
  logic              [          ProdW-1:0]       product_q;
  logic              [         FieldW-1:0]       addend_m2_q;
  nvp_fma_carry_t                                carry_m2_q;

  // AD registers
  logic              [         FieldW-1:0]       mag_q;
  logic                                          sign_q;
  nvp_fma_carry_t                                carry_ad_q;

  // NM and WR registers
  nvp_fma_normal_t                               normal;
  nvp_fma_normal_t                               nm_q;
  logic              [               31:0]       rounded;
  nvp_fma_flags_t                                rounded_flags;
  logic              [        WrDepth-1:0][31:0] result_in;
  nvp_fma_flags_t    [        WrDepth-1:0]       flags_in;
  logic              [        WrDepth-1:0][31:0] result_q;
  nvp_fma_flags_t    [        WrDepth-1:0]       flags_q;

  logic              [          HalfW-1:0]       x_high;
  logic              [          HalfW-1:0]       x_low;
  logic              [          HalfW-1:0]       y_high;
  logic              [          HalfW-1:0]       y_low;
  logic              [NVP_FMA_SHIFT_W-1:0]       addend_shift;
  logic              [    FieldW+SigW-1:0]       addend_wide;
  logic              [         FieldW-1:0]       addend_field;

  logic              [          ProdW-1:0]       product;
  logic              [         FieldW-1:0]       product_field;
  logic              [           FieldW:0]       sum;
  logic              [           FieldW:0]       difference_less_one;
  logic              [           FieldW:0]       difference;
  logic                                          negative;
  logic              [         FieldW-1:0]       fused_mag;
  logic                                          fused_sign;

  logic              [               31:0]       int_mag;
  logic                                          int_guard;
  logic                                          int_sticky;
  logic                                          int_up;
  logic              [               32:0]       int_rounded;

  logic              [         FieldW-1:0]       mag;
  logic                                          sign;

  // skid and OP registers
  always_ff @(posedge clk_i) begin
    if (skid_load_i) begin
      a_skid_q <= a_i;
      b_skid_q <= b_i;
      c_skid_q <= c_i;
    end
    if (op_load_i) begin
      a_q <= skid_take_i ? a_skid_q : a_i;
      b_q <= skid_take_i ? b_skid_q : b_i;
      c_q <= skid_take_i ? c_skid_q : c_i;
    end
  end

  // UN: decode
  nvp_fma_unpack u_unpack (
      .func_i    (un_func_i),
      .ftz_i     (un_ftz_i),
      .frm_i     (un_frm_i),
      .a_i       (a_q),
      .b_i       (b_q),
      .c_i       (c_q),
      .unpacked_o(unpacked)
  );

  always_ff @(posedge clk_i) begin
    if (un_load_i) begin
      un_q <= unpacked;
    end
  end

  // M1: partial products and addend alignment
  assign {x_high, x_low} = un_q.sig_x;
  assign {y_high, y_low} = un_q.sig_y;
  // Bits shifted below field bit 0 are ORed into it as sticky
  assign addend_shift = (un_q.shift > NVP_FMA_SHIFT_W'(ShiftOut)) ? NVP_FMA_SHIFT_W'(ShiftOut)
                                                                  : un_q.shift;
  assign addend_wide = {un_q.sig_z, AddendLsb'(0), SigW'(0)} >> addend_shift;
  assign addend_field = {addend_wide[FieldW+SigW-1:SigW+1], |addend_wide[SigW:0]};

  always_ff @(posedge clk_i) begin
    if (m1_load_i) begin
      if (un_q.convert) begin
        // VFCVTQ: the Q31 magnitude stands in for the product
        high_high_q <= PartW'(un_q.sig_x[SigW-1:SigW-8]);
        high_low_q  <= '0;
        low_high_q  <= '0;
        low_low_q   <= {un_q.sig_x[SigW-9:0], un_q.sig_y[7:0]};
      end else begin
        high_high_q <= x_high * y_high;
        high_low_q  <= x_high * y_low;
        low_high_q  <= x_low * y_high;
        low_low_q   <= x_low * y_low;
      end
      addend_m1_q <= addend_field;
      carry_m1_q  <= un_q.carry;
    end
  end

  // M2: product sum
  assign product = (ProdW'(high_high_q) << (2 * HalfW)) +
                   ((ProdW'(high_low_q) + ProdW'(low_high_q)) << HalfW) + ProdW'(low_low_q);

  always_ff @(posedge clk_i) begin
    if (m2_load_i) begin
      product_q   <= product;
      addend_m2_q <= addend_m1_q;
      carry_m2_q  <= carry_m1_q;
    end
  end

  // AD: add or subtract
  // P + ~C is P - C - 1, and its complement is C - P, so one carry chain and
  // its +1 twin give the magnitude whichever operand is larger.
  assign product_field = {(FieldW - ProdW - 1)'(0), product_q, 1'b0};
  assign sum = {1'b0, product_field} + {1'b0, addend_m2_q};
  assign difference_less_one = {1'b0, product_field} + {1'b1, ~addend_m2_q};
  assign difference = difference_less_one + (FieldW + 1)'(1);
  assign negative = difference[FieldW];

  always_comb begin
    if (!carry_m2_q.subtract) begin
      fused_mag  = sum[FieldW-1:0];
      fused_sign = carry_m2_q.sign_product;
    end else if (negative) begin
      fused_mag  = ~difference_less_one[FieldW-1:0];
      fused_sign = carry_m2_q.sign_addend;
    end else begin
      fused_mag  = difference[FieldW-1:0];
      fused_sign = carry_m2_q.sign_product;
    end
  end

  // VQCVTF: integer, guard and sticky
  assign int_mag = addend_m2_q[IntLsb+31:IntLsb];
  assign int_guard = addend_m2_q[IntLsb-1];
  assign int_sticky = |addend_m2_q[IntLsb-2:0];
  always_comb begin
    unique case (ad_frm_i)
      NVP_FRM_RNE: int_up = int_guard && (int_sticky || int_mag[0]);
      NVP_FRM_RDN: int_up = carry_m2_q.sign_addend && (int_guard || int_sticky);
      NVP_FRM_RUP: int_up = !carry_m2_q.sign_addend && (int_guard || int_sticky);
      default:     int_up = 1'b0;
    endcase
  end
  assign int_rounded = 33'(int_mag) + 33'(int_up);

  // The integer path parks its inexact flag in the top field bit, which its
  // magnitude never reaches.
  always_comb begin
    if (carry_m2_q.path == NVP_FMA_PATH_INT) begin
      mag  = {int_guard || int_sticky, (FieldW - 34)'(0), int_rounded};
      sign = carry_m2_q.sign_addend;
    end else begin
      mag  = fused_mag;
      sign = fused_sign;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ad_load_i) begin
      mag_q      <= mag;
      sign_q     <= sign;
      carry_ad_q <= carry_m2_q;
    end
  end

  // NM: normalize
  nvp_fma_norm u_norm (
      .carry_i (carry_ad_q),
      .mag_i   (mag_q),
      .sign_i  (sign_q),
      .normal_o(normal)
  );

  always_ff @(posedge clk_i) begin
    if (nm_load_i) begin
      nm_q <= normal;
    end
  end

  // WR: round
  nvp_fma_round u_round (
      .normal_i(nm_q),
      .frm_i   (wr_frm_i),
      .ftz_i   (wr_ftz_i),
      .result_o(rounded),
      .flags_o (rounded_flags)
  );

  for (genvar slot = 0; slot < WrDepth - 1; slot++) begin : g_wr_in
    assign result_in[slot] = wr_from_next_i[slot] ? result_q[slot+1] : rounded;
    assign flags_in[slot]  = wr_from_next_i[slot] ? flags_q[slot+1] : rounded_flags;
  end
  assign result_in[WrDepth-1] = rounded;
  assign flags_in[WrDepth-1]  = rounded_flags;

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < WrDepth; slot++) begin
      if (wr_load_i[slot]) begin
        result_q[slot] <= result_in[slot];
        flags_q[slot]  <= flags_in[slot];
      end
    end
  end

  assign result_o = result_q;
  assign flags_o  = flags_q;

  // The sticky shortcut of the alignment needs a normalized product, and the
  // field is wide enough that an effective addition never carries out.
  `NVP_ASSERT(
      ProductNormalized,
      !(ad_load_i && carry_m2_q.path == NVP_FMA_PATH_FUSED && addend_m2_q != '0 && product_q != '0 && product_q[ProdW-1-:2] == 2'b00))
  `NVP_ASSERT(
      SumNoCarry,
      !(ad_load_i && carry_m2_q.path == NVP_FMA_PATH_FUSED && !carry_m2_q.subtract && sum[FieldW]))

endmodule
