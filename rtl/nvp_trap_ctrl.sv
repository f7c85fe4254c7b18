// Trap controller. A fault at the horizon, a host interrupt, a halt or an
// abort starts an entry: dispatch and the issue of uncleared instructions stop,
// the trap point is fixed by the interrupt rule, and once every older
// instruction has committed and no read request is half granted we squash
// from the trap point on in the next cycle and write the trap record. Resume
// waits for the quiescent unit and hands the saved element, taken flags and
// operand to fetch. After an abort dispatch waits for the quiescent unit as
// well, and nvp_issue then starts afresh as at a resume.
`include "nvp_assert.svh"

module nvp_trap_ctrl
  import nvp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // window
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tag of a dispatch and whether it is the resumed instruction matter here
    input nvp_dispatched_t                                 dispatched_i,
    input nvp_resume_t                                     disp_resume_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input nvp_clear_t      [NVP_CPORTS-1:0]                clear_i,
    input nvp_horizon_t                                    horizon_i,
    input logic                                            horizon_fault_i,
    input nvp_commit_t                                     commit_i,
    input nvp_tag_t                                        head_i,
    input nvp_tag_t                                        tail_i,
    input logic            [NVP_WINDOW-1:0][NVP_GROUP_W:0] issue_next_i,
    input logic            [   NVP_FUS-1:0]                req_started_i,
    input nvp_tag_t        [   NVP_FUS-1:0]                req_tag_i,

    // fault reports after this cycle's clears, for nvp_trap_commit
    output logic [NVP_WINDOW-1:0]                  fault_o,
    output logic [NVP_WINDOW-1:0][NVP_GROUP_W-1:0] fault_group_o,

    // VMVS slots whose clears nvp_trap_commit ignores
    output logic [NVP_WINDOW-1:0] vmvs_hold_o,

    // element operands read by first groups
    input logic     [1:0]       elem_read_i,
    input nvp_tag_t [1:0]       elem_tag_i,
    input logic     [1:0][31:0] elem_value_i,

    // fetch position of the oldest uncommitted instruction
    input logic [   NVP_CMDQ_W-1:0] fifo_slot_i,
    input logic                     from_buffer_i,
    input logic [NVP_LOOPBUF_W-1:0] buffer_pos_i,

    // host control
    input logic irq_req_i,
    input logic halt_req_i,
    input logic resume_req_i,
    input logic abort_req_i,
    input logic quiescent_i,

    // to the units
    output nvp_squash_t        squash_o,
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

    // status and record
    output logic        trapped_o,
    output logic        halted_o,
    output logic        trap_event_o,
    output logic        halt_event_o,
    output logic [31:0] trap_cause_o,
    output logic [31:0] trap_pos_o,
    output logic [31:0] trap_scalar_o,
    output logic        busy_o
);

  localparam int unsigned Slots = NVP_WINDOW;
  localparam int unsigned SlotW = NVP_SLOT_W;
  localparam int unsigned EntryLimit = 32;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [NVP_ELEM_W-1:0] elem_t;

  typedef enum logic [1:0] {
    StateRun,
    StateEntry,
    StateStopped,
    StateAbort
  } state_e;

  typedef struct packed {
    logic valid;
    logic [NVP_GROUP_W-1:0] group;
    logic [NVP_LANE_W-1:0] lane;
    nvp_cause_e cause;
    nvp_fault_e detail;
  } fault_t;

  state_e state_q;
  state_e state_d;
  logic irq_q;

  // Faults and element operands per window slot
  fault_t [Slots-1:0] fault_q;
  fault_t [Slots-1:0] fault_c;
  logic [Slots-1:0] elem_valid_q;
  logic [Slots-1:0][31:0] elem_value_q;
  logic [Slots-1:0] whole_q;

  // Every port compares with the stored report, and the last port wins
  always_comb begin
    fault_c = fault_q;
    for (int p = 0; p < NVP_CPORTS; p++) begin
      if (clear_i[p].valid && clear_i[p].fault) begin
        if (!fault_q[clear_i[p].tag[SlotW-1:0]].valid ||
            {clear_i[p].group, clear_i[p].lane} <
            {fault_q[clear_i[p].tag[SlotW-1:0]].group, fault_q[clear_i[p].tag[SlotW-1:0]].lane})
        begin
          fault_c[clear_i[p].tag[SlotW-1:0]] = '{
              valid: 1'b1,
              group: clear_i[p].group,
              lane: clear_i[p].lane,
              cause: clear_i[p].cause,
              detail: clear_i[p].detail
          };
        end
      end
    end
  end

  for (genvar j = 0; j < Slots; j++) begin : g_fault_out
    assign fault_o[j] = fault_c[j].valid;
    assign fault_group_o[j] = fault_c[j].group;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
      elem_valid_q <= '0;
      whole_q <= '0;
    end else begin
      fault_q <= fault_c;
      for (int k = 0; k < 2; k++) begin
        if (elem_read_i[k]) begin
          elem_valid_q[elem_tag_i[k][SlotW-1:0]] <= 1'b1;
        end
      end
      if (dispatched_i.valid) begin
        fault_q[dispatched_i.tag[SlotW-1:0]] <= '0;
        elem_valid_q[dispatched_i.tag[SlotW-1:0]] <= 1'b0;
        whole_q[dispatched_i.tag[SlotW-1:0]] <= dispatched_i.whole;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      if (elem_read_i[k]) begin
        elem_value_q[elem_tag_i[k][SlotW-1:0]] <= elem_value_i[k];
      end
    end
  end

  // Resumed instruction
  logic res_live_q;
  logic res_disp_q;
  nvp_tag_t res_tag_q;
  elem_t res_elem_q;

  // Record
  nvp_cause_e rec_cause_q;
  nvp_fault_e rec_detail_q;
  elem_t rec_elem_q;
  logic rec_watch_q;
  logic rec_fp_q;
  logic rec_scalar_valid_q;
  logic [31:0] rec_scalar_q;
  logic [NVP_LOOPBUF_W-1:0] rec_pos_q;
  logic [NVP_CMDQ_W-1:0] rec_slot_q;
  logic rec_from_buffer_q;

  // Entry
  nvp_cause_e request_cause_q;
  logic abort_q;
  logic found_q;
  nvp_tag_t point_tag_q;
  elem_t point_elem_q;
  nvp_cause_e point_cause_q;
  nvp_fault_e point_detail_q;
  logic point_same_q;
  logic point_in_window_q;
  logic resume_pending_q;
  logic [5:0] entry_cycles_q;

  // Horizon instruction
  slot_t horizon_slot;
  fault_t horizon_fault;
  logic [NVP_GROUPS-1:0] issued_groups;
  logic [NVP_GROUP_W:0] issued;
  logic fault_here;
  logic issued_cleared;
  logic horizon_started;
  logic any_started;
  logic same_horizon;
  logic same_next;
  elem_t interrupt_elem;

  assign horizon_slot = horizon_i.tag[SlotW-1:0];
  assign horizon_fault = fault_q[horizon_slot];
  assign issued = issue_next_i[horizon_slot];

  always_comb begin
    for (int g = 0; g < NVP_GROUPS; g++) begin
      issued_groups[g] = g < int'(issued);
    end
  end

  // nvp_trap_commit registers the check of the horizon's fault report
  assign fault_here = horizon_fault_i;
  assign issued_cleared = (issued_groups & ~horizon_i.cleared) == '0;

  always_comb begin
    horizon_started = 1'b0;
    for (int f = 0; f < NVP_FUS; f++) begin
      if (req_started_i[f] && req_tag_i[f] == horizon_i.tag) begin
        horizon_started = 1'b1;
      end
    end
  end

  assign any_started = req_started_i != '0;
  assign same_horizon = res_live_q && res_disp_q && (horizon_i.tag == res_tag_q);
  assign same_next = res_live_q && !res_disp_q;

  // A VMVS holds the horizon but cannot fault, so an interrupt stops it at
  // its start (or its resume element) and the resume runs it whole again.
  // We fix the point at it without waiting for its issued groups, because
  // nvp_perm reads the element only after all permute work queued ahead.
  always_comb begin
    interrupt_elem = elem_t'({issued[NVP_GROUP_W-1:0], {NVP_LANE_W{1'b0}}});
    if (whole_q[horizon_slot]) begin
      interrupt_elem = '0;
    end
    if (same_horizon && res_elem_q > interrupt_elem) begin
      interrupt_elem = res_elem_q;
    end
  end

  // Detection and the trap point
  logic request;
  logic searching;
  logic found;
  nvp_tag_t found_tag;
  elem_t found_elem;
  nvp_cause_e found_cause;
  nvp_fault_e found_detail;
  logic found_same;
  logic found_in_window;
  nvp_cause_e new_cause;

  assign request = irq_q || halt_req_i || abort_req_i;
  assign new_cause = abort_req_i ? NVP_CAUSE_ABORT : (irq_q ? NVP_CAUSE_INTERRUPT : NVP_CAUSE_HALT);
  assign searching = (state_q == StateEntry) && !found_q;

  always_comb begin
    found = 1'b0;
    found_tag = horizon_i.tag;
    found_elem = '0;
    found_cause = request_cause_q;
    found_detail = NVP_FAULT_NONE;
    found_same = same_horizon;
    found_in_window = 1'b1;
    if (fault_here && (searching || state_q == StateRun)) begin
      found = 1'b1;
      found_elem = elem_t'({horizon_fault.group, horizon_fault.lane});
      found_cause = horizon_fault.cause;
      found_detail = horizon_fault.detail;
    end else if (searching && horizon_i.valid) begin
      found = (issued_cleared || whole_q[horizon_slot]) && !horizon_started;
      found_elem = interrupt_elem;
    end else if (searching) begin
      found = 1'b1;
      found_tag = tail_i;
      found_elem = same_next ? res_elem_q : '0;
      found_same = same_next;
      found_in_window = 1'b0;
    end
  end

  // Squash once every older instruction has committed
  // The squash leaves from a flop a cycle after its condition holds, because
  // the started requests of nvp_vrf would otherwise reach nvp_lsu's operand
  // ready and come back into nvp_vrf in the same cycle. hold_o stops every
  // request without a grant meanwhile, so the condition still holds.
  logic squash_ready;
  logic squash_q;
  logic squash;
  logic [NVP_LANES-1:0] keep;

  assign squash_ready = (state_q == StateEntry) && found_q && (head_i == point_tag_q) &&
      !any_started && !squash_q;
  assign squash = squash_q;
  assign keep = ~({NVP_LANES{1'b1}} << point_elem_q[NVP_LANE_W-1:0]);

  // A point past the tail has nothing of its own to cut. After an abort the
  // tail tag may still belong to the kept lanes of the aborted instruction,
  // so we keep every group of that tag.
  always_comb begin
    squash_o.valid = squash;
    squash_o.tag   = point_tag_q;
    squash_o.group = point_elem_q[NVP_ELEM_W-1:NVP_LANE_W];
    squash_o.keep  = keep;
    if (!point_in_window_q) begin
      squash_o.group = '1;
      squash_o.keep  = '1;
    end
  end

  // Record of this entry. An abort written in the squash cycle still counts.
  nvp_cause_e entry_cause;
  logic same_elem;
  logic stop_halted;
  logic aborting;

  assign aborting = abort_q || (state_q == StateEntry && abort_req_i);
  assign entry_cause = aborting ? NVP_CAUSE_ABORT : point_cause_q;
  assign same_elem = point_same_q && (point_elem_q == rec_elem_q);
  assign stop_halted = entry_cause == NVP_CAUSE_HALT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_cause_q <= NVP_CAUSE_NONE;
      rec_detail_q <= NVP_FAULT_NONE;
      rec_elem_q <= '0;
      rec_watch_q <= 1'b0;
      rec_fp_q <= 1'b0;
      rec_scalar_valid_q <= 1'b0;
      rec_scalar_q <= '0;
      rec_pos_q <= '0;
      rec_slot_q <= '0;
      rec_from_buffer_q <= 1'b0;
    end else if (squash) begin
      rec_cause_q <= entry_cause;
      rec_detail_q <= (entry_cause == NVP_CAUSE_PROT) ? point_detail_q : NVP_FAULT_NONE;
      rec_elem_q <= point_elem_q;
      rec_watch_q <= (same_elem && rec_watch_q) || (entry_cause == NVP_CAUSE_WATCH);
      rec_fp_q <= (same_elem && rec_fp_q) || (entry_cause == NVP_CAUSE_FP);
      if (point_same_q && rec_scalar_valid_q) begin
        rec_scalar_valid_q <= 1'b1;
      end else if (point_in_window_q && elem_valid_q[point_tag_q[SlotW-1:0]]) begin
        rec_scalar_valid_q <= 1'b1;
        rec_scalar_q <= elem_value_q[point_tag_q[SlotW-1:0]];
      end else begin
        rec_scalar_valid_q <= 1'b0;
        rec_scalar_q <= '0;
      end
      rec_pos_q <= buffer_pos_i;
      rec_slot_q <= fifo_slot_i;
      rec_from_buffer_q <= from_buffer_i;
    end
  end

  // State
  logic halted_q;
  logic drain_q;
  logic restart;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StateRun: if (request || fault_here) state_d = StateEntry;
      StateEntry: if (squash) state_d = aborting ? StateAbort : StateStopped;
      StateStopped: begin
        if (abort_req_i) begin
          state_d = StateAbort;
        end else if (resume_pending_q && quiescent_i) begin
          state_d = StateRun;
        end
      end
      default: state_d = StateRun;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateRun;
      irq_q <= 1'b0;
      halted_q <= 1'b0;
      drain_q <= 1'b0;
      request_cause_q <= NVP_CAUSE_NONE;
      abort_q <= 1'b0;
      found_q <= 1'b0;
      point_tag_q <= '0;
      point_elem_q <= '0;
      point_cause_q <= NVP_CAUSE_NONE;
      point_detail_q <= NVP_FAULT_NONE;
      point_same_q <= 1'b0;
      point_in_window_q <= 1'b0;
      resume_pending_q <= 1'b0;
      entry_cycles_q <= '0;
      res_live_q <= 1'b0;
      res_disp_q <= 1'b0;
      res_tag_q <= '0;
      res_elem_q <= '0;
      squash_q <= 1'b0;
    end else begin
      state_q <= state_d;
      irq_q <= irq_req_i;
      squash_q <= squash_ready;

      // entry
      if (state_q == StateRun) begin
        request_cause_q <= new_cause;
        abort_q <= abort_req_i;
        found_q <= 1'b0;
        entry_cycles_q <= '0;
      end else if (state_q == StateEntry) begin
        entry_cycles_q <= entry_cycles_q + 1'b1;
        if (abort_req_i) abort_q <= 1'b1;
      end
      if (found) begin
        found_q <= 1'b1;
        point_tag_q <= found_tag;
        point_elem_q <= found_elem;
        point_cause_q <= found_cause;
        point_detail_q <= found_detail;
        point_same_q <= found_same;
        point_in_window_q <= found_in_window;
      end
      if (squash) halted_q <= stop_halted;

      // drain after an abort
      if (state_q == StateAbort) begin
        drain_q <= 1'b1;
      end else if (restart || resume_o) begin
        drain_q <= 1'b0;
      end

      // resume
      if (state_q == StateStopped && resume_req_i) begin
        resume_pending_q <= 1'b1;
      end
      if (state_q != StateStopped || state_d != StateStopped) begin
        resume_pending_q <= 1'b0;
      end

      // resumed instruction
      if (dispatched_i.valid && disp_resume_i.resumed && res_live_q && !res_disp_q) begin
        res_disp_q <= 1'b1;
        res_tag_q  <= dispatched_i.tag;
      end
      if (commit_i.valid && res_disp_q && commit_i.tag == res_tag_q) begin
        res_live_q <= 1'b0;
      end
      if (squash || state_q == StateAbort) begin
        res_live_q <= 1'b0;
      end
      if (resume_o) begin
        res_live_q <= 1'b1;
        res_disp_q <= 1'b0;
        res_elem_q <= rec_elem_q;
      end
    end
  end

  // Outputs
  assign freeze_o = (state_q != StateRun) || request || fault_here;
  assign hold_o = (state_q == StateEntry) && found_q;
  assign resume_o = (state_q == StateStopped) && (state_d == StateRun);
  assign abort_o = state_q == StateAbort;

  // Every VMVS still uncleared during an entry is the trap point or younger,
  // so we keep it uncleared until the squash. Once nvp_perm has read the
  // element it clears the remaining groups, issued or not, and the VMVS would
  // otherwise commit past a point fixed at it. The hold comes from flops to
  // keep it off the clear-to-horizon path of nvp_trap_commit.
  assign vmvs_hold_o = (state_q == StateEntry) ? whole_q : '0;

  // Older work and the kept lanes of the aborted instruction may still be
  // landing after an abort, and the ready bits of squashed groups are still
  // clear. Dispatch waits until the unit is quiescent, so that no new tag
  // meets those lanes, and then nvp_issue empties its queues and sets every
  // ready bit.
  assign restart = drain_q && quiescent_i && state_q == StateRun;
  assign drain_o = drain_q;
  assign restart_o = restart;
  assign cmd_hold_o = abort_req_i || (state_q == StateEntry && abort_q) || abort_o;

  always_comb begin
    resume_ctx_o.resumed = 1'b1;
    resume_ctx_o.elem = rec_elem_q;
    resume_ctx_o.suppress_fp = rec_fp_q;
    resume_ctx_o.suppress_watch = rec_watch_q;
  end
  assign resume_scalar_valid_o = rec_scalar_valid_q;
  assign resume_scalar_o = rec_scalar_q;

  assign trapped_o = (state_q == StateStopped) && !halted_q;
  assign halted_o = (state_q == StateStopped) && halted_q;
  assign trap_event_o = squash && !aborting && !stop_halted;
  assign halt_event_o = squash && !aborting && stop_halted;
  assign busy_o = (state_q == StateEntry) || (state_q == StateAbort);

  always_comb begin
    trap_cause_o = '0;
    trap_cause_o[2:0] = rec_cause_q;
    trap_cause_o[6:4] = rec_detail_q;
    trap_cause_o[8+:NVP_ELEM_W] = rec_elem_q;
    trap_cause_o[16] = rec_watch_q;
    trap_cause_o[17] = rec_fp_q;
    trap_cause_o[20] = rec_scalar_valid_q;
    trap_pos_o = '0;
    trap_pos_o[NVP_LOOPBUF_W-1:0] = rec_pos_q;
    trap_pos_o[8+:NVP_CMDQ_W] = rec_slot_q;
    trap_pos_o[16] = rec_from_buffer_q;
  end
  assign trap_scalar_o = rec_scalar_valid_q ? rec_scalar_q : '0;

  // Assertions
  // Detection is the cycle before the first entry cycle, and the status
  // changes in the cycle after the squash.
  `NVP_ASSERT(EntryBounded, state_q == StateEntry |-> entry_cycles_q < 6'(EntryLimit - 1))
  `NVP_ASSERT(SquashOncePerEntry, squash |=> !squash_o.valid)
  `NVP_ASSERT(NoDispatchWhileFrozen, freeze_o |-> !dispatched_i.valid)
  `NVP_ASSERT(NoDispatchWhileDraining, drain_o |-> !dispatched_i.valid)
  `NVP_ASSERT(RestartWhenEmpty, restart_o |-> head_i == tail_i)
  `NVP_ASSERT(PointNotOlderThanHead, squash |-> head_i == point_tag_q)
  `NVP_ASSERT(NothingStartedAtSquash, squash |-> !any_started)
  `NVP_ASSERT(ResumeWhenQuiet, resume_o |-> quiescent_i)
  `NVP_ASSERT_KNOWN(StateKnown, {state_q, squash_o.valid, freeze_o, resume_o, abort_o})
  `NVP_COVER(InterruptTaken, squash && point_cause_q == NVP_CAUSE_INTERRUPT && !abort_q)
  `NVP_COVER(FaultWinsOverRequest,
             squash && request_cause_q != NVP_CAUSE_NONE && point_cause_q == NVP_CAUSE_PROT)
  `NVP_COVER(TrapAtResumedElement, squash && same_elem)
  `NVP_COVER(ResumeWaits, state_q == StateStopped && resume_pending_q && !quiescent_i)
  `NVP_COVER(DrainWaits, drain_q && !quiescent_i)
  `NVP_COVER(EntryWhileDraining, drain_q && squash)
  `NVP_COVER(VmvsPointBeforeClear, found && whole_q[horizon_slot] && !issued_cleared)

`ifndef SYNTHESIS
  // The registered fault check against the horizon it belongs to
  logic [NVP_GROUPS-1:0] below_fault;
  logic fault_at_horizon;

  always_comb begin
    for (int g = 0; g < NVP_GROUPS; g++) begin
      below_fault[g] = g < int'(horizon_fault.group);
    end
  end

  assign fault_at_horizon = horizon_i.valid && horizon_fault.valid &&
      ((below_fault & ~horizon_i.cleared) == '0);

  `NVP_ASSERT(FaultHereMatches, fault_here == fault_at_horizon)

  // A fixed point in the window stays uncommitted until its squash
  logic point_commits;

  assign point_commits = commit_i.valid && commit_i.tag == point_tag_q;

  `NVP_ASSERT(PointNeverCommits,
              state_q == StateEntry && found_q && point_in_window_q |-> !point_commits)
`endif

endmodule
