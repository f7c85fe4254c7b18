// Fetch and loop sequencing of Nyssa-VPU. Instructions come from the command
// FIFO, or from the 64-entry loop buffer once a loop body has been filled, and
// wait in a one-entry dispatch stage. When one is dispatched we apply its
// address register and mode effects to the run-ahead copies and queue a record
// of them, which the commit port later copies into the committed state.
`include "nvp_assert.svh"

module nvp_loop
  import nvp_pkg::*;
(
    input logic clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a
    // synchronous use of an asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // command FIFO
    input  logic                      fetch_valid_i,
    input  nvp_uop_t                  fetch_uop_i,
    input  logic     [NVP_CMDQ_W-1:0] fetch_slot_i,
    output logic                      fetch_ready_o,
    output logic                      release_o,

    // result slots
    input  logic        result_slot_free_i,
    output logic        result_alloc_o,
    output logic        result_wait_o,
    output logic        result_push_o,
    output logic [31:0] result_data_o,

    // dispatch
    output logic          disp_valid_o,
    output nvp_dispatch_t disp_o,
    input  logic          disp_ready_i,

    // commit and traps
    input nvp_commit_t        commit_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Fetch restarts from the committed state whatever the trap point
    input nvp_squash_t        squash_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               freeze_i,
    input logic               resume_i,
    input nvp_resume_t        resume_ctx_i,
    input logic               resume_scalar_valid_i,
    input logic        [31:0] resume_scalar_i,
    input logic               abort_i,

    // mode write from APB
    input logic      mode_wr_valid_i,
    input nvp_mode_t mode_wr_i,

    // committed state
    output nvp_mode_t                             mode_o,
    output nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop_o,
    output logic            [    NVP_LOOPBUF_W:0] fill_o,
    output logic                                  filling_o,
    output nvp_areg_t       [      NVP_AREGS-1:0] areg_o,

    // where fetch restarts after a trap
    output logic                     trap_from_buffer_o,
    output logic [NVP_LOOPBUF_W-1:0] trap_pos_o,

    output logic busy_o
);

  localparam int unsigned UopW = $bits(nvp_uop_t);

  // Dispatch stage: the instruction and the loop state it leaves behind
  typedef struct packed {
    nvp_uop_t uop;
    nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop;
    logic [NVP_LOOPBUF_W-1:0] pos;
    logic [NVP_LOOPBUF_W:0] fill;
    logic filling;
    logic [NVP_LOOPBUF_W:0] skip;
    logic from_buffer;
  } stage_t;

  logic active;
  logic from_buffer;
  logic data_valid;
  logic skip;
  logic opens_body;
  logic [UopW-1:0] ram_rdata;
  logic ram_en;
  logic ram_we;
  logic [NVP_LOOPBUF_W-1:0] ram_addr;
  logic park;
  logic write_parked;
  logic read_parked;
  nvp_uop_t parked_uop_q;
  nvp_uop_t buffer_uop;

  nvp_uop_t head_uop;
  logic head_valid;
  logic loop_cmd;
  nvp_uop_t nop_uop;
  logic hold;
  logic advance;

  stage_t stage_d;
  stage_t stage_q;
  logic stage_valid_q;

  nvp_mode_t run_mode;
  nvp_areg_t run_areg;
  logic ar_we;
  nvp_areg_t ar_value;
  nvp_mode_t next_mode;
  logic push;
  logic [31:0] push_data;

  logic queue_full;
  logic queue_empty;
  logic buffer_busy;
  nvp_mode_t restore_mode;
  nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] restore_loop;
  logic [NVP_LOOPBUF_W-1:0] restore_pos;
  logic [NVP_LOOPBUF_W:0] restore_fill;
  logic restore_filling;
  logic [NVP_LOOPBUF_W:0] restore_skip;
  nvp_areg_t [NVP_AREGS-1:0] restore_areg;

  logic needs_slot;
  logic disp_fire;
  logic restore;
  logic [NVP_LOOPBUF_W-1:0] commit_pos;

  // A squash, a resume and an abort all restart fetch from the committed state
  assign restore = squash_i.valid || resume_i || abort_i;

  // Head of the fetch stream
  assign buffer_uop = read_parked ? parked_uop_q : nvp_uop_t'(ram_rdata);
  assign head_uop = from_buffer ? buffer_uop : fetch_uop_i;
  assign head_valid = from_buffer ? data_valid : fetch_valid_i;

  assign loop_cmd = !head_uop.rejected && (head_uop.unit == NVP_UNIT_CTRL) &&
                    (head_uop.func == NVP_CTRL_LOOP);

  // Skipped bodies and rejected commands go on as NOPs so that they commit
  // and release their FIFO entries, but they must not touch any state.
  always_comb begin
    nop_uop = '0;
    nop_uop.rejected = head_uop.rejected;
  end

  // Fetch handshake
  // A LOOP that opens a new outermost body would overwrite entries that a
  // squash may still replay, so it waits until every buffer fetch has committed.
  assign hold = !from_buffer && fetch_valid_i && opens_body &&
                (buffer_busy || (stage_valid_q && stage_q.from_buffer));
  assign advance = head_valid && (!stage_valid_q || disp_fire) && !restore && !freeze_i &&
                   !mode_wr_valid_i && !hold;
  assign fetch_ready_o = !from_buffer && (!stage_valid_q || disp_fire) && !restore &&
                         !freeze_i && !mode_wr_valid_i && !hold;

  nvp_loop_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .advance_i        (advance),
      .loop_cmd_i       (loop_cmd),
      .loop_body_i      (head_uop.imm),
      .loop_count_i     (head_uop.scalar0[NVP_COUNT_W-1:0]),
      .squash_i         (restore),
      .restore_loop_i   (restore_loop),
      .restore_pos_i    (restore_pos),
      .restore_fill_i   (restore_fill),
      .restore_filling_i(restore_filling),
      .restore_skip_i   (restore_skip),
      .active_o         (active),
      .from_buffer_o    (from_buffer),
      .data_valid_o     (data_valid),
      .skip_o           (skip),
      .opens_body_o     (opens_body),
      .loop_o           (stage_d.loop),
      .pos_o            (stage_d.pos),
      .fill_o           (stage_d.fill),
      .filling_o        (stage_d.filling),
      .skip_left_o      (stage_d.skip),
      .ram_en_o         (ram_en),
      .ram_we_o         (ram_we),
      .ram_addr_o       (ram_addr),
      .park_o           (park),
      .write_parked_o   (write_parked),
      .read_parked_o    (read_parked)
  );

  always_ff @(posedge clk_i) begin
    if (park) begin
      parked_uop_q <= fetch_uop_i;
    end
  end

  nvp_ram_1p #(
      .Words(NVP_LOOPBUF_DEPTH),
      .Width(UopW)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_en && ram_we),
      .re_i   (ram_en && !ram_we),
      .addr_i (ram_addr),
      .wdata_i(write_parked ? parked_uop_q : fetch_uop_i),
      .wmask_i({UopW{1'b1}}),
      .rdata_o(ram_rdata)
  );

  // Dispatch stage
  assign stage_d.uop = (skip || head_uop.rejected) ? nop_uop : head_uop;
  assign stage_d.from_buffer = from_buffer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (restore) begin
      stage_valid_q <= 1'b0;
    end else if (advance) begin
      stage_valid_q <= 1'b1;
    end else if (disp_fire) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      stage_q <= stage_d;
    end
  end

  // Run-ahead address registers and modes, stepped at dispatch
  nvp_loop_areg u_areg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dispatch_i     (disp_fire),
      .uop_i          (stage_q.uop),
      .squash_i       (restore),
      .restore_areg_i (restore_areg),
      .restore_mode_i (restore_mode),
      .mode_wr_valid_i(mode_wr_valid_i),
      .mode_wr_i      (mode_wr_i),
      .mode_o         (run_mode),
      .areg_o         (run_areg),
      .ar_we_o        (ar_we),
      .ar_value_o     (ar_value),
      .mode_next_o    (next_mode),
      .push_o         (push),
      .push_data_o    (push_data)
  );

  nvp_loop_commit u_commit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_i            (disp_fire),
      .push_loop_i       (stage_q.loop),
      .push_pos_i        (stage_q.pos),
      .push_fill_i       (stage_q.fill),
      .push_filling_i    (stage_q.filling),
      .push_skip_i       (stage_q.skip),
      .push_ar_we_i      (ar_we),
      .push_ar_idx_i     (stage_q.uop.ar),
      .push_ar_value_i   (ar_value),
      .push_mode_i       (next_mode),
      .push_from_fifo_i  (!stage_q.from_buffer),
      .push_from_buffer_i(stage_q.from_buffer),
      .push_result_i     (push),
      .push_result_data_i(push_data),
      .full_o            (queue_full),
      .empty_o           (queue_empty),
      .buffer_busy_o     (buffer_busy),
      .commit_i          (commit_i),
      .squash_i          (restore),
      .abort_i           (abort_i),
      .mode_wr_valid_i   (mode_wr_valid_i),
      .mode_wr_i         (mode_wr_i),
      .release_o         (release_o),
      .result_push_o     (result_push_o),
      .result_data_o     (result_data_o),
      .mode_o            (mode_o),
      .loop_o            (loop_o),
      .fill_o            (fill_o),
      .filling_o         (filling_o),
      .areg_o            (areg_o),
      .pos_o             (commit_pos),
      .restore_mode_o    (restore_mode),
      .restore_loop_o    (restore_loop),
      .restore_pos_o     (restore_pos),
      .restore_fill_o    (restore_fill),
      .restore_filling_o (restore_filling),
      .restore_skip_o    (restore_skip),
      .restore_areg_o    (restore_areg)
  );

  // Resume context, for the first instruction dispatched after a resume
  logic ctx_pending_q;
  logic past_vl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_pending_q <= 1'b0;
    end else if (resume_i) begin
      ctx_pending_q <= 1'b1;
    end else if (disp_fire || squash_i.valid || abort_i) begin
      ctx_pending_q <= 1'b0;
    end
  end

  // Resume element at or past VL
  // We register the compare to keep it off the dispatch path. It trails
  // run_mode by a cycle, which does no harm, because only the first dispatch
  // after a resume reads it, and until then run_mode changes only at the
  // restore or at a MODE write. Both leave the stage empty in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_vl_q <= 1'b0;
    end else begin
      past_vl_q <= resume_ctx_i.resumed && (NVP_VL_W'(resume_ctx_i.elem) >= run_mode.vl);
    end
  end

  // Dispatch payload
  // A saved element operand goes in as the scalar, so the resumed instruction
  // does not read the register again. Its post-modify is taken from the
  // stage, which still has the original source.
  always_comb begin
    disp_o.resume = ctx_pending_q ? resume_ctx_i : '0;
    disp_o.uop = stage_q.uop;
    if (ctx_pending_q && resume_scalar_valid_i && stage_q.uop.rd_elem) begin
      disp_o.uop.src = NVP_SRC_SCAL;
      disp_o.uop.rd_elem = 1'b0;
      disp_o.uop.scalar0 = resume_scalar_i;
    end
    disp_o.mode   = run_mode;
    disp_o.addr   = run_areg.addr;
    disp_o.base   = run_areg.base;
    disp_o.length = run_areg.length;
    disp_o.groups = '0;
    if (stage_q.uop.vector) begin
      disp_o.groups = (NVP_GROUP_W + 1)'((run_mode.vl + NVP_VL_W'(NVP_LANES - 1)) >> NVP_LANE_W);
    end
    // With MODE.VL at or below the resume element, the element's group may
    // still be below ceil(VL/8) and would issue with no lane. We end the
    // groups at floor(VL/8) instead, which is never above the element's
    // group, so issue, clearance and the units see no group at all.
    if (stage_q.uop.vector && ctx_pending_q && past_vl_q) begin
      disp_o.groups = (NVP_GROUP_W + 1)'(run_mode.vl >> NVP_LANE_W);
    end
    disp_o.last_mask = '1;
    if (run_mode.vl[NVP_LANE_W-1:0] != '0) begin
      disp_o.last_mask = ~({NVP_LANES{1'b1}} << run_mode.vl[NVP_LANE_W-1:0]);
    end
  end

  // Dispatch and result slot
  assign needs_slot = stage_q.uop.result;
  assign disp_valid_o = stage_valid_q && !restore && !freeze_i && !mode_wr_valid_i && !queue_full &&
                        !(needs_slot && !result_slot_free_i);
  assign disp_fire = disp_valid_o && disp_ready_i;
  assign result_alloc_o = disp_fire && needs_slot;
  assign result_wait_o = stage_valid_q && needs_slot && !result_slot_free_i;

  assign busy_o = stage_valid_q || !queue_empty || active;

  // Position of the oldest uncommitted instruction
  assign trap_from_buffer_o = loop_o[0].active && !(filling_o && ({1'b0, commit_pos} == fill_o));
  assign trap_pos_o = loop_o[0].active ? commit_pos : '0;

  // Assertions
  `NVP_ASSERT_KNOWN(HandshakeKnown, {fetch_valid_i, disp_ready_i, restore, freeze_i,
                                     commit_i.valid, mode_wr_valid_i})
  `NVP_ASSERT_KNOWN(OutputsKnown, {fetch_ready_o, disp_valid_o, release_o, result_alloc_o,
                                   result_push_o, busy_o})
  `NVP_ASSERT(DispatchKnown, !disp_valid_o || !$isunknown(disp_o))
  `NVP_ASSERT(AllocOnlyWhenFree, !result_alloc_o || result_slot_free_i)
  `NVP_ASSERT(FetchOnlyFromFifo, !(fetch_valid_i && fetch_ready_o) || !from_buffer)
  `NVP_ASSERT(SlotKnown, !(fetch_valid_i && fetch_ready_o) || !$isunknown(fetch_slot_i))
  `NVP_COVER(CoverHold, hold)
  `NVP_COVER(CoverReplayBackToBack, disp_fire && advance && from_buffer)
  `NVP_COVER(CoverResultWait, result_wait_o)
  `NVP_COVER(CoverQueueFull, stage_valid_q && queue_full)

`ifndef SYNTHESIS
  // A stalled dispatch must hold its payload
  logic stalled_q;
  nvp_dispatch_t stalled_disp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= disp_valid_o && !disp_ready_i && !restore && !freeze_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stalled_disp_q <= disp_o;
  end

  `NVP_ASSERT(DispatchHeld, !stalled_q || (stage_valid_q && (disp_o == stalled_disp_q)))

  // A vector dispatch has a group to issue exactly when it has an element
  // below VL, and the registered compare agrees with run_mode when it counts
  logic [NVP_ELEM_W-1:0] first_elem;
  logic [NVP_GROUP_W:0] first_group;
  logic has_work;
  logic has_lane;
  logic past_vl;

  assign first_elem = disp_o.resume.resumed ? disp_o.resume.elem : '0;
  assign first_group = (NVP_GROUP_W + 1)'(first_elem >> NVP_LANE_W);
  assign has_work = disp_o.groups > first_group;
  assign has_lane = NVP_VL_W'(first_elem) < disp_o.mode.vl;
  assign past_vl = resume_ctx_i.resumed && (NVP_VL_W'(resume_ctx_i.elem) >= run_mode.vl);

  `NVP_ASSERT(WorkHasLane, !(disp_valid_o && stage_q.uop.vector) || (has_work == has_lane))
  `NVP_ASSERT(PastVlCurrent, !(disp_valid_o && ctx_pending_q) || (past_vl_q == past_vl))
`endif

endmodule
