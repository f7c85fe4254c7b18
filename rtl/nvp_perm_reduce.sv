// Cross-lane reduction of the permute unit. Every input group goes through a
// tree of pairwise sums, maxima or minima over three stages, and a fourth
// stage folds it into the running value. Each stage has one adder or
// comparator in its path, because the whole tree and a 40-bit carry do not fit
// one cycle. The result is saturated or wrapped to 32 bits (or two Q15 halves)
// on its way out. With fewer than eight lanes the upper tree stages pass their
// one value on, so the latency stays the same.
`include "nvp_assert.svh"

module nvp_perm_reduce
  import nvp_pkg::*;
  import nvp_perm_pkg::*;
#(
    parameter int unsigned Lanes = NVP_LANES
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample rst_ni in their disable clause.
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                                valid_i,
    input logic                                first_i,
    input logic                                last_i,
    input logic          [    Lanes-1:0]       mask_i,
    input logic          [    Lanes-1:0][31:0] data_i,
    input nvp_perm_red_e                       op_i,
    input logic                                q15_i,
    input logic                                sat_i,
    input logic                                flush_i,

    output logic        done_o,
    output logic [31:0] result_o,
    output logic        saturated_o,
    output logic        busy_o
);

  localparam int unsigned Level1 = Lanes / 2;
  localparam int unsigned Level2 = (Lanes >= 4) ? Lanes / 4 : 1;

  typedef logic signed [NVP_PERM_WIDE_W-1:0] wide_t;
  typedef logic signed [NVP_PERM_NARROW_W-1:0] narrow_t;

  // Stage state
  nvp_perm_value_t [Lanes-1:0] lane_value;
  nvp_perm_value_t [Level1-1:0] level1_d;
  nvp_perm_value_t [Level1-1:0] level1_q;
  nvp_perm_value_t [Level2-1:0] level2_d;
  nvp_perm_value_t [Level2-1:0] level2_q;
  nvp_perm_value_t level3_d;
  nvp_perm_value_t level3_q;
  nvp_perm_value_t total_q;
  logic [2:0] valid_q;
  logic [2:0] first_q;
  logic [2:0] last_q;
  logic done_q;
  nvp_perm_red_e op_q;
  logic q15_q;
  logic sat_q;

  // Identity of the operation, for lanes past VL
  function automatic nvp_perm_value_t identity(nvp_perm_red_e op);
    nvp_perm_value_t value;
    unique case (op)
      NVP_PERM_RED_MAX: begin
        value.wide   = -wide_t'(64'sh8000_0000);
        value.narrow = -narrow_t'(32'sh8000);
      end
      NVP_PERM_RED_MIN: begin
        value.wide   = wide_t'(64'sh7fff_ffff);
        value.narrow = narrow_t'(32'sh7fff);
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic nvp_perm_value_t combine(nvp_perm_value_t a, nvp_perm_value_t b,
                                              nvp_perm_red_e op);
    nvp_perm_value_t value;
    unique case (op)
      NVP_PERM_RED_MAX: begin
        value.wide   = (a.wide > b.wide) ? a.wide : b.wide;
        value.narrow = (a.narrow > b.narrow) ? a.narrow : b.narrow;
      end
      NVP_PERM_RED_MIN: begin
        value.wide   = (a.wide < b.wide) ? a.wide : b.wide;
        value.narrow = (a.narrow < b.narrow) ? a.narrow : b.narrow;
      end
      default: begin
        value.wide   = a.wide + b.wide;
        value.narrow = a.narrow + b.narrow;
      end
    endcase
    return value;
  endfunction

  // Lane values
  // A lane past VL leaves the pair's value to the other lane, or to the
  // identity when both are past VL. Combined with a lane value, the identity
  // gives that value back, so the mask and the operation's identity are
  // applied after the first adder instead of in front of it.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (q15_i) begin
        lane_value[lane].wide   = wide_t'($signed(data_i[lane][31:16]));
        lane_value[lane].narrow = narrow_t'($signed(data_i[lane][15:0]));
      end else begin
        lane_value[lane].wide   = wide_t'($signed(data_i[lane]));
        lane_value[lane].narrow = '0;
      end
    end
    for (int k = 0; k < Level1; k++) begin
      unique case (mask_i[2*k+:2])
        2'b11:   level1_d[k] = combine(lane_value[2*k], lane_value[2*k+1], op_i);
        2'b01:   level1_d[k] = lane_value[2*k];
        2'b10:   level1_d[k] = lane_value[2*k+1];
        default: level1_d[k] = identity(op_i);
      endcase
    end
  end

  // Upper tree stages
  if (Lanes >= 4) begin : g_level2
    always_comb begin
      for (int k = 0; k < Level2; k++) begin
        level2_d[k] = combine(level1_q[2*k], level1_q[2*k+1], op_q);
      end
    end
  end else begin : g_level2_pass
    assign level2_d = level1_q;
  end

  if (Lanes >= 8) begin : g_level3
    assign level3_d = combine(level2_q[0], level2_q[1], op_q);
  end else begin : g_level3_pass
    assign level3_d = level2_q[0];
  end

  // Tree and running value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      last_q <= '0;
      done_q <= 1'b0;
      op_q <= NVP_PERM_RED_SUM;
      q15_q <= 1'b0;
      sat_q <= 1'b0;
    end else if (flush_i) begin
      valid_q <= '0;
      done_q  <= 1'b0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
      first_q <= {first_q[1:0], first_i};
      last_q  <= {last_q[1:0], last_i};
      if (valid_i && first_i) begin
        op_q   <= op_i;
        q15_q  <= q15_i;
        sat_q  <= sat_i;
        done_q <= 1'b0;
      end
      if (valid_q[2] && last_q[2]) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      level1_q <= level1_d;
    end
    if (valid_q[0]) begin
      level2_q <= level2_d;
    end
    if (valid_q[1]) begin
      level3_q <= level3_d;
    end
    if (valid_q[2]) begin
      total_q <= first_q[2] ? level3_q : combine(total_q, level3_q, op_q);
    end
  end

  // Saturation or wrap of the total
  always_comb begin
    wide_t   high;
    narrow_t low;
    high = total_q.wide;
    low = total_q.narrow;
    saturated_o = 1'b0;
    if (!q15_q) begin
      result_o = high[31:0];
      if (sat_q && high > wide_t'(64'sh7fff_ffff)) begin
        result_o = 32'h7fff_ffff;
        saturated_o = 1'b1;
      end else if (sat_q && high < -wide_t'(64'sh8000_0000)) begin
        result_o = 32'h8000_0000;
        saturated_o = 1'b1;
      end
    end else begin
      result_o = {high[15:0], low[15:0]};
      if (sat_q && high > wide_t'(32'sh7fff)) begin
        result_o[31:16] = 16'h7fff;
        saturated_o = 1'b1;
      end else if (sat_q && high < -wide_t'(32'sh8000)) begin
        result_o[31:16] = 16'h8000;
        saturated_o = 1'b1;
      end
      if (sat_q && low > narrow_t'(32'sh7fff)) begin
        result_o[15:0] = 16'h7fff;
        saturated_o = 1'b1;
      end else if (sat_q && low < -narrow_t'(32'sh8000)) begin
        result_o[15:0] = 16'h8000;
        saturated_o = 1'b1;
      end
    end
  end

  assign done_o = done_q;
  assign busy_o = |valid_q;

  `NVP_ASSERT_KNOWN(ValidKnown, valid_i)
  `NVP_ASSERT(FirstStartsClean, !(valid_i && first_i) || !busy_o)
  `NVP_ASSERT(NoGroupAfterLast, !(valid_i && !first_i) || !done_q)
  `NVP_ASSERT(OnlySumSaturates, !(done_q && saturated_o) || (op_q == NVP_PERM_RED_SUM))
  `NVP_COVER(Q15Saturated, done_q && q15_q && saturated_o)
  `NVP_COVER(Q31Saturated, done_q && !q15_q && saturated_o)

endmodule
