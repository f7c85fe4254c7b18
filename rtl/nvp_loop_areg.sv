// Run-ahead address registers and modes of nvp_loop. The instruction in the
// dispatch stage sees the values left by every instruction dispatched before
// it, and applies its own SETA, SETAB, GETA, ADDA, post-modify, SETVL or
// SETMODE effect when it is dispatched. A squash reloads the committed copies.
`include "nvp_assert.svh"

module nvp_loop_areg
  import nvp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // instruction in the dispatch stage, already a NOP if it has no effect
    input logic     dispatch_i,
    input nvp_uop_t uop_i,

    // restore and APB mode write
    input logic                      squash_i,
    input nvp_areg_t [NVP_AREGS-1:0] restore_areg_i,
    input nvp_mode_t                 restore_mode_i,
    input logic                      mode_wr_valid_i,
    input nvp_mode_t                 mode_wr_i,

    // context before the instruction
    output nvp_mode_t mode_o,
    output nvp_areg_t areg_o,

    // effect of the instruction
    output logic             ar_we_o,
    output nvp_areg_t        ar_value_o,
    output nvp_mode_t        mode_next_o,
    output logic             push_o,
    output logic      [31:0] push_data_o
);

  // Sign and carry room for the circular compares
  localparam int unsigned SumW = 35;

  nvp_areg_t [NVP_AREGS-1:0] areg_q;
  nvp_areg_t [NVP_AREGS-1:0] areg_d;
  nvp_mode_t mode_q;
  nvp_mode_t mode_d;

  nvp_areg_t current;
  logic is_ctrl;
  logic is_seta;
  logic is_setab;
  logic is_geta;
  logic is_adda;
  logic is_ret;
  logic is_lsu;
  logic postmod;
  logic [31:0] start_addr;
  logic [31:0] modified_addr;

  logic signed [SumW-1:0] addr_ext;
  logic signed [SumW-1:0] step_ext;
  logic signed [SumW-1:0] base_ext;
  logic signed [SumW-1:0] length_ext;
  logic signed [SumW-1:0] below_base;
  logic signed [SumW-1:0] above_end;
  logic [31:0] sum;
  logic [31:0] sum_down;
  logic [31:0] sum_up;

  assign current = areg_q[uop_i.ar];

  // Decode
  logic is_element;

  assign is_ctrl = !uop_i.rejected && (uop_i.unit == NVP_UNIT_CTRL);
  assign is_seta = is_ctrl && (uop_i.func == NVP_CTRL_SETA);
  assign is_setab = is_ctrl && (uop_i.func == NVP_CTRL_SETAB);
  assign is_geta = is_ctrl && (uop_i.func == NVP_CTRL_GETA);
  assign is_adda = is_ctrl && (uop_i.func == NVP_CTRL_ADDA);
  assign is_ret = is_ctrl && (uop_i.func == NVP_CTRL_RET);
  assign is_lsu = !uop_i.rejected && (uop_i.unit == NVP_UNIT_LSU);
  assign is_element = !uop_i.rejected && uop_i.rd_elem;
  assign postmod = is_adda || (uop_i.postmod && (is_seta || is_geta || is_lsu || is_element));

  // Post-modify
  // The three candidates are formed side by side from the operands, so the
  // wrap is one carry chain and a select rather than add, compare, subtract.
  assign start_addr = is_seta ? uop_i.scalar0 : current.addr;
  assign addr_ext = SumW'(start_addr);
  assign step_ext = SumW'(signed'(uop_i.scalar1));
  assign base_ext = SumW'(current.base);
  assign length_ext = SumW'(current.length);

  assign below_base = addr_ext + step_ext - base_ext;
  assign above_end = addr_ext + step_ext - base_ext - length_ext;
  assign sum = start_addr + uop_i.scalar1;
  assign sum_down = start_addr + uop_i.scalar1 - current.length;
  assign sum_up = start_addr + uop_i.scalar1 + current.length;

  always_comb begin
    modified_addr = start_addr;
    if (postmod) begin
      if (uop_i.circ && (above_end >= 0)) begin
        modified_addr = sum_down;
      end else if (uop_i.circ && (below_base < 0)) begin
        modified_addr = sum_up;
      end else begin
        modified_addr = sum;
      end
    end
  end

  // New register value
  always_comb begin
    ar_value_o = current;
    if (is_setab) begin
      ar_value_o.base   = uop_i.scalar0;
      ar_value_o.length = uop_i.scalar1;
    end else begin
      ar_value_o.addr = modified_addr;
    end
  end

  assign ar_we_o = is_seta || is_setab || postmod;

  // Modes
  always_comb begin
    mode_next_o = mode_q;
    if (is_ctrl && (uop_i.func == NVP_CTRL_SETVL)) begin
      mode_next_o.vl = uop_i.scalar0[NVP_VL_W-1:0];
    end else if (is_ctrl && (uop_i.func == NVP_CTRL_SETMODE)) begin
      mode_next_o = nvp_mode_t'({uop_i.scalar0[$bits(nvp_mode_t)-1:NVP_VL_W], mode_q.vl});
    end
  end

  // Result value
  assign push_o = is_geta || is_ret;
  assign push_data_o = is_ret ? uop_i.scalar0 : current.addr;

  assign mode_o = mode_q;
  assign areg_o = current;

  // State registers
  always_comb begin
    areg_d = areg_q;
    mode_d = mode_q;
    if (squash_i) begin
      areg_d = restore_areg_i;
      mode_d = restore_mode_i;
    end else if (mode_wr_valid_i) begin
      mode_d = mode_wr_i;
    end else if (dispatch_i) begin
      if (ar_we_o) begin
        areg_d[uop_i.ar] = ar_value_o;
      end
      mode_d = mode_next_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      areg_q <= '0;
      mode_q <= NVP_MODE_RESET;
    end else begin
      areg_q <= areg_d;
      mode_q <= mode_d;
    end
  end

  // Assertions
  `NVP_ASSERT(NoDispatchOnModeWrite, !(mode_wr_valid_i && dispatch_i))
  `NVP_ASSERT(UopKnown, !dispatch_i || !$isunknown(uop_i))
  `NVP_COVER(CoverWrapDown, dispatch_i && postmod && uop_i.circ && (above_end >= 0))
  `NVP_COVER(CoverWrapUp, dispatch_i && postmod && uop_i.circ && (below_base < 0))

endmodule
