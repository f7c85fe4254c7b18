// Commit, horizon and trap control
`include "nvp_assert.svh"

module nvp_trap
  import nvp_pkg::*;
#(
    parameter int unsigned Groups = NVP_GROUPS
) (
    input logic clk_i,
    input logic rst_ni,

    // window
    input  nvp_dispatched_t                                 dispatched_i,
    input  nvp_resume_t                                     disp_resume_i,
    input  nvp_clear_t      [NVP_CPORTS-1:0]                clear_i,
    output nvp_horizon_t                                    horizon_o,
    output nvp_commit_t                                     commit_o,
    output nvp_squash_t                                     squash_o,
    input  logic            [NVP_WINDOW-1:0][NVP_GROUP_W:0] issue_next_i,
    input  logic            [   NVP_FUS-1:0]                req_started_i,
    input  nvp_tag_t        [   NVP_FUS-1:0]                req_tag_i,
    input  logic            [           1:0]                elem_read_i,
    input  nvp_tag_t        [           1:0]                elem_tag_i,
    input  logic            [           1:0][         31:0] elem_value_i,

    // fetch position
    input logic [   NVP_CMDQ_W-1:0] fifo_slot_i,
    input logic                     from_buffer_i,
    input logic [NVP_LOOPBUF_W-1:0] buffer_pos_i,

    // to fetch and issue
    output logic               freeze_o,
    output logic               hold_o,
    output logic               resume_o,
    output nvp_resume_t        resume_ctx_o,
    output logic               resume_scalar_valid_o,
    output logic        [31:0] resume_scalar_o,
    output logic               abort_o,
    output logic               drain_o,
    output logic               restart_o,
    output logic               cmd_hold_o,

    // host control
    input  logic        irq_req_i,
    input  logic        halt_req_i,
    input  logic        resume_req_i,
    input  logic        abort_req_i,
    input  logic        quiescent_i,
    output logic        trapped_o,
    output logic        halted_o,
    output logic        trap_event_o,
    output logic        halt_event_o,
    output logic [31:0] trap_cause_o,
    output logic [31:0] trap_pos_o,
    output logic [31:0] trap_scalar_o,
    output logic        busy_o
);

  nvp_tag_t head;
  nvp_tag_t tail;
  logic horizon_fault;
  logic [NVP_WINDOW-1:0] fault;
  logic [NVP_WINDOW-1:0][NVP_GROUP_W-1:0] fault_group;
  logic [NVP_WINDOW-1:0] vmvs_hold;
  logic window_busy;
  logic entry_busy;

  nvp_trap_commit #(
      .Groups(Groups)
  ) u_commit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dispatched_i   (dispatched_i),
      .disp_resume_i  (disp_resume_i),
      .clear_i        (clear_i),
      .squash_i       (squash_o),
      .fault_i        (fault),
      .fault_group_i  (fault_group),
      .vmvs_hold_i    (vmvs_hold),
      .horizon_o      (horizon_o),
      .horizon_fault_o(horizon_fault),
      .commit_o       (commit_o),
      .head_o         (head),
      .tail_o         (tail),
      .busy_o         (window_busy)
  );

  nvp_trap_ctrl u_ctrl (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .dispatched_i         (dispatched_i),
      .disp_resume_i        (disp_resume_i),
      .clear_i              (clear_i),
      .horizon_i            (horizon_o),
      .horizon_fault_i      (horizon_fault),
      .commit_i             (commit_o),
      .head_i               (head),
      .tail_i               (tail),
      .issue_next_i         (issue_next_i),
      .req_started_i        (req_started_i),
      .req_tag_i            (req_tag_i),
      .fault_o              (fault),
      .fault_group_o        (fault_group),
      .vmvs_hold_o          (vmvs_hold),
      .elem_read_i          (elem_read_i),
      .elem_tag_i           (elem_tag_i),
      .elem_value_i         (elem_value_i),
      .fifo_slot_i          (fifo_slot_i),
      .from_buffer_i        (from_buffer_i),
      .buffer_pos_i         (buffer_pos_i),
      .irq_req_i            (irq_req_i),
      .halt_req_i           (halt_req_i),
      .resume_req_i         (resume_req_i),
      .abort_req_i          (abort_req_i),
      .quiescent_i          (quiescent_i),
      .squash_o             (squash_o),
      .freeze_o             (freeze_o),
      .hold_o               (hold_o),
      .resume_o             (resume_o),
      .resume_ctx_o         (resume_ctx_o),
      .resume_scalar_valid_o(resume_scalar_valid_o),
      .resume_scalar_o      (resume_scalar_o),
      .abort_o              (abort_o),
      .drain_o              (drain_o),
      .restart_o            (restart_o),
      .cmd_hold_o           (cmd_hold_o),
      .trapped_o            (trapped_o),
      .halted_o             (halted_o),
      .trap_event_o         (trap_event_o),
      .halt_event_o         (halt_event_o),
      .trap_cause_o         (trap_cause_o),
      .trap_pos_o           (trap_pos_o),
      .trap_scalar_o        (trap_scalar_o),
      .busy_o               (entry_busy)
  );

  assign busy_o = window_busy || entry_busy;

  `NVP_ASSERT(TrappedOrHalted, !(trapped_o && halted_o))
  `NVP_ASSERT(WindowEmptyWhenStopped, trapped_o || halted_o |-> !window_busy)

endmodule
