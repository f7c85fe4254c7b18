// Every window tag has a cleared mask with one bit per group. The horizon is
// the oldest live entry whose mask is not full, and the oldest entry commits
// once its mask is full, one per cycle. We compute the horizon, the commit and
// whether the horizon's fault report is ready from the window as it will be
// after this cycle, and register them, so that they leave the unit from flops.
`include "nvp_assert.svh"

module nvp_trap_commit
  import nvp_pkg::*;
#(
    parameter int unsigned Groups = NVP_GROUPS
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    // The interrupt point of a VMVS is nvp_trap_ctrl's
    input  nvp_dispatched_t                                   dispatched_i,
    // The suppress flags of a resume belong to the units
    input  nvp_resume_t                                       disp_resume_i,
    // Cause, detail and lane go to the trap record in nvp_trap_ctrl
    input  nvp_clear_t      [NVP_CPORTS-1:0]                  clear_i,
    // Only the tag of a squash matters, the trap point truncates the window
    input  nvp_squash_t                                       squash_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // fault reports of nvp_trap_ctrl after this cycle's clears
    input  logic            [NVP_WINDOW-1:0]                  fault_i,
    input  logic            [NVP_WINDOW-1:0][NVP_GROUP_W-1:0] fault_group_i,
    // VMVS slots whose clears do not count during an entry
    input  logic            [NVP_WINDOW-1:0]                  vmvs_hold_i,
    output nvp_horizon_t                                      horizon_o,
    output logic                                              horizon_fault_o,
    output nvp_commit_t                                       commit_o,
    output nvp_tag_t                                          head_o,
    output nvp_tag_t                                          tail_o,
    output logic                                              busy_o
);

  localparam int unsigned Slots = NVP_WINDOW;
  localparam int unsigned SlotW = NVP_SLOT_W;
  localparam int unsigned GroupW = $clog2(Groups);

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [SlotW:0] count_t;
  typedef logic [Groups-1:0] mask_t;

  nvp_tag_t head_q;
  nvp_tag_t tail_q;
  logic [Slots-1:0][Groups-1:0] cleared_q;
  logic commit_q;
  nvp_horizon_t horizon_q;
  logic horizon_fault_q;
  count_t occupancy;

  assign occupancy = count_t'(tail_q - head_q);
  assign busy_o = occupancy != '0;
  assign head_o = head_q;
  assign tail_o = tail_q;
  assign horizon_o = horizon_q;
  assign horizon_fault_o = horizon_fault_q;
  assign commit_o.valid = commit_q;
  assign commit_o.tag = head_q;

  // Clears of squashed groups that were already on their way are ignored
  logic [NVP_CPORTS-1:0] clear_live;
  logic [Slots-1:0][Groups-1:0] clear_set;
  logic [Slots-1:0][Groups-1:0] cleared_c;

  for (genvar p = 0; p < NVP_CPORTS; p++) begin : g_clear_live
    nvp_tag_t clear_age;
    assign clear_age = clear_i[p].tag - head_q;
    assign clear_live[p] = clear_age < nvp_tag_t'(occupancy);
  end

  always_comb begin
    clear_set = '0;
    for (int p = 0; p < NVP_CPORTS; p++) begin
      if (clear_i[p].valid && !clear_i[p].fault && clear_live[p]) begin
        clear_set[clear_i[p].tag[SlotW-1:0]][clear_i[p].group[GroupW-1:0]] = 1'b1;
      end
    end
  end

  // The hold enters each slot last, since it comes from flops
  for (genvar j = 0; j < Slots; j++) begin : g_cleared
    assign cleared_c[j] = cleared_q[j] | (clear_set[j] & {Groups{!vmvs_hold_i[j]}});
  end

  // Instructions that cannot trap enter fully cleared. The others start with
  // only the groups they do not have.
  // A resumed instruction starts at the group of its resume element, and the
  // groups below it count as cleared.
  logic [NVP_GROUP_W-1:0] start_group;
  mask_t dispatch_mask;
  slot_t dispatch_slot;
  logic [Slots-1:0][Groups-1:0] cleared_d;

  assign start_group   = disp_resume_i.resumed ? disp_resume_i.elem[NVP_ELEM_W-1:NVP_LANE_W] : '0;
  assign dispatch_slot = dispatched_i.tag[SlotW-1:0];

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      dispatch_mask[g] = !dispatched_i.may_trap || (NVP_GROUP_W + 1)'(g) >= dispatched_i.groups ||
          NVP_GROUP_W'(g) < start_group;
    end
  end

  always_comb begin
    cleared_d = cleared_c;
    if (dispatched_i.valid) begin
      cleared_d[dispatch_slot] = dispatch_mask;
    end
  end

  // Next window
  nvp_tag_t head_d;
  slot_t head_slot_d;
  count_t span;

  assign head_d = head_q + nvp_tag_t'(commit_q);
  assign head_slot_d = head_d[SlotW-1:0];
  assign span = count_t'((squash_i.valid ? squash_i.tag : tail_q) - head_d);

  // Oldest open slot of the next window, leaving out the dispatch slot, so
  // that the search does not wait for the dispatch
  logic [Slots-1:0] open;
  logic [Slots-1:0] open_rotated;
  logic first_found;
  slot_t first_age;
  slot_t first_slot;

  for (genvar j = 0; j < Slots; j++) begin : g_open
    assign open[j] = !(&cleared_c[j]) && (slot_t'(j) != dispatch_slot);
    assign open_rotated[j] = open[slot_t'(j)+head_slot_d];
  end

  always_comb begin
    first_found = 1'b0;
    first_age   = '0;
    for (int k = Slots - 1; k >= 0; k--) begin
      if (open_rotated[k]) begin
        first_found = 1'b1;
        first_age   = slot_t'(k);
      end
    end
  end

  assign first_slot = head_slot_d + first_age;

  // Parts that do not depend on the dispatch
  slot_t dispatch_age;
  logic dispatch_ahead;
  nvp_tag_t first_tag;
  nvp_tag_t dispatch_tag;
  mask_t first_cleared;
  mask_t kept_cleared;
  mask_t head_cleared;
  logic first_fault;
  logic kept_fault;

  function automatic logic fault_ready(logic fault, logic [NVP_GROUP_W-1:0] group, mask_t cleared);
    fault_ready = fault;
    for (int g = 0; g < Groups; g++) begin
      if (NVP_GROUP_W'(g) < group && !cleared[g]) fault_ready = 1'b0;
    end
  endfunction

  assign dispatch_age = dispatch_slot - head_slot_d;
  assign dispatch_ahead = !(first_found && first_age < dispatch_age);
  assign first_tag = head_d + nvp_tag_t'(first_age);
  assign dispatch_tag = head_d + nvp_tag_t'(dispatch_age);
  assign first_cleared = cleared_c[first_slot];
  assign kept_cleared = cleared_c[dispatch_slot];
  assign head_cleared = cleared_c[head_slot_d];
  assign first_fault = fault_ready(fault_i[first_slot], fault_group_i[first_slot], first_cleared);
  assign kept_fault = fault_ready(
      fault_i[dispatch_slot], fault_group_i[dispatch_slot], kept_cleared
  );

  // Horizon, its fault and the commit of the next cycle
  // The dispatch handshake settles late in the cycle, so we work them out
  // both without and with a dispatch and pick one at the end.
  nvp_horizon_t [1:0] horizon_next;
  logic [1:0] fault_next;
  logic [1:0] commit_next;

  for (genvar v = 0; v < 2; v++) begin : g_next
    localparam logic Dispatch = v == 1;
    count_t span_next;
    mask_t  dispatch_cleared;
    mask_t  head_next;
    mask_t  cleared;
    logic   dispatch_first;
    logic   found;

    assign span_next = (Dispatch && !squash_i.valid) ? span + 1'b1 : span;
    assign dispatch_cleared = Dispatch ? dispatch_mask : kept_cleared;
    assign head_next = (Dispatch && head_slot_d == dispatch_slot) ? dispatch_mask : head_cleared;
    assign dispatch_first = !(&dispatch_cleared) && dispatch_ahead;
    assign found = dispatch_first ? {1'b0, dispatch_age} < span_next :
        first_found && {1'b0, first_age} < span_next;

    always_comb begin
      if (!found) begin
        horizon_next[v].tag = head_d;
        cleared = head_next;
      end else if (dispatch_first) begin
        horizon_next[v].tag = dispatch_tag;
        cleared = dispatch_cleared;
      end else begin
        horizon_next[v].tag = first_tag;
        cleared = first_cleared;
      end
      horizon_next[v].valid   = found;
      horizon_next[v].cleared = NVP_GROUPS'(cleared) | ~NVP_GROUPS'({Groups{1'b1}});
    end

    // A dispatch starts its slot without a fault report
    assign fault_next[v]  = found && (dispatch_first ? !Dispatch && kept_fault : first_fault);
    assign commit_next[v] = span_next != '0 && &head_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      cleared_q <= '1;
      commit_q <= 1'b0;
      horizon_q <= '{valid: 1'b0, tag: '0, cleared: '1};
      horizon_fault_q <= 1'b0;
    end else begin
      head_q <= head_d;
      tail_q <= squash_i.valid ? squash_i.tag : tail_q + nvp_tag_t'(dispatched_i.valid);
      cleared_q <= cleared_d;
      commit_q <= commit_next[dispatched_i.valid];
      horizon_q <= horizon_next[dispatched_i.valid];
      horizon_fault_q <= fault_next[dispatched_i.valid];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  logic commit_older;
  logic same_clear;
  assign commit_older = nvp_older(commit_o.tag, horizon_o.tag);
  assign same_clear   = clear_i[0].tag == clear_i[1].tag && clear_i[0].group == clear_i[1].group;

  `NVP_ASSERT_KNOWN(HorizonValidKnown, horizon_o.valid)
  `NVP_ASSERT_KNOWN(CommitValidKnown, commit_o.valid)
  `NVP_ASSERT(DispatchInOrder, dispatched_i.valid |-> dispatched_i.tag == tail_q)
  `NVP_ASSERT(DispatchNoOverflow, dispatched_i.valid |-> occupancy < (SlotW + 1)'(Slots))
  `NVP_ASSERT(CommitBehindHorizon, commit_o.valid && horizon_o.valid |-> commit_older)
  `NVP_ASSERT(HorizonNotFull, horizon_o.valid |-> !(&horizon_o.cleared))
  `NVP_ASSERT(HorizonFaultValid, horizon_fault_o |-> horizon_o.valid)

  for (genvar p = 0; p < NVP_CPORTS; p++) begin : g_clear_check
    `NVP_ASSERT(ClearOnce,
                clear_i[p].valid && clear_live[p] |->
        !cleared_q[clear_i[p].tag[SlotW-1:0]][clear_i[p].group[GroupW-1:0]])
  end
  `NVP_ASSERT(SquashInWindow,
              squash_i.valid |-> nvp_tag_t'(squash_i.tag - head_q) <= nvp_tag_t'(occupancy))
  `NVP_ASSERT(NoDispatchOnSquash, squash_i.valid |-> !dispatched_i.valid)

  `NVP_ASSERT(ClearPortsDiffer, clear_i[0].valid && clear_i[1].valid |-> !same_clear)

`endif

  `NVP_COVER(FaultHeld, clear_i[NVP_CP_LSU].valid && clear_i[NVP_CP_LSU].fault)
  `NVP_COVER(DispatchWithCommit, dispatched_i.valid && commit_o.valid)
  `NVP_COVER(HorizonPartial, horizon_o.valid && horizon_o.cleared != '0)
  `NVP_COVER(HorizonAtDispatch,
             dispatched_i.valid && horizon_next[1].valid && g_next[1].dispatch_first)

endmodule
