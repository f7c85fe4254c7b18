// One register stage of rotator iterations
//
// Each slot is one CORDIC iteration with a fixed shift, so there is no barrel
// shifter. A slot that the element's mode does not run passes x, y and z on
// unchanged, which is how the hyperbolic repeats and the circular shift 0 share
// one chain of stages.
`include "nvp_assert.svh"

module nvp_cordic_iter
  import nvp_cordic_pkg::*;
#(
    parameter  int unsigned Width     = NVP_CORDIC_WIDTH,
    parameter  int unsigned FirstSlot = 0,
    parameter  int unsigned Slots     = NVP_CORDIC_ITERS_PER_STAGE,
    localparam int unsigned InnerW    = Width + 6
) (
    input logic clk_i,
    input logic advance_i,

    input nvp_cordic_elem_t              elem_i,
    input logic             [InnerW-1:0] x_i,
    input logic             [InnerW-1:0] y_i,
    input logic             [InnerW-1:0] z_i,

    output nvp_cordic_elem_t              elem_o,
    output logic             [InnerW-1:0] x_o,
    output logic             [InnerW-1:0] y_o,
    output logic             [InnerW-1:0] z_o
);

  localparam int unsigned Fraction = Width + NVP_CORDIC_GUARD - 1;

  logic [Slots:0][InnerW-1:0] x;
  logic [Slots:0][InnerW-1:0] y;
  logic [Slots:0][InnerW-1:0] z;

  assign x[0] = x_i;
  assign y[0] = y_i;
  assign z[0] = z_i;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    localparam int unsigned Shift = nvp_cordic_slot_shift(Width, FirstSlot + slot);
    localparam nvp_cordic_slot_e Kind = nvp_cordic_slot_kind(Width, FirstSlot + slot);
    localparam logic [InnerW-1:0] Atan = InnerW'(nvp_cordic_atan(Width, Shift));
    localparam logic [InnerW-1:0] Atanh = InnerW'(nvp_cordic_atanh(Width, Shift));
    localparam logic [InnerW-1:0] Step = InnerW'(1) << (Fraction - Shift);

    logic              active;
    logic              up;
    logic [InnerW-1:0] x_shifted;
    logic [InnerW-1:0] y_shifted;
    logic [InnerW-1:0] angle;

    always_comb begin
      unique case (Kind)
        NVP_CORDIC_SLOT_NOT_HYP: active = elem_i.mode != NVP_CORDIC_HYP;
        NVP_CORDIC_SLOT_HYP:     active = elem_i.mode == NVP_CORDIC_HYP;
        default:                 active = 1'b1;
      endcase
    end

    // d = +1 turns counterclockwise
    assign up = elem_i.vectoring ? y[slot][InnerW-1] : !z[slot][InnerW-1];
    assign x_shifted = InnerW'($signed(x[slot]) >>> Shift);
    assign y_shifted = InnerW'($signed(y[slot]) >>> Shift);

    always_comb begin
      unique case (elem_i.mode)
        NVP_CORDIC_HYP: angle = Atanh;
        NVP_CORDIC_LIN: angle = Step;
        default:        angle = Atan;
      endcase
    end

    always_comb begin
      x[slot+1] = x[slot];
      y[slot+1] = y[slot];
      z[slot+1] = z[slot];
      if (active) begin
        unique case (elem_i.mode)
          NVP_CORDIC_CIRC: x[slot+1] = up ? x[slot] - y_shifted : x[slot] + y_shifted;
          NVP_CORDIC_HYP:  x[slot+1] = up ? x[slot] + y_shifted : x[slot] - y_shifted;
          default:         ;
        endcase
        y[slot+1] = up ? y[slot] + x_shifted : y[slot] - x_shifted;
        z[slot+1] = up ? z[slot] - angle : z[slot] + angle;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      elem_o <= elem_i;
      x_o <= x[Slots];
      y_o <= y[Slots];
      z_o <= z[Slots];
    end
  end

  `NVP_ASSERT_KNOWN(AdvanceKnown, advance_i, clk_i, 1'b1)

endmodule
