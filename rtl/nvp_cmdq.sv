// Host side of the unit: command port, decode, command FIFO, scalar results
// and the APB registers. A command is decoded in the cycle it arrives and
// stays in the FIFO until nvp_loop releases it at commit.
`include "nvp_assert.svh"

module nvp_cmdq
  import nvp_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // command port
    input  logic        cmd_valid_i,
    output logic        cmd_ready_o,
    input  logic [63:0] cmd_instr_i,
    input  logic [31:0] cmd_scalar0_i,
    input  logic [31:0] cmd_scalar1_i,

    // scalar result port
    output logic        res_valid_o,
    input  logic        res_ready_i,
    output logic [31:0] res_data_o,

    // APB
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic [NVP_APB_ADDR_W-1:0] paddr_i,
    input  logic [              31:0] pwdata_i,
    input  logic [               3:0] pstrb_i,
    input  logic [               2:0] pprot_i,
    output logic [              31:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,

    output logic irq_o,

    // fetch side
    output logic                      fetch_valid_o,
    output nvp_uop_t                  fetch_uop_o,
    output logic     [NVP_CMDQ_W-1:0] fetch_slot_o,
    input  logic                      fetch_ready_i,
    input  logic                      release_i,
    input  logic                      squash_i,
    input  logic                      abort_i,
    input  logic                      cmd_hold_i,
    output logic     [NVP_CMDQ_W-1:0] commit_slot_o,

    // result slots
    output logic        result_slot_free_o,
    input  logic        result_alloc_i,
    input  logic        result_push_i,
    input  logic [31:0] result_data_i,

    // committed state for the register map
    input  nvp_mode_t                             mode_i,
    output logic                                  mode_wr_valid_o,
    output nvp_mode_t                             mode_wr_o,
    input  nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop_i,
    input  logic            [    NVP_LOOPBUF_W:0] fill_i,
    input  logic                                  filling_i,
    input  nvp_areg_t       [      NVP_AREGS-1:0] areg_i,
    input  logic            [                4:0] flags_set_i,

    // status
    input  logic        busy_i,
    input  logic        quiescent_i,
    input  logic        result_wait_i,
    input  logic        trapped_i,
    input  logic        halted_i,
    input  logic        trap_event_i,
    input  logic        halt_event_i,
    input  logic [31:0] trap_cause_i,
    input  logic [31:0] trap_pos_i,
    input  logic [31:0] trap_scalar_i,
    output logic        halt_req_o,
    output logic        resume_req_o,
    output logic        abort_req_o,

    // checker configuration
    output nvp_prot_t  [NVP_PROT_REGIONS-1:0] prot_o,
    output nvp_watch_t [ NVP_WATCHPOINTS-1:0] watch_o,

    // utilization counters
    input  logic [NVP_COUNTERS-1:0][NVP_COUNTER_W-1:0] count_i,
    input  logic                                       count_frozen_i,
    output logic                                       count_write_o,
    output logic                                       count_clear_o,
    output logic                                       count_freeze_o
);

  // Command port
  logic           cmd_accept;
  logic           queue_full;
  logic           queue_empty;
  nvp_uop_t       decoded;
  logic     [3:0] decode_error;
  logic     [3:0] error_set;

  // Ready after reset, the PREADY flop of the register file
  logic ready;

  assign cmd_ready_o = ready && !queue_full && !cmd_hold_i;
  assign cmd_accept  = cmd_valid_i && cmd_ready_o;
  assign error_set   = cmd_accept ? decode_error : '0;

  nvp_cmdq_decode u_decode (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .accept_i (cmd_accept),
      .abort_i  (abort_i),
      .instr_i  (cmd_instr_i),
      .scalar0_i(cmd_scalar0_i),
      .scalar1_i(cmd_scalar1_i),
      .uop_o    (decoded),
      .error_o  (decode_error)
  );

  nvp_cmdq_fifo u_fifo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (cmd_accept),
      .push_uop_i   (decoded),
      .full_o       (queue_full),
      .empty_o      (queue_empty),
      .fetch_valid_o(fetch_valid_o),
      .fetch_uop_o  (fetch_uop_o),
      .fetch_slot_o (fetch_slot_o),
      .fetch_ready_i(fetch_ready_i),
      .release_i    (release_i),
      .squash_i     (squash_i),
      .abort_i      (abort_i),
      .commit_slot_o(commit_slot_o)
  );

  // Scalar results
  nvp_cmdq_result u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slot_free_o(result_slot_free_o),
      .alloc_i    (result_alloc_i),
      .push_i     (result_push_i),
      .push_data_i(result_data_i),
      .squash_i   (squash_i),
      .abort_i    (abort_i),
      .res_valid_o(res_valid_o),
      .res_ready_i(res_ready_i),
      .res_data_o (res_data_o)
  );

  // Register file
  nvp_cmdq_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .ready_o        (ready),
      .irq_o          (irq_o),
      .queue_empty_i  (queue_empty),
      .error_set_i    (error_set),
      .mode_i         (mode_i),
      .mode_wr_valid_o(mode_wr_valid_o),
      .mode_wr_o      (mode_wr_o),
      .loop_i         (loop_i),
      .fill_i         (fill_i),
      .filling_i      (filling_i),
      .areg_i         (areg_i),
      .flags_set_i    (flags_set_i),
      .busy_i         (busy_i),
      .quiescent_i    (quiescent_i),
      .result_wait_i  (result_wait_i),
      .trapped_i      (trapped_i),
      .halted_i       (halted_i),
      .trap_event_i   (trap_event_i),
      .halt_event_i   (halt_event_i),
      .trap_cause_i   (trap_cause_i),
      .trap_pos_i     (trap_pos_i),
      .trap_scalar_i  (trap_scalar_i),
      .halt_req_o     (halt_req_o),
      .resume_req_o   (resume_req_o),
      .abort_req_o    (abort_req_o),
      .prot_o         (prot_o),
      .watch_o        (watch_o),
      .count_i        (count_i),
      .count_frozen_i (count_frozen_i),
      .count_write_o  (count_write_o),
      .count_clear_o  (count_clear_o),
      .count_freeze_o (count_freeze_o)
  );

  // PPROT carries no meaning for this completer
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // Assertions
  `NVP_ASSERT_KNOWN(CmdValidKnown, cmd_valid_i)
  `NVP_ASSERT_KNOWN(CmdReadyKnown, cmd_ready_o)
  `NVP_ASSERT_KNOWN(CmdPayloadKnown, cmd_valid_i ? {cmd_instr_i, cmd_scalar0_i, cmd_scalar1_i} : '0)
  `NVP_COVER(CmdBackpressure, cmd_valid_i && !cmd_ready_o)
endmodule
