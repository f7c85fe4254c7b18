// Scalar result FIFO and host result port
//
// A slot is allocated when a result-producing instruction dispatches, filled
// in program order when it commits, and freed when the host takes the value.
// Three pointers (allocate, push, read) walk the same ring of slots.
`include "nvp_assert.svh"

module nvp_cmdq_result
  import nvp_pkg::*;
#(
    parameter  int unsigned Slots = NVP_RESULT_SLOTS,
    localparam int unsigned PtrW  = $clog2(Slots)
) (
    input logic clk_i,
    // The assertions' disable iff reads rst_ni, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    output logic        slot_free_o,
    input  logic        alloc_i,
    input  logic        push_i,
    input  logic [31:0] push_data_i,
    input  logic        squash_i,
    input  logic        abort_i,

    output logic        res_valid_o,
    input  logic        res_ready_i,
    output logic [31:0] res_data_o
);

  logic [Slots-1:0][31:0] data_q;
  logic [PtrW:0] alloc_q;
  logic [PtrW:0] push_q;
  logic [PtrW:0] read_q;
  logic [PtrW:0] push_d;
  logic [PtrW:0] held;
  logic pop;

  assign held = alloc_q - read_q;
  assign slot_free_o = held != (PtrW + 1)'(Slots);

  assign res_valid_o = push_q != read_q;
  assign res_data_o = data_q[read_q[PtrW-1:0]];
  assign pop = res_valid_o && res_ready_i;

  assign push_d = push_q + (PtrW + 1)'(push_i);

  // A squash drops every slot that was allocated but not yet filled, since
  // the instructions that took them were squashed and will dispatch again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
      push_q  <= '0;
      read_q  <= '0;
    end else begin
      if (squash_i || abort_i) begin
        alloc_q <= push_d;
      end else if (alloc_i) begin
        alloc_q <= alloc_q + 1'b1;
      end
      push_q <= push_d;
      if (abort_i) begin
        read_q <= push_d;
      end else if (pop) begin
        read_q <= read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) data_q[push_q[PtrW-1:0]] <= push_data_i;
  end

  // Assertions
`ifndef SYNTHESIS
  logic [PtrW:0] pending;
  assign pending = alloc_q - push_q;
`endif

  `NVP_ASSERT(ResultNoOverflow, !(alloc_i && !squash_i && !slot_free_o))
  `NVP_ASSERT(ResultPushAllocated, !push_i || pending != '0)
  `NVP_ASSERT(ResultHeldInRange, held <= (PtrW + 1)'(Slots) && pending <= held)
  `NVP_ASSERT(ResultHeld, res_valid_o && !res_ready_i && !abort_i |=> res_valid_o && $stable
                          (res_data_o))
  `NVP_ASSERT_KNOWN(ResultValidKnown, res_valid_o)
  `NVP_ASSERT_KNOWN(ResultDataKnown, res_valid_o ? res_data_o : '0)
  `NVP_ASSERT_KNOWN(ResultControlKnown, {alloc_i, push_i, res_ready_i})
  `NVP_COVER(ResultAllTaken, !slot_free_o)
  `NVP_COVER(ResultBackpressure, res_valid_o && !res_ready_i && push_i)

endmodule
