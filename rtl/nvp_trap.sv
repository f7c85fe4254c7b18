// Commit, horizon and trap control
`include "nvp_assert.svh"

module nvp_trap
  import nvp_pkg::*;
#(
    parameter int unsigned Groups = NVP_GROUPS
) (
    input logic clk_i,
    input logic rst_ni,

    input  nvp_dispatched_t                  dispatched_i,
    input  nvp_clear_t      [NVP_CPORTS-1:0] clear_i,
    output nvp_horizon_t                     horizon_o,
    output nvp_commit_t                      commit_o,
    output nvp_squash_t                      squash_o,

    // host control
    input  logic        irq_req_i,
    input  logic        halt_req_i,
    input  logic        resume_req_i,
    input  logic        abort_req_i,
    output logic        trapped_o,
    output logic        halted_o,
    output logic        trap_event_o,
    output logic        halt_event_o,
    output logic [31:0] trap_cause_o,
    output logic [31:0] trap_pos_o,
    output logic [31:0] trap_scalar_o,
    output logic        busy_o
);
  // Trap taking, resume, interrupts and debug halt are not built in this
  // release. A faulting group stays at the horizon and the unit stops there.
  nvp_trap_commit #(
      .Groups(Groups)
  ) u_commit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dispatched_i(dispatched_i),
      .clear_i     (clear_i),
      .horizon_o   (horizon_o),
      .commit_o    (commit_o),
      .busy_o      (busy_o)
  );

  assign squash_o = '0;
  assign trapped_o = 1'b0;
  assign halted_o = 1'b0;
  assign trap_event_o = 1'b0;
  assign halt_event_o = 1'b0;
  assign trap_cause_o = '0;
  assign trap_pos_o = '0;
  assign trap_scalar_o = '0;

  // Host control requests are not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_host_control;
  assign unused_host_control = ^{irq_req_i, halt_req_i, resume_req_i, abort_req_i};
  /* verilator lint_on UNUSEDSIGNAL */

  `NVP_ASSERT(SquashHeldLow, !squash_o.valid)

endmodule
