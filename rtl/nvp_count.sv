// Utilization counters
//
// Every counter adds one for each cycle its event is seen: a cycle, a group
// taken by a unit at its operand handshake, or a cycle in which dispatch is
// held for one cause. Events pass one register before the adders, and a
// counter stops at all ones. CLEAR zeroes every counter and FREEZE stops them
// all in the same cycle, so a frozen set reads as one consistent snapshot.
`include "nvp_assert.svh"

module nvp_count
  import nvp_pkg::*;
#(
    parameter int unsigned Width = NVP_COUNTER_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the unit, format and function of each group's instruction are
    // counted, the rest of the group is not looked at.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [NVP_FUS-1:0] opnd_valid_i,
    input logic       [NVP_FUS-1:0] opnd_ready_i,
    input nvp_group_t [NVP_FUS-1:0] opnd_grp_i,

    // dispatch
    input logic     disp_valid_i,
    input logic     disp_ready_i,
    input nvp_uop_t disp_uop_i,
    input logic     result_wait_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // APB control, one-cycle pulse
    input  logic ctrl_write_i,
    input  logic ctrl_clear_i,
    input  logic ctrl_freeze_i,
    output logic frozen_o,

    output logic [NVP_COUNTERS-1:0][Width-1:0] count_o
);

  // Events
  logic [NVP_COUNTERS-1:0] event_now;
  logic [NVP_FUS-1:0] taken;
  logic disp_stall;
  logic disp_sync;

  assign taken = opnd_valid_i & opnd_ready_i;
  assign disp_stall = disp_valid_i && !disp_ready_i;
  assign disp_sync = disp_uop_i.unit == NVP_UNIT_CTRL && disp_uop_i.func == NVP_CTRL_SYNC &&
                     !disp_uop_i.rejected;

  always_comb begin
    event_now = '0;
    event_now[NVP_CNT_CYCLES] = 1'b1;
    event_now[NVP_CNT_MAC_Q31] = taken[NVP_FU_MAC] && !opnd_grp_i[NVP_FU_MAC].disp.uop.q15;
    event_now[NVP_CNT_MAC_Q15] = taken[NVP_FU_MAC] && opnd_grp_i[NVP_FU_MAC].disp.uop.q15;
    event_now[NVP_CNT_FMA] = taken[NVP_FU_FMA];
    event_now[NVP_CNT_ROT] = taken[NVP_FU_ROT];
    event_now[NVP_CNT_PERM] = taken[NVP_FU_PERM];
    event_now[NVP_CNT_LOAD] = taken[NVP_FU_LSU] &&
                              opnd_grp_i[NVP_FU_LSU].disp.uop.func == NVP_LSU_VLD;
    event_now[NVP_CNT_STORE] = taken[NVP_FU_LSU] &&
                               opnd_grp_i[NVP_FU_LSU].disp.uop.func == NVP_LSU_VST;
    event_now[NVP_CNT_STALL_ISSUE] = disp_stall && !disp_sync;
    event_now[NVP_CNT_STALL_SYNC] = disp_stall && disp_sync;
    event_now[NVP_CNT_STALL_RESULT] = result_wait_i;
  end

  // Control
  logic frozen_q;
  logic counting;

  assign counting = ctrl_write_i ? !ctrl_freeze_i : !frozen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q <= 1'b0;
    end else if (ctrl_write_i) begin
      frozen_q <= ctrl_freeze_i;
    end
  end

  assign frozen_o = frozen_q;

  // Counters
  logic [NVP_COUNTERS-1:0] event_q;
  logic [NVP_COUNTERS-1:0][Width-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      count_q <= '0;
    end else begin
      event_q <= counting ? event_now : '0;
      for (int n = 0; n < NVP_COUNTERS; n++) begin
        if (ctrl_write_i && ctrl_clear_i) begin
          count_q[n] <= '0;
        end else if (event_q[n] && count_q[n] != '1) begin
          count_q[n] <= count_q[n] + 1'b1;
        end
      end
    end
  end

  assign count_o = count_q;

  `NVP_ASSERT(CountStallOneCause, $onehot0(event_now[NVP_CNT_STALL_RESULT:NVP_CNT_STALL_ISSUE]))
  `NVP_ASSERT(CountLoadOrStore, !(event_now[NVP_CNT_LOAD] && event_now[NVP_CNT_STORE]))
  `NVP_ASSERT(CountFrozenStill, frozen_q && !ctrl_write_i |=> $stable(count_q))
  `NVP_ASSERT_KNOWN(CountEventsKnown, event_now)
  `NVP_COVER(CountSaturated, count_q[NVP_CNT_CYCLES] == '1)

endmodule
