// Rotator formats, stage plan and constants
package nvp_cordic_pkg;

  import nvp_pkg::*;
  import nvp_cordic_table_pkg::*;

  // Full-width formats
  localparam int unsigned NVP_CORDIC_WIDTH = 32;
  localparam int unsigned NVP_CORDIC_GUARD = 4;
  localparam int unsigned NVP_CORDIC_ITERS_PER_STAGE = 2;
  localparam int unsigned NVP_CORDIC_PRE_STAGES = 2;
  localparam int unsigned NVP_CORDIC_POST_STAGES = 4;

  // VLN and VEXP keep 25 fraction bits at full width
  localparam int unsigned NVP_CORDIC_LOG_FRACTION_LOSS = 7;
  localparam int unsigned NVP_CORDIC_SHIFT_W = 7;

  // round(ln 2 * 2^35)
  localparam logic [39:0] NVP_CORDIC_LN2 = 40'd23816355775;

  // 1477 / 1024 is just below 1 / ln 2, so the VEXP remainder stays small and
  // never positive by more than the rounding of LN2.
  localparam int unsigned NVP_CORDIC_INV_LN2 = 1477;
  localparam int unsigned NVP_CORDIC_INV_LN2_SHIFT = 10;

  // Gain compensation terms, (a >> shift) added or subtracted
  localparam int unsigned NVP_CORDIC_GAIN_TERMS = 13;
  localparam logic [NVP_CORDIC_GAIN_TERMS-1:0][5:0] NVP_CORDIC_CIRC_SHIFT = {
    6'd34, 6'd29, 6'd27, 6'd25, 6'd23, 6'd20, 6'd16, 6'd14, 6'd12, 6'd9, 6'd6, 6'd3, 6'd1
  };
  localparam logic [NVP_CORDIC_GAIN_TERMS-1:0] NVP_CORDIC_CIRC_NEG = 13'b0001110011100;
  localparam logic [NVP_CORDIC_GAIN_TERMS-1:0] NVP_CORDIC_CIRC_USED = 13'h1fff;
  localparam logic [NVP_CORDIC_GAIN_TERMS-1:0][5:0] NVP_CORDIC_HYP_SHIFT = {
    6'd0, 6'd0, 6'd27, 6'd24, 6'd21, 6'd17, 6'd15, 6'd11, 6'd8, 6'd6, 6'd4, 6'd2, 6'd0
  };
  localparam logic [NVP_CORDIC_GAIN_TERMS-1:0] NVP_CORDIC_HYP_NEG = 13'b0001001000100;
  localparam logic [NVP_CORDIC_GAIN_TERMS-1:0] NVP_CORDIC_HYP_USED = 13'h07ff;

  typedef enum logic [1:0] {
    NVP_CORDIC_CIRC = 2'd0,
    NVP_CORDIC_LIN  = 2'd1,
    NVP_CORDIC_HYP  = 2'd2
  } nvp_cordic_mode_e;

  // Which modes run an iteration slot
  typedef enum logic [1:0] {
    NVP_CORDIC_SLOT_ALL     = 2'd0,
    NVP_CORDIC_SLOT_NOT_HYP = 2'd1,
    NVP_CORDIC_SLOT_HYP     = 2'd2
  } nvp_cordic_slot_e;

  // One element on its way through a rotator
  typedef struct packed {
    nvp_rot_e                      func;
    nvp_cordic_mode_e              mode;
    logic                          vectoring;
    logic                          special;
    logic                          negated;
    logic                          zero;
    logic [NVP_CORDIC_SHIFT_W-1:0] shift;
  } nvp_cordic_elem_t;

  // Stage plan
  function automatic int unsigned nvp_cordic_last_shift(int unsigned width);
    return width - 2;
  endfunction

  function automatic bit nvp_cordic_repeated(int unsigned shift);
    return shift == 4 || shift == 13;
  endfunction

  function automatic int unsigned nvp_cordic_slots(int unsigned width);
    int unsigned count;
    count = 0;
    for (int unsigned shift = 0; shift <= nvp_cordic_last_shift(width); shift++) begin
      count += nvp_cordic_repeated(shift) ? 2 : 1;
    end
    return count;
  endfunction

  function automatic int unsigned nvp_cordic_slot_shift(int unsigned width, int unsigned slot);
    int unsigned index;
    index = 0;
    for (int unsigned shift = 0; shift <= nvp_cordic_last_shift(width); shift++) begin
      if (index == slot || (nvp_cordic_repeated(shift) && index + 1 == slot)) begin
        return shift;
      end
      index += nvp_cordic_repeated(shift) ? 2 : 1;
    end
    return 0;
  endfunction

  function automatic nvp_cordic_slot_e nvp_cordic_slot_kind(int unsigned width, int unsigned slot);
    int unsigned index;
    index = 0;
    for (int unsigned shift = 0; shift <= nvp_cordic_last_shift(width); shift++) begin
      if (index == slot) begin
        return (shift == 0) ? NVP_CORDIC_SLOT_NOT_HYP : NVP_CORDIC_SLOT_ALL;
      end
      if (nvp_cordic_repeated(shift) && index + 1 == slot) begin
        return NVP_CORDIC_SLOT_HYP;
      end
      index += nvp_cordic_repeated(shift) ? 2 : 1;
    end
    return NVP_CORDIC_SLOT_ALL;
  endfunction

  function automatic int unsigned nvp_cordic_iter_stages(int unsigned width);
    return (nvp_cordic_slots(width) + NVP_CORDIC_ITERS_PER_STAGE - 1) / NVP_CORDIC_ITERS_PER_STAGE;
  endfunction

  function automatic int unsigned nvp_cordic_latency(int unsigned width);
    return NVP_CORDIC_PRE_STAGES + nvp_cordic_iter_stages(width) + NVP_CORDIC_POST_STAGES;
  endfunction

  // Carry-save tree: every group of three rows becomes two
  function automatic int unsigned nvp_cordic_carry_save_rows(int unsigned rows, int unsigned level);
    int unsigned count;
    count = rows;
    for (int unsigned step = 0; step < level; step++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int unsigned nvp_cordic_carry_save_levels(int unsigned rows);
    int unsigned count;
    int unsigned level;
    count = rows;
    level = 0;
    while (count > 2) begin
      count = count - count / 3;
      level++;
    end
    return level;
  endfunction

  // Constants at a reduced width are the full-width ones rounded once more.
  function automatic logic [39:0] nvp_cordic_scaled(logic [39:0] full, int unsigned width);
    if (width >= NVP_CORDIC_WIDTH) begin
      return full;
    end
    return (full + (40'd1 << (NVP_CORDIC_WIDTH - 1 - width))) >> (NVP_CORDIC_WIDTH - width);
  endfunction

  function automatic logic [39:0] nvp_cordic_atan(int unsigned width, int unsigned shift);
    return nvp_cordic_scaled(40'(NVP_CORDIC_ATAN[shift]), width);
  endfunction

  function automatic logic [39:0] nvp_cordic_atanh(int unsigned width, int unsigned shift);
    return nvp_cordic_scaled(40'(NVP_CORDIC_ATANH[shift]), width);
  endfunction

  function automatic logic [39:0] nvp_cordic_atan_sum(int unsigned width);
    logic [39:0] sum;
    sum = '0;
    for (int unsigned shift = 0; shift <= nvp_cordic_last_shift(width); shift++) begin
      sum += nvp_cordic_atan(width, shift);
    end
    return sum;
  endfunction

  // Mode and direction of each rotator function
  function automatic nvp_cordic_mode_e nvp_cordic_mode(nvp_rot_e func);
    unique case (func)
      NVP_ROT_VLN, NVP_ROT_VEXP, NVP_ROT_VHROT, NVP_ROT_VHVEC: return NVP_CORDIC_HYP;
      NVP_ROT_VLROT, NVP_ROT_VLVEC: return NVP_CORDIC_LIN;
      default: return NVP_CORDIC_CIRC;
    endcase
  endfunction

  function automatic logic nvp_cordic_vectoring(nvp_rot_e func);
    return func inside {NVP_ROT_VMAGPH, NVP_ROT_VLN, NVP_ROT_VCVEC, NVP_ROT_VHVEC, NVP_ROT_VLVEC};
  endfunction

  // Circular rotations by index or angle
  function automatic logic nvp_cordic_rotating(nvp_rot_e func);
    return func inside {NVP_ROT_VROTK, NVP_ROT_VROTA, NVP_ROT_VCROT};
  endfunction

endpackage
