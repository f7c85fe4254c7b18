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
    logic [InnerW-1:0] x_up;
    logic [InnerW-1:0] x_down;
    logic [InnerW-1:0] y_up;
    logic [InnerW-1:0] y_down;
    logic [InnerW-1:0] z_up;
    logic [InnerW-1:0] z_down;
    logic [InnerW-1:0] x_next;
    logic [InnerW-1:0] y_next;
    logic [InnerW-1:0] z_next;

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

    // both directions
    always_comb begin
      unique case (elem_i.mode)
        NVP_CORDIC_CIRC: begin
          x_up   = x[slot] - y_shifted;
          x_down = x[slot] + y_shifted;
        end
        NVP_CORDIC_HYP: begin
          x_up   = x[slot] + y_shifted;
          x_down = x[slot] - y_shifted;
        end
        default: begin
          x_up   = x[slot];
          x_down = x[slot];
        end
      endcase
      y_up   = y[slot] + x_shifted;
      y_down = y[slot] - x_shifted;
      z_up   = z[slot] - angle;
      z_down = z[slot] + angle;
    end

    // The direction of a later slot is the sign of the slot before, which
    // settles only after a full carry. We select its two results with AND-OR
    // instead of a multiplexer, because synthesis folds an add and a subtract
    // under a multiplexer into one adder whose carry-in then waits for the
    // sign, and the stage missed 15.6 ns at the slow corner that way.
    if (slot == 0) begin : g_early
      assign x_next = up ? x_up : x_down;
      assign y_next = up ? y_up : y_down;
      assign z_next = up ? z_up : z_down;
    end else begin : g_late
      assign x_next = ({InnerW{up}} & x_up) | ({InnerW{!up}} & x_down);
      assign y_next = ({InnerW{up}} & y_up) | ({InnerW{!up}} & y_down);
      assign z_next = ({InnerW{up}} & z_up) | ({InnerW{!up}} & z_down);
    end

    assign x[slot+1] = active ? x_next : x[slot];
    assign y[slot+1] = active ? y_next : y[slot];
    assign z[slot+1] = active ? z_next : z[slot];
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
