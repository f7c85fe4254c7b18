// Every window tag has a cleared mask with one bit per group. The horizon is
// the oldest live entry whose mask is not full, and the oldest entry commits
// once its mask is full, one per cycle.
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
    input  nvp_dispatched_t                  dispatched_i,
    // The suppress flags of a resume belong to the units
    input  nvp_resume_t                      disp_resume_i,
    // Cause, detail and lane go to the trap record in nvp_trap_ctrl
    input  nvp_clear_t      [NVP_CPORTS-1:0] clear_i,
    // Only the tag of a squash matters, the trap point truncates the window
    input  nvp_squash_t                      squash_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output nvp_horizon_t                     horizon_o,
    output nvp_commit_t                      commit_o,
    output nvp_tag_t                         head_o,
    output nvp_tag_t                         tail_o,
    output logic                             busy_o
);

  localparam int unsigned Slots = NVP_WINDOW;
  localparam int unsigned SlotW = NVP_SLOT_W;
  localparam int unsigned GroupW = $clog2(Groups);

  typedef logic [SlotW-1:0] slot_t;

  nvp_tag_t head_q;
  nvp_tag_t tail_q;
  logic [Slots-1:0][Groups-1:0] cleared_q;
  logic [Slots-1:0][Groups-1:0] cleared_d;
  logic [SlotW:0] occupancy;
  slot_t head_slot;
  logic [Slots-1:0] live;
  logic [Slots-1:0] uncleared;
  logic [Slots-1:0] uncleared_rotated;
  logic horizon_found;
  slot_t horizon_age;
  slot_t horizon_slot;
  logic commit;
  logic [Groups-1:0] dispatch_mask;

  assign occupancy = (SlotW + 1)'(tail_q - head_q);
  assign head_slot = head_q[SlotW-1:0];
  assign busy_o = occupancy != '0;
  assign head_o = head_q;
  assign tail_o = tail_q;

  for (genvar j = 0; j < Slots; j++) begin : g_slot
    assign live[j] = {1'b0, slot_t'(slot_t'(j) - head_slot)} < occupancy;
    assign uncleared[j] = live[j] && !(&cleared_q[j]);
    assign uncleared_rotated[j] = uncleared[slot_t'(j)+head_slot];
  end

  // Horizon
  always_comb begin
    horizon_found = 1'b0;
    horizon_age   = '0;
    for (int k = Slots - 1; k >= 0; k--) begin
      if (uncleared_rotated[k]) begin
        horizon_found = 1'b1;
        horizon_age   = slot_t'(k);
      end
    end
  end

  assign horizon_slot = head_slot + horizon_age;
  assign horizon_o.valid = horizon_found;
  assign horizon_o.tag = head_q + nvp_tag_t'(horizon_age);
  assign horizon_o.cleared = NVP_GROUPS'(cleared_q[horizon_slot]) | ~NVP_GROUPS'({Groups{1'b1}});

  // Commit
  assign commit = live[head_slot] && (&cleared_q[head_slot]);
  assign commit_o.valid = commit;
  assign commit_o.tag = head_q;

  // Instructions that cannot trap enter fully cleared. The others start with
  // only the groups they do not have.
  // A resumed instruction starts at the group of its resume element, and the
  // groups below it count as cleared.
  logic [NVP_GROUP_W-1:0] start_group;

  assign start_group = disp_resume_i.resumed ? disp_resume_i.elem[NVP_ELEM_W-1:NVP_LANE_W] : '0;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      dispatch_mask[g] = !dispatched_i.may_trap || (NVP_GROUP_W + 1)'(g) >= dispatched_i.groups ||
          NVP_GROUP_W'(g) < start_group;
    end
  end

  // Clears of squashed groups that were already on their way are ignored
  logic [NVP_CPORTS-1:0] clear_live;

  for (genvar p = 0; p < NVP_CPORTS; p++) begin : g_clear_live
    nvp_tag_t clear_age;
    assign clear_age = clear_i[p].tag - head_q;
    assign clear_live[p] = clear_age < nvp_tag_t'(occupancy);
  end

  always_comb begin
    cleared_d = cleared_q;
    for (int p = 0; p < NVP_CPORTS; p++) begin
      if (clear_i[p].valid && !clear_i[p].fault && clear_live[p]) begin
        cleared_d[clear_i[p].tag[SlotW-1:0]][clear_i[p].group[GroupW-1:0]] = 1'b1;
      end
    end
    if (dispatched_i.valid) begin
      cleared_d[dispatched_i.tag[SlotW-1:0]] = dispatch_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      cleared_q <= '1;
    end else begin
      head_q <= head_q + nvp_tag_t'(commit);
      tail_q <= squash_i.valid ? squash_i.tag : tail_q + nvp_tag_t'(dispatched_i.valid);
      cleared_q <= cleared_d;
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

  for (genvar p = 0; p < NVP_CPORTS; p++) begin : g_clear_check
    `NVP_ASSERT(ClearOnce,
                clear_i[p].valid && clear_live[p] |->
        !cleared_q[clear_i[p].tag[SlotW-1:0]][clear_i[p].group[GroupW-1:0]])
  end
  `NVP_ASSERT(SquashInWindow, squash_i.valid |-> nvp_tag_t'(squash_i.tag - head_q) <= nvp_tag_t'(occupancy))
  `NVP_ASSERT(NoDispatchOnSquash, squash_i.valid |-> !dispatched_i.valid)

  `NVP_ASSERT(ClearPortsDiffer, clear_i[0].valid && clear_i[1].valid |-> !same_clear)

`endif

  `NVP_COVER(FaultHeld, clear_i[NVP_CP_LSU].valid && clear_i[NVP_CP_LSU].fault)
  `NVP_COVER(DispatchWithCommit, dispatched_i.valid && commit_o.valid)
  `NVP_COVER(HorizonPartial, horizon_o.valid && horizon_o.cleared != '0)

endmodule
