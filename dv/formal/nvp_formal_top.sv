// Formal harness: nvp_issue, nvp_vrf and nvp_trap at two lanes and four
// registers, driven by free inputs that are shaped into legal traffic. A ghost
// record per window slot follows every instruction from dispatch until its
// groups have cleared and landed, and the properties compare the design's
// reads, writes and squashes with it.

module nvp_formal_top
  import nvp_pkg::*;
#(
    parameter int unsigned Lanes  = 2,
    parameter int unsigned Regs   = 4,
    parameter int unsigned Groups = 2,
    parameter int unsigned Depth  = 2,
    parameter bit          Abort  = 1'b1,
    // 0 ties interrupts, HALT, ABORT and unit faults low
    parameter bit          Traps  = 1'b1
) (
    input logic clk_i,

    // dispatch choices
    input logic                                    disp_valid_i,
    input logic [           2:0]                   unit_i,
    input logic [           4:0]                   func_i,
    input logic [           3:0][$clog2(Regs)-1:0] regs_i,
    input logic [           5:0]                   uses_i,
    input logic [ NVP_GROUP_W:0]                   groups_i,
    input logic [NVP_LANE_W-1:0]                   last_lanes_i,
    input logic [           7:0]                   elem_i,
    input logic [           1:0]                   trap_mode_i,

    // unit choices
    input logic [NVP_FUS-1:0]                 take_i,
    input logic [NVP_FUS-1:0]                 clear_go_i,
    input logic [NVP_FUS-1:0]                 fault_i,
    input logic [NVP_FUS-1:0][NVP_LANE_W-1:0] fault_lane_i,
    input logic [NVP_FUS-1:0][           1:0] write_go_i,
    input logic [NVP_FUS-1:0]                 effect_go_i,
    input logic                               lsu_space_i,

    // host
    input logic irq_req_i,
    input logic halt_req_i,
    input logic resume_req_i,
    input logic abort_req_i
);

  localparam int unsigned Slots = NVP_WINDOW;
  localparam int unsigned SlotW = NVP_SLOT_W;
  localparam int unsigned RegW = $clog2(Regs);
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned BankW = $clog2(NVP_BANKS);
  localparam int unsigned WordW = RegW + NVP_GROUP_W - BankW;

  typedef logic [RegW-1:0] reg_t;

  // Reset in the first cycle
  logic reset_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    reset_q <= 1'b1;
  end

  assign rst_n = reset_q;

  // Design
  logic disp_valid;
  nvp_dispatch_t disp;
  logic disp_ready;
  nvp_dispatched_t dispatched;
  nvp_rdreq_t [NVP_FUS-1:0] rdreq;
  logic [NVP_FUS-1:0] rd_issued;
  logic [NVP_FUS-1:0] rd_started;
  nvp_wrdone_t [NVP_BANKS-1:0] wrdone;
  nvp_done_t [NVP_DPORTS-1:0] done;
  nvp_commit_t commit;
  logic lsu_quiet;
  logic freeze;
  logic hold;
  nvp_squash_t squash;
  logic resume;
  nvp_resume_t resume_ctx;
  logic drain;
  logic restart;
  logic [NVP_WINDOW-1:0][NVP_GROUP_W:0] issue_next;
  logic issue_busy;
  nvp_clear_t [NVP_CPORTS-1:0] clear;
  nvp_horizon_t horizon;
  nvp_tag_t [NVP_FUS-1:0] req_tag;
  logic [1:0] elem_read;
  nvp_tag_t [1:0] elem_tag;
  logic [1:0][31:0] elem_value;
  logic quiescent;
  logic vrf_busy;

  logic [NVP_FUS-1:0] opnd_valid;
  nvp_group_t [NVP_FUS-1:0] opnd_grp;
  logic [NVP_FUS-1:0] opnd_ready;
  nvp_wrreq_t [NVP_WPORTS-1:0] wrreq;
  logic [NVP_WPORTS-1:0] wr_gnt;

  // Legal instructions
  // Every vector instruction has one to Groups groups, only the rotator and
  // the permute unit write VD+1, only MAC, FMA and the rotator read VS3, and
  // only MAC and FMA read an element operand.
  logic resume_next_q;
  nvp_unit_e unit;
  logic vector;
  logic vmvs;
  logic store;

  assign unit   = unit_i > 3'(NVP_UNIT_LSU) ? NVP_UNIT_CTRL : nvp_unit_e'(unit_i);
  assign vector = unit != NVP_UNIT_CTRL;
  assign vmvs   = unit == NVP_UNIT_PERM && func_i == 5'(NVP_PERM_VMVS);
  assign store  = unit == NVP_UNIT_LSU && func_i[0];

  always_comb begin
    disp = '0;
    disp.uop.unit = unit;
    unique case (unit)
      NVP_UNIT_CTRL: disp.uop.func = func_i;
      NVP_UNIT_PERM: disp.uop.func = vmvs ? 5'(NVP_PERM_VMVS) : 5'(NVP_PERM_VMV);
      NVP_UNIT_LSU:  disp.uop.func = store ? 5'(NVP_LSU_VST) : 5'(NVP_LSU_VLD);
      default:       disp.uop.func = '0;
    endcase
    disp.uop.vd = NVP_VREG_W'(regs_i[0]);
    disp.uop.vs1 = NVP_VREG_W'(regs_i[1]);
    disp.uop.vs2 = NVP_VREG_W'(regs_i[2]);
    disp.uop.vs3 = NVP_VREG_W'(regs_i[3]);
    disp.uop.vector = vector;
    disp.uop.rd_vs1 = vector && uses_i[0];
    disp.uop.rd_elem = vector && uses_i[3] && (unit == NVP_UNIT_MAC || unit == NVP_UNIT_FMA);
    disp.uop.rd_vs2 = vector && uses_i[1] && !disp.uop.rd_elem;
    disp.uop.rd_vs3 = vector && uses_i[2] &&
        (unit == NVP_UNIT_MAC || unit == NVP_UNIT_FMA || unit == NVP_UNIT_ROT);
    disp.uop.src = disp.uop.rd_elem ? NVP_SRC_ELEM : NVP_SRC_VEC;
    disp.uop.wr_vd = vector && !vmvs && !store && (uses_i[4] || unit == NVP_UNIT_LSU);
    disp.uop.wr_vd1 = disp.uop.wr_vd && uses_i[5] &&
        (unit == NVP_UNIT_ROT || unit == NVP_UNIT_PERM);
    disp.uop.result = vmvs;
    disp.mode = NVP_MODE_RESET;
    disp.mode.trap_ovf = trap_mode_i[0];
    disp.mode.trap_inv = trap_mode_i[1];
    // element operand: register offset, group and lane, with eight lanes to a
    // group as in every element number of the specification
    disp.addr[LaneW-1:0] = elem_i[LaneW-1:0];
    disp.addr[NVP_LANE_W+:GroupW] = elem_i[NVP_LANE_W+:GroupW];
    disp.addr[NVP_ELEM_W+1:NVP_ELEM_W] = elem_i[7:6];
    if (vector) begin
      disp.groups = groups_i == '0 || groups_i > (NVP_GROUP_W + 1)'(Groups) ?
          (NVP_GROUP_W + 1)'(Groups) : groups_i;
    end
    disp.last_mask = '1;
    if (last_lanes_i[LaneW-1:0] != '0) begin
      disp.last_mask = NVP_LANES'(~({Lanes{1'b1}} << last_lanes_i[LaneW-1:0]));
    end
    if (resume_next_q) begin
      disp.resume = resume_ctx;
    end
    // The resumed instruction has the lane it resumes at, as the one that
    // trapped had. Without this its last group could have no lane at all.
    if (resume_next_q && int'(resume_ctx.elem[NVP_ELEM_W-1:NVP_LANE_W]) + 1 == int'(disp.groups) &&
        (disp.last_mask[Lanes-1:0] >> resume_ctx.elem[NVP_LANE_W-1:0]) == '0) begin
      disp.last_mask = '1;
    end
  end

  assign disp_valid = disp_valid_i;

  // The first dispatch after a resume is the resumed instruction
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      resume_next_q <= 1'b0;
    end else if (resume) begin
      resume_next_q <= 1'b1;
    end else if (disp_valid && disp_ready) begin
      resume_next_q <= 1'b0;
    end
  end

  nvp_issue #(
      .Lanes (Lanes),
      .Regs  (Regs),
      .Groups(Groups)
  ) u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .disp_valid_i(disp_valid),
      .disp_i      (disp),
      .disp_ready_o(disp_ready),
      .dispatched_o(dispatched),
      .rdreq_o     (rdreq),
      .rd_issued_i (rd_issued),
      .wrdone_i    (wrdone),
      .done_i      (done),
      .commit_i    (commit),
      .lsu_quiet_i (lsu_quiet),
      .freeze_i    (freeze || drain),
      .hold_i      (hold),
      .squash_i    (squash),
      .resume_i    (resume || restart),
      .rd_started_i(rd_started),
      .lsu_space_i (lsu_space_i),
      .next_o      (issue_next),
      .busy_o      (issue_busy)
  );

  nvp_vrf #(
      .Lanes(Lanes),
      .Regs (Regs)
  ) u_vrf (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .rdreq_i     (rdreq),
      .rd_issued_o (rd_issued),
      .rd_started_o(rd_started),
      .squash_i    (squash),
      .opnd_valid_o(opnd_valid),
      .opnd_grp_o  (opnd_grp),
      .opnd_data_o (),
      .opnd_elem_o (),
      .opnd_ready_i(opnd_ready),
      .opnd_held_o (),
      .wrreq_i     (wrreq),
      .wr_data_i   ('0),
      .wr_gnt_o    (wr_gnt),
      .wrdone_o    (wrdone),
      .wr_busy_o   (vrf_busy)
  );

  for (genvar k = 0; k < 2; k++) begin : g_elem_read
    localparam int unsigned Unit = (k == 0) ? NVP_FU_MAC : NVP_FU_FMA;
    assign elem_read[k] = opnd_valid[Unit] && opnd_ready[Unit] && opnd_grp[Unit].first &&
        opnd_grp[Unit].disp.uop.rd_elem;
    assign elem_tag[k] = opnd_grp[Unit].tag;
    assign elem_value[k] = '0;
  end

  for (genvar f = 0; f < NVP_FUS; f++) begin : g_req_tag
    assign req_tag[f] = rdreq[f].grp.tag;
  end

  nvp_trap #(
      .Groups(Groups)
  ) u_trap (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .dispatched_i         (dispatched),
      .disp_resume_i        (disp.resume),
      .clear_i              (clear),
      .horizon_o            (horizon),
      .commit_o             (commit),
      .squash_o             (squash),
      .issue_next_i         (issue_next),
      .req_started_i        (rd_started),
      .req_tag_i            (req_tag),
      .elem_read_i          (elem_read),
      .elem_tag_i           (elem_tag),
      .elem_value_i         (elem_value),
      .fifo_slot_i          ('0),
      .from_buffer_i        (1'b0),
      .buffer_pos_i         ('0),
      .freeze_o             (freeze),
      .hold_o               (hold),
      .resume_o             (resume),
      .resume_ctx_o         (resume_ctx),
      .resume_scalar_valid_o(),
      .resume_scalar_o      (),
      .abort_o              (),
      .drain_o              (drain),
      .restart_o            (restart),
      .cmd_hold_o           (),
      .irq_req_i            (Traps && irq_req_i),
      .halt_req_i           (Traps && halt_req_i),
      .resume_req_i         (resume_req_i),
      .abort_req_i          (Traps && Abort && abort_req_i),
      .quiescent_i          (quiescent),
      .trapped_o            (),
      .halted_o             (),
      .trap_event_o         (),
      .halt_event_o         (),
      .trap_cause_o         (),
      .trap_pos_o           (),
      .trap_scalar_o        (),
      .busy_o               ()
  );

  // Units
  logic [NVP_FUS-1:0] unit_empty;
  logic [NVP_FUS-1:0] effect;
  nvp_tag_t [NVP_FUS-1:0] effect_tag;
  logic [NVP_FUS-1:0][NVP_GROUP_W-1:0] effect_group;
  nvp_clear_t [NVP_FUS-1:0] unit_clear;
  nvp_wrreq_t [NVP_FUS-1:0][1:0] unit_wrreq;
  logic [NVP_FUS-1:0][1:0] unit_gnt;
  nvp_done_t [NVP_FUS-1:0][1:0] unit_done;

  for (genvar f = 0; f < NVP_FUS; f++) begin : g_unit
    nvp_formal_unit #(
        .Lanes    (Lanes),
        .Regs     (Regs),
        .Depth    (Depth),
        .PortPair (f == NVP_FU_ROT),
        .LoadStore(f == NVP_FU_LSU)
    ) u_unit (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .take_i        (take_i[f]),
        .clear_go_i    (clear_go_i[f]),
        .fault_i       (Traps && fault_i[f]),
        .fault_lane_i  (fault_lane_i[f]),
        .write_go_i    (write_go_i[f]),
        .effect_go_i   (effect_go_i[f]),
        .opnd_valid_i  (opnd_valid[f]),
        .opnd_grp_i    (opnd_grp[f]),
        .opnd_ready_o  (opnd_ready[f]),
        .clear_o       (unit_clear[f]),
        .horizon_i     (horizon),
        .squash_i      (squash),
        .wrreq_o       (unit_wrreq[f]),
        .wr_gnt_i      (unit_gnt[f]),
        .done_o        (unit_done[f]),
        .effect_o      (effect[f]),
        .effect_tag_o  (effect_tag[f]),
        .effect_group_o(effect_group[f]),
        .empty_o       (unit_empty[f])
    );
  end

  // Port map of nvp_top
  assign wrreq[NVP_WP_MAC] = unit_wrreq[NVP_FU_MAC][0];
  assign wrreq[NVP_WP_FMA] = unit_wrreq[NVP_FU_FMA][0];
  assign wrreq[NVP_WP_ROT0] = unit_wrreq[NVP_FU_ROT][0];
  assign wrreq[NVP_WP_ROT1] = unit_wrreq[NVP_FU_ROT][1];
  assign wrreq[NVP_WP_PERM] = unit_wrreq[NVP_FU_PERM][0];
  assign wrreq[NVP_WP_LSU] = unit_wrreq[NVP_FU_LSU][0];

  assign unit_gnt[NVP_FU_MAC] = {1'b0, wr_gnt[NVP_WP_MAC]};
  assign unit_gnt[NVP_FU_FMA] = {1'b0, wr_gnt[NVP_WP_FMA]};
  assign unit_gnt[NVP_FU_ROT] = {wr_gnt[NVP_WP_ROT1], wr_gnt[NVP_WP_ROT0]};
  assign unit_gnt[NVP_FU_PERM] = {1'b0, wr_gnt[NVP_WP_PERM]};
  assign unit_gnt[NVP_FU_LSU] = {1'b0, wr_gnt[NVP_WP_LSU]};

  assign done[NVP_DP_MAC] = unit_done[NVP_FU_MAC][0];
  assign done[NVP_DP_FMA] = unit_done[NVP_FU_FMA][0];
  assign done[NVP_DP_ROT] = unit_done[NVP_FU_ROT][0];
  assign done[NVP_DP_PERM] = unit_done[NVP_FU_PERM][0];
  assign done[NVP_DP_LOAD] = unit_done[NVP_FU_LSU][0];
  assign done[NVP_DP_STORE] = unit_done[NVP_FU_LSU][1];

  assign clear[NVP_CP_LSU] = unit_clear[NVP_FU_LSU];
  assign clear[NVP_CP_FMA] = unit_clear[NVP_FU_FMA];
  assign clear[NVP_CP_PERM] = unit_clear[NVP_FU_PERM];

  assign lsu_quiet = unit_empty[NVP_FU_LSU];
  assign quiescent = &unit_empty && !issue_busy && !vrf_busy;

  // Ghost records
  // A record lives from dispatch until every group it still has has cleared
  // and landed. A squash cuts the records of younger instructions and leaves
  // the trapping one with the groups it keeps, which count as cleared. A VMVS
  // that is still uncleared in an entry stays so for nvp_trap until the
  // squash, so held_q keeps the clears it receives from the first entry cycle
  // on, and the horizon and the commit see cleared_q without them.
  typedef logic [Groups-1:0] groups_t;

  nvp_tag_t ghost_tail_q;
  logic [Slots-1:0] live_q;
  logic [Slots-1:0][1:0] phase_q;
  groups_t [Slots-1:0] has_q;
  groups_t [Slots-1:0] cleared_q;
  groups_t [Slots-1:0] held_q;
  groups_t [Slots-1:0] counted;
  logic [Slots-1:0] whole_q;
  logic trap_entry;
  groups_t [Slots-1:0] landed_q;
  groups_t [Slots-1:0] issued_q;
  groups_t [Slots-1:0][1:0] written_q;
  reg_t [Slots-1:0] vd_q;
  logic [Slots-1:0][1:0] dest_q;
  logic [Slots-1:0][Groups-1:0][Lanes-1:0] lanes_q;
  logic [Slots-1:0] trap_q;

  logic disp_fire;
  nvp_tag_t [Slots-1:0] rec_tag;
  logic [Slots-1:0] finished;

  assign disp_fire = disp_valid && disp_ready;

  assign trap_entry = u_trap.u_ctrl.state_q == 2'd1;

  for (genvar j = 0; j < Slots; j++) begin : g_rec
    assign rec_tag[j]  = {phase_q[j], SlotW'(j)};
    assign counted[j]  = cleared_q[j] & ~held_q[j];
    assign finished[j] = &counted[j] && (has_q[j] & ~landed_q[j]) == '0;
  end

  // Instruction as the specification sees it
  logic disp_may_trap;
  logic [NVP_ELEM_W-1:0] start_elem;
  int unsigned start_group;
  groups_t disp_has;
  logic [Groups-1:0][Lanes-1:0] disp_lanes;

  assign disp_may_trap = unit == NVP_UNIT_LSU ||
      (unit == NVP_UNIT_FMA && trap_mode_i != '0) || vmvs;
  assign start_elem = disp.resume.resumed ? disp.resume.elem : '0;
  assign start_group = int'(start_elem >> NVP_LANE_W);

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      disp_has[g]   = g >= int'(start_group) && g < int'(disp.groups);
      disp_lanes[g] = '1;
      if (g + 1 == int'(disp.groups)) disp_lanes[g] &= disp.last_mask[Lanes-1:0];
      if (g == int'(start_group)) begin
        disp_lanes[g] &= Lanes'({NVP_LANES{1'b1}} << start_elem[NVP_LANE_W-1:0]);
      end
    end
  end

  // Events on records
  function automatic logic same_record(nvp_tag_t tag, logic [Slots-1:0] live,
                                       logic [Slots-1:0][1:0] phase);
    return live[tag[SlotW-1:0]] && phase[tag[SlotW-1:0]] == tag[NVP_TAG_W-1:SlotW];
  endfunction

  // Write of port p: record, destination index and group
  logic [NVP_WPORTS-1:0] write_fire;
  logic [NVP_WPORTS-1:0] write_known;
  logic [NVP_WPORTS-1:0] write_dest;
  logic [NVP_WPORTS-1:0][SlotW-1:0] write_slot;
  logic [NVP_WPORTS-1:0][GroupW-1:0] write_group;

  for (genvar p = 0; p < NVP_WPORTS; p++) begin : g_write
    assign write_fire[p] = wrreq[p].valid && wr_gnt[p];
    assign write_slot[p] = wrreq[p].tag[SlotW-1:0];
    assign write_group[p] = wrreq[p].group[GroupW-1:0];
    assign write_dest[p] = reg_t'(wrreq[p].vreg) != vd_q[write_slot[p]];
    assign write_known[p] = same_record(
        wrreq[p].tag, live_q, phase_q
    ) && int'(wrreq[p].group) < Groups && int'(wrreq[p].vreg) < Regs &&
        has_q[write_slot[p]][write_group[p]] && dest_q[write_slot[p]][write_dest[p]] &&
        reg_t'(wrreq[p].vreg) == vd_q[write_slot[p]] + reg_t'(write_dest[p]);
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ghost_tail_q <= '0;
      live_q <= '0;
      phase_q <= '0;
      has_q <= '0;
      cleared_q <= '0;
      held_q <= '0;
      whole_q <= '0;
      landed_q <= '0;
      issued_q <= '0;
      written_q <= '0;
      vd_q <= '0;
      dest_q <= '0;
      lanes_q <= '0;
      trap_q <= '0;
    end else begin
      // clears
      for (int p = 0; p < NVP_CPORTS; p++) begin
        if (clear[p].valid && !clear[p].fault && same_record(clear[p].tag, live_q, phase_q)) begin
          cleared_q[clear[p].tag[SlotW-1:0]][clear[p].group[GroupW-1:0]] <= 1'b1;
          if (trap_entry && whole_q[clear[p].tag[SlotW-1:0]]) begin
            held_q[clear[p].tag[SlotW-1:0]][clear[p].group[GroupW-1:0]] <= 1'b1;
          end
        end
      end

      // issue
      for (int f = 0; f < NVP_FUS; f++) begin
        if (rd_issued[f] && same_record(rdreq[f].grp.tag, live_q, phase_q)) begin
          issued_q[rdreq[f].grp.tag[SlotW-1:0]][rdreq[f].grp.group[GroupW-1:0]] <= 1'b1;
        end
      end

      // writes and finished groups
      for (int p = 0; p < NVP_WPORTS; p++) begin
        if (write_fire[p] && write_known[p]) begin
          written_q[write_slot[p]][write_dest[p]][write_group[p]] <= 1'b1;
        end
      end
      for (int f = 0; f < NVP_FUS; f++) begin
        if (effect[f] && same_record(effect_tag[f], live_q, phase_q)) begin
          landed_q[effect_tag[f][SlotW-1:0]][effect_group[f][GroupW-1:0]] <= 1'b1;
        end
      end

      for (int j = 0; j < Slots; j++) begin
        if (live_q[j] && finished[j]) live_q[j] <= 1'b0;
      end

      // squash
      if (squash.valid) begin
        ghost_tail_q <= squash.tag;
        for (int j = 0; j < Slots; j++) begin
          if (!nvp_older(rec_tag[j], squash.tag)) begin
            if (rec_tag[j] == squash.tag) begin
              for (int g = 0; g < Groups; g++) begin
                if (g > int'(squash.group) || (g == int'(squash.group) &&
                    (lanes_q[j][g] & squash.keep[Lanes-1:0]) == '0)) begin
                  has_q[j][g] <= 1'b0;
                end
                if (g == int'(squash.group)) lanes_q[j][g] <= lanes_q[j][g] & squash.keep[Lanes-1:0];
              end
              cleared_q[j] <= '1;
              held_q[j] <= '0;
            end else begin
              live_q[j] <= 1'b0;
            end
          end
        end
      end

      // dispatch
      if (disp_fire) begin
        ghost_tail_q <= ghost_tail_q + 1'b1;
        live_q[dispatched.tag[SlotW-1:0]] <= 1'b1;
        phase_q[dispatched.tag[SlotW-1:0]] <= dispatched.tag[NVP_TAG_W-1:SlotW];
        has_q[dispatched.tag[SlotW-1:0]] <= disp_has;
        cleared_q[dispatched.tag[SlotW-1:0]] <= disp_may_trap ? ~disp_has : '1;
        held_q[dispatched.tag[SlotW-1:0]] <= '0;
        whole_q[dispatched.tag[SlotW-1:0]] <= vmvs;
        landed_q[dispatched.tag[SlotW-1:0]] <= '0;
        issued_q[dispatched.tag[SlotW-1:0]] <= '0;
        written_q[dispatched.tag[SlotW-1:0]] <= '0;
        vd_q[dispatched.tag[SlotW-1:0]] <= reg_t'(disp.uop.vd);
        dest_q[dispatched.tag[SlotW-1:0]] <= {disp.uop.wr_vd1, disp.uop.wr_vd};
        lanes_q[dispatched.tag[SlotW-1:0]] <= disp_lanes;
        trap_q[dispatched.tag[SlotW-1:0]] <= disp_may_trap;
      end
    end
  end

  // Pending writers
  // Record j still owes a write of register r group g.
  function automatic logic owes(int unsigned j, reg_t r, int unsigned g, logic [Slots-1:0] live,
                                groups_t [Slots-1:0] has, groups_t [Slots-1:0][1:0] written,
                                reg_t [Slots-1:0] vd, logic [Slots-1:0][1:0] dest);
    return live[j] && has[j][g] &&
        ((dest[j][0] && vd[j] == r && !written[j][0][g]) ||
         (dest[j][1] && vd[j] + 1'b1 == r && !written[j][1][g]));
  endfunction

  // A record older than tag owes register r group g
  function automatic logic older_owes(nvp_tag_t tag, reg_t r, int unsigned g,
                                      logic [Slots-1:0] live, logic [Slots-1:0][1:0] phase,
                                      groups_t [Slots-1:0] has, groups_t [Slots-1:0][1:0] written,
                                      reg_t [Slots-1:0] vd, logic [Slots-1:0][1:0] dest);
    logic found;
    found = 1'b0;
    for (int j = 0; j < Slots; j++) begin
      if (owes(
              j, r, g, live, has, written, vd, dest
          ) && nvp_older(
              {phase[j], SlotW'(j)}, tag
          )) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // older_owes on the current records
  function automatic logic owed_by_older(nvp_tag_t tag, reg_t r, int unsigned g);
    return older_owes(tag, r, g, live_q, phase_q, has_q, written_q, vd_q, dest_q);
  endfunction

  // Every record older than tag has cleared all its groups
  logic [Slots-1:0] uncleared;

  for (genvar j = 0; j < Slots; j++) begin : g_uncleared
    assign uncleared[j] = live_q[j] && !(&counted[j]);
  end

  function automatic logic older_uncleared(nvp_tag_t tag, logic [Slots-1:0] unclear,
                                           logic [Slots-1:0][1:0] phase);
    logic found;
    found = 1'b0;
    for (int j = 0; j < Slots; j++) begin
      if (unclear[j] && nvp_older({phase[j], SlotW'(j)}, tag)) found = 1'b1;
    end
    return found;
  endfunction

  // Horizon of the records: the oldest one that has not cleared every group
  logic ghost_horizon_valid;
  logic [SlotW-1:0] ghost_horizon_slot;

  always_comb begin
    nvp_tag_t age;
    nvp_tag_t oldest;
    ghost_horizon_valid = 1'b0;
    ghost_horizon_slot = '0;
    oldest = '0;
    for (int j = 0; j < Slots; j++) begin
      age = ghost_tail_q - rec_tag[j];
      if (uncleared[j] && (!ghost_horizon_valid || age > oldest)) begin
        ghost_horizon_valid = 1'b1;
        ghost_horizon_slot = SlotW'(j);
        oldest = age;
      end
    end
  end

  // nvp_trap's horizon is the oldest instruction whose groups have not all
  // passed their checks, with the clears received so far
  logic horizon_same;

  assign horizon_same = horizon.valid == ghost_horizon_valid && (!horizon.valid ||
      (horizon.tag == rec_tag[ghost_horizon_slot] &&
       horizon.cleared[Groups-1:0] == counted[ghost_horizon_slot]));

  HorizonMatches :
  assert property (@(posedge clk_i) !rst_n || horizon_same);

  // Invariants of the design's own state, for the induction
  // nvp_issue and nvp_trap share the tail, nvp_issue's committed pointer is
  // nvp_trap's head, and nvp_trap's window lies inside nvp_issue's.
  nvp_tag_t issue_head;
  nvp_tag_t issue_commit;
  nvp_tag_t issue_tail;
  nvp_tag_t trap_head;
  nvp_tag_t trap_tail;
  logic [Slots-1:0][Groups-1:0] trap_cleared;
  logic [Slots-1:0] trap_live;

  assign issue_head = u_issue.head_q;
  assign issue_commit = u_issue.commit_q;
  assign issue_tail = u_issue.tail_q;
  assign trap_head = u_trap.u_commit.head_q;
  assign trap_tail = u_trap.u_commit.tail_q;
  assign trap_cleared = u_trap.u_commit.cleared_q;

  for (genvar j = 0; j < Slots; j++) begin : g_trap_live
    assign trap_live[j] = {1'b0, SlotW'(SlotW'(j) - trap_head[SlotW-1:0])} <
        (SlotW + 1)'(trap_tail - trap_head);
  end

  InvariantTail :
  assert property (@(posedge clk_i) !rst_n ||
      (issue_tail == ghost_tail_q && trap_tail == ghost_tail_q));
  InvariantCommit :
  assert property (@(posedge clk_i) !rst_n || issue_commit == trap_head);
  InvariantWindow :
  assert property (@(posedge clk_i) !rst_n ||
      (nvp_tag_t'(issue_tail - issue_head) <= nvp_tag_t'(Slots) &&
       nvp_tag_t'(trap_head - issue_head) <= nvp_tag_t'(issue_tail - issue_head)));

  // The records that have not cleared are exactly nvp_trap's, with the same
  // tags and masks
  logic mirror;

  always_comb begin
    mirror = 1'b1;
    for (int j = 0; j < Slots; j++) begin
      if ((trap_live[j] && !(&trap_cleared[j])) != uncleared[j]) mirror = 1'b0;
      if (uncleared[j] && (trap_cleared[j] != counted[j] ||
          rec_tag[j] != trap_head + nvp_tag_t'(SlotW'(SlotW'(j) - trap_head[SlotW-1:0])))) begin
        mirror = 1'b0;
      end
    end
  end

  InvariantMirror :
  assert property (@(posedge clk_i) !rst_n || mirror);

  // nvp_trap's window is empty while it is stopped (state 2)
  logic [1:0] trap_state;

  assign trap_state = u_trap.u_ctrl.state_q;

  InvariantStopped :
  assert property (@(posedge clk_i) !rst_n || trap_state != 2'd2 || trap_head == trap_tail);

  // nvp_trap_commit registers the commit and the fault check of the horizon.
  // Both equal what its window and the fault reports give in the same cycle.
  logic [SlotW-1:0] head_slot;
  logic [SlotW-1:0] horizon_slot;
  logic fault_ready;
  logic registered_ok;

  assign head_slot = trap_head[SlotW-1:0];
  assign horizon_slot = horizon.tag[SlotW-1:0];

  always_comb begin
    fault_ready = horizon.valid && u_trap.u_ctrl.fault_q[horizon_slot].valid;
    for (int g = 0; g < Groups; g++) begin
      if (g < int'(u_trap.u_ctrl.fault_q[horizon_slot].group) && !horizon.cleared[g]) begin
        fault_ready = 1'b0;
      end
    end
  end

  assign registered_ok = u_trap.u_commit.commit_q == (trap_live[head_slot] &&
      (&trap_cleared[head_slot])) && u_trap.u_commit.horizon_fault_q == fault_ready;

  InvariantTrapRegistered :
  assert property (@(posedge clk_i) !rst_n || registered_ok);

  // The squash leaves a cycle after its condition, which still holds then
  InvariantTrapSquash :
  assert property (@(posedge clk_i) !rst_n || !u_trap.u_ctrl.squash_q ||
      (trap_state == 2'd1 && u_trap.u_ctrl.found_q && trap_head == u_trap.u_ctrl.point_tag_q &&
       rd_started == '0));

  // Bank reads
  // The register and group of a bank read follow from the bank and the word.
  logic [NVP_BANKS-1:0][NVP_FUS-1:0] read_win;
  logic [NVP_BANKS-1:0] read_en;
  logic [NVP_BANKS-1:0][WordW-1:0] read_word;

  assign read_win  = u_vrf.u_read.win;
  assign read_en   = u_vrf.rd_en;
  assign read_word = u_vrf.rd_word;

  logic [NVP_BANKS-1:0] read_bad;

  for (genvar b = 0; b < NVP_BANKS; b++) begin : g_read
    reg_t read_reg;
    logic [NVP_GROUP_W-1:0] read_group;
    assign read_reg   = read_word[b][WordW-1:WordW-RegW];
    assign read_group = {read_word[b][0], BankW'(BankW'(b) - BankW'(read_reg))};

    always_comb begin
      read_bad[b] = 1'b0;
      for (int f = 0; f < NVP_FUS; f++) begin
        if (read_win[b][f] && (int'(read_group) >= Groups || owed_by_older(
                rdreq[f].grp.tag, read_reg, int'(read_group)
            ))) begin
          read_bad[b] = 1'b1;
        end
      end
    end

    // A granted read never finds an older instruction that still owes the group
    ReadAfterWrite :
    assert property (@(posedge clk_i) !rst_n || !read_en[b] || !read_bad[b]);
  end

  // Reads and writes reach the banks one cycle after their grants, so the
  // spacing that ReadAfterWrite checks at the grants holds at the banks too
  for (genvar b = 0; b < NVP_BANKS; b++) begin : g_bank_check
    BankReadWrite :
    assert property (@(posedge clk_i) !rst_n || !(u_vrf.rd_en_q[b] && u_vrf.wr_en_q[b] &&
        u_vrf.rd_word_q[b] == u_vrf.wr_word_q[b]));
  end

  // Every operand of an offered request is already written. ReadAfterWrite
  // follows from this at the bank, and the induction proves the two apart to
  // keep each step small.
  for (genvar f = 0; f < NVP_FUS; f++) begin : g_request_check
    logic sources_written;

    always_comb begin
      sources_written = int'(rdreq[f].grp.group) < Groups;
      for (int k = 0; k < 3; k++) begin
        if (rdreq[f].src_en[k] && owed_by_older(
                rdreq[f].grp.tag, reg_t'(rdreq[f].src_reg[k]), int'(rdreq[f].grp.group[GroupW-1:0])
            )) begin
          sources_written = 1'b0;
        end
      end
      if (rdreq[f].elem_en && (int'(rdreq[f].elem_group) >= Groups || owed_by_older(
              rdreq[f].grp.tag, reg_t'(rdreq[f].elem_reg), int'(rdreq[f].elem_group[GroupW-1:0])
          ))) begin
        sources_written = 1'b0;
      end
    end

    RequestWritten :
    assert property (@(posedge clk_i) !rst_n || !rdreq[f].valid || sources_written);
  end

  // Writes
  for (genvar p = 0; p < NVP_WPORTS; p++) begin : g_write_check
    logic once;
    logic behind;
    logic in_order;
    assign once = !written_q[write_slot[p]][write_dest[p]][write_group[p]];
    assign behind = cleared_q[write_slot[p]][write_group[p]] && !older_uncleared(
        wrreq[p].tag, uncleared, phase_q
    );
    assign in_order = !owed_by_older(wrreq[p].tag, reg_t'(wrreq[p].vreg), int'(write_group[p]));

    // Only a group the instruction has, for a destination it names
    WriteOwnGroup :
    assert property (@(posedge clk_i) !rst_n || !write_fire[p] || write_known[p]);
    // At most once
    WriteOnce :
    assert property (@(posedge clk_i) !rst_n || !write_fire[p] || !write_known[p] || once);
    // Older than the horizon, or the horizon with the group cleared
    WriteBehindHorizon :
    assert property (@(posedge clk_i) !rst_n || !write_fire[p] || !write_known[p] || behind);
    // No older write of the same group is still due
    WriteInOrder :
    assert property (@(posedge clk_i) !rst_n || !write_fire[p] || !write_known[p] || in_order);
  end

  // A squash drops nothing that has already landed
  logic squash_bad;

  always_comb begin
    squash_bad = 1'b0;
    for (int j = 0; j < Slots; j++) begin
      for (int g = 0; g < Groups; g++) begin
        if (live_q[j] && !nvp_older(
                rec_tag[j], squash.tag
            ) && (rec_tag[j] != squash.tag || g > int'(squash.group)) &&
                (landed_q[j][g] || written_q[j][0][g] || written_q[j][1][g])) begin
          squash_bad = 1'b1;
        end
      end
    end
  end

  SquashUnlanded :
  assert property (@(posedge clk_i) !rst_n || !squash.valid || !squash_bad);

  // Nothing lost: a done report finds every group of the instruction landed
  for (genvar p = 0; p < NVP_DPORTS; p++) begin : g_done_check
    logic slot_done;
    assign slot_done = !same_record(
        done[p].tag, live_q, phase_q
    ) || (has_q[done[p].tag[SlotW-1:0]] & ~landed_q[done[p].tag[SlotW-1:0]]) == '0;
    NothingLost :
    assert property (@(posedge clk_i) !rst_n || !done[p].valid || slot_done);
  end

  // Issue
  // Every group the instruction has issues once, in order, and the element
  // operand comes from register VS2 + ADDR[7:6], group ADDR[5:3], lane ADDR[2:0].
  for (genvar f = 0; f < NVP_FUS; f++) begin : g_issue_check
    logic [SlotW-1:0] slot;
    logic [GroupW-1:0] group;
    logic own;
    logic element;
    nvp_dispatch_t entry;
    assign slot = rdreq[f].grp.tag[SlotW-1:0];
    assign group = rdreq[f].grp.group[GroupW-1:0];
    assign own = same_record(
        rdreq[f].grp.tag, live_q, phase_q
    ) && int'(rdreq[f].grp.group) < Groups && has_q[slot][group] && !issued_q[slot][group];
    assign entry = rdreq[f].grp.disp;
    assign element = rdreq[f].elem_group == entry.addr[NVP_ELEM_W-1:NVP_LANE_W] &&
        rdreq[f].elem_lane == entry.addr[NVP_LANE_W-1:0] &&
        reg_t'(rdreq[f].elem_reg) == reg_t'(entry.uop.vs2) + reg_t'(entry.addr[NVP_ELEM_W+1:NVP_ELEM_W]);

    IssueOwnGroup :
    assert property (@(posedge clk_i) !rst_n || !rd_issued[f] || own);
    ElementGroup :
    assert property (@(posedge clk_i) !rst_n || !rdreq[f].valid || !rdreq[f].elem_en || element);
  end

  // No group is skipped: nvp_issue still has to reach every group that has not issued
  logic skipped;

  always_comb begin
    skipped = 1'b0;
    for (int j = 0; j < Slots; j++) begin
      for (int g = 0; g < Groups; g++) begin
        if (live_q[j] && has_q[j][g] && !issued_q[j][g] && int'(issue_next[j]) > g) begin
          skipped = 1'b1;
        end
      end
    end
  end

  NoGroupSkipped :
  assert property (@(posedge clk_i) !rst_n || !skipped);

  // The design numbers instructions in program order and reuses a slot only
  // once its record has finished.
  DispatchTag :
  assert property (@(posedge clk_i) !rst_n || !disp_fire || dispatched.tag == ghost_tail_q);
  DispatchFreeRecord :
  assert property (@(posedge clk_i) !rst_n || !disp_fire || !live_q[dispatched.tag[SlotW-1:0]]);

  // Design state against the records
  // An issued group that has not landed sits either in a collector entry or
  // in a job of its unit, and each unit keeps its groups in program order.
  // These invariants are written for an induction of the read and write
  // properties. formal-sim and the places task check them with traps too.
  typedef logic [NVP_GROUP_W:0] count_t;

  logic [Slots-1:0] issue_live;
  count_t [Slots-1:0] issue_groups;
  logic [Slots-1:0] issue_started;
  logic [Slots-1:0] issue_done;
  nvp_dispatch_t [Slots-1:0] issue_payload;
  logic [Regs-1:0][Groups-1:0] ready;

  assign issue_live = u_issue.live;
  assign issue_groups = u_issue.groups_q;
  assign issue_started = u_issue.started_q;
  assign issue_done = u_issue.done_q;
  assign issue_payload = u_issue.payload_q;
  assign ready = u_issue.u_scoreboard.ready_q;

  // The trapping instruction leaves nvp_issue's window with the squash, and
  // its record stays at the tail until its kept groups have landed
  logic [Slots-1:0] remnant;

  for (genvar j = 0; j < Slots; j++) begin : g_remnant
    assign remnant[j] = live_q[j] && !issue_live[j] && rec_tag[j] == ghost_tail_q;
  end

  function automatic int unsigned unit_port(nvp_dispatch_t entry);
    unique case (entry.uop.unit)
      NVP_UNIT_MAC:  return NVP_FU_MAC;
      NVP_UNIT_FMA:  return NVP_FU_FMA;
      NVP_UNIT_ROT:  return NVP_FU_ROT;
      NVP_UNIT_PERM: return NVP_FU_PERM;
      NVP_UNIT_LSU:  return NVP_FU_LSU;
      default:       return NVP_FUS;
    endcase
  endfunction

  function automatic logic entry_may_trap(nvp_dispatch_t entry);
    return entry.uop.unit == NVP_UNIT_LSU ||
        (entry.uop.unit == NVP_UNIT_FMA && (entry.mode.trap_ovf || entry.mode.trap_inv)) ||
        (entry.uop.unit == NVP_UNIT_PERM && entry.uop.func == 5'(NVP_PERM_VMVS));
  endfunction

  // The fields of a dispatch record that the unit stand-ins read
  function automatic logic view_matches(nvp_dispatch_t held, nvp_dispatch_t view);
    return held.uop.unit == view.uop.unit && held.uop.func == view.uop.func &&
        reg_t'(held.uop.vd) == reg_t'(view.uop.vd) && held.uop.wr_vd == view.uop.wr_vd &&
        held.uop.wr_vd1 == view.uop.wr_vd1 && held.mode.trap_ovf == view.mode.trap_ovf &&
        held.mode.trap_inv == view.mode.trap_inv;
  endfunction

  // Program order of two groups
  function automatic logic group_before(nvp_tag_t tag_a, logic [NVP_GROUP_W-1:0] group_a,
                                        nvp_tag_t tag_b, logic [NVP_GROUP_W-1:0] group_b);
    return nvp_older(tag_a, tag_b) || (tag_a == tag_b && group_a < group_b);
  endfunction

  // Records
  for (genvar j = 0; j < Slots; j++) begin : g_record_check
    logic [SlotW-1:0] age;
    logic tracked;
    logic groups_match;
    logic fields_match;
    logic flow;

    assign age = SlotW'(j) - issue_head[SlotW-1:0];
    assign tracked = issue_live[j];

    // lanes nvp_issue will send with each group it has not issued
    logic [Groups-1:0][Lanes-1:0] issue_lanes;

    always_comb begin
      for (int g = 0; g < Groups; g++) begin
        issue_lanes[g] = '1;
        if (count_t'(g) + 1'b1 == issue_groups[j]) begin
          issue_lanes[g] &= issue_payload[j].last_mask[Lanes-1:0];
        end
        if (!issue_started[j] && count_t'(g) == issue_next[j]) begin
          issue_lanes[g] &= Lanes'({Lanes{1'b1}} << u_issue.start_lane_q[j]);
        end
      end
    end

    always_comb begin
      groups_match = (issue_next[j] <= issue_groups[j] || has_q[j] == '0) &&
          issue_groups[j] <= count_t'(Groups) &&
          issue_started[j] == (issued_q[j] != '0);
      for (int g = 0; g < Groups; g++) begin
        if (issued_q[j][g] != (has_q[j][g] && count_t'(g) < issue_next[j])) groups_match = 1'b0;
        if ((count_t'(g) >= issue_next[j] && count_t'(g) < issue_groups[j]) !=
            (has_q[j][g] && !issued_q[j][g])) begin
          groups_match = 1'b0;
        end
        if (has_q[j][g] && !issued_q[j][g] && lanes_q[j][g] != issue_lanes[g]) groups_match = 1'b0;
      end
    end

    assign fields_match = issue_payload[j].uop.wr_vd == dest_q[j][0] &&
        issue_payload[j].uop.wr_vd1 == dest_q[j][1] &&
        reg_t'(issue_payload[j].uop.vd) == vd_q[j] &&
        entry_may_trap(issue_payload[j]) == trap_q[j] &&
        u_issue.elem_en_q[j] == issue_payload[j].uop.rd_elem &&
        GroupW'(u_issue.elem_group_q[j]) ==
            GroupW'(issue_payload[j].addr[NVP_ELEM_W-1:NVP_LANE_W]) &&
        int'(issue_payload[j].addr[NVP_ELEM_W-1:NVP_LANE_W]) < Groups &&
        (has_q[j] == '0 || unit_port(issue_payload[j]) < NVP_FUS) &&
        (!dest_q[j][1] || (dest_q[j][0] && (unit_port(issue_payload[j]) == NVP_FU_ROT ||
                                            unit_port(issue_payload[j]) == NVP_FU_PERM)));

    always_comb begin
      flow = ((landed_q[j] | written_q[j][0] | written_q[j][1]) & ~issued_q[j]) == '0 &&
          ((landed_q[j] | written_q[j][0] | written_q[j][1]) & ~cleared_q[j]) == '0 &&
          (~has_q[j] & ~cleared_q[j]) == '0 && (trap_q[j] || &cleared_q[j]);
      for (int g = 0; g < Groups; g++) begin
        if (landed_q[j][g] && ((dest_q[j][0] && !written_q[j][0][g]) ||
                               (dest_q[j][1] && !written_q[j][1][g]))) begin
          flow = 1'b0;
        end
        if (has_q[j][g] && !issued_q[j][g] && cleared_q[j][g] == trap_q[j]) flow = 1'b0;
      end
    end

    InvariantRecordTag :
    assert property (@(posedge clk_i) !rst_n || !issue_live[j] ||
        rec_tag[j] == issue_head + nvp_tag_t'(age));
    InvariantRecordInWindow :
    assert property (@(posedge clk_i) !rst_n || !live_q[j] || finished[j] || issue_live[j] ||
        (remnant[j] && (has_q[j] & ~issued_q[j]) == '0 && &cleared_q[j]));
    InvariantRecordLive :
    assert property (@(posedge clk_i) !rst_n || !issue_live[j] || live_q[j] || finished[j]);
    InvariantRecordGroups :
    assert property (@(posedge clk_i) !rst_n || !tracked || groups_match);
    InvariantRecordFields :
    assert property (@(posedge clk_i) !rst_n || !(tracked || remnant[j]) || fields_match);
    InvariantRecordDone :
    assert property (@(posedge clk_i) !rst_n || !tracked || !issue_done[j] ||
        (has_q[j] & ~landed_q[j]) == '0);
    InvariantRecordFlow :
    assert property (@(posedge clk_i) !rst_n || !(live_q[j] || issue_live[j]) || flow);
  end

  // Rule 1 of the scoreboard as the records see it: a younger record never
  // has a group issued that an older one has not
  logic order_bad;

  always_comb begin
    order_bad = 1'b0;
    for (int j = 0; j < Slots; j++) begin
      for (int k = 0; k < Slots; k++) begin
        if (live_q[j] && live_q[k] && nvp_older(rec_tag[j], rec_tag[k]) &&
            (has_q[j] & ~issued_q[j] & issued_q[k]) != '0) begin
          order_bad = 1'b1;
        end
      end
    end
  end

  InvariantGroupOrder :
  assert property (@(posedge clk_i) !rst_n || !order_bad);

  // Ready bits: a group that an issued record still owes is not ready, and
  // at most one issued record owes it
  logic ready_bad;
  logic writer_twice;

  always_comb begin
    ready_bad = 1'b0;
    writer_twice = 1'b0;
    for (int r = 0; r < Regs; r++) begin
      for (int g = 0; g < Groups; g++) begin
        logic seen;
        seen = 1'b0;
        for (int j = 0; j < Slots; j++) begin
          if (issued_q[j][g] && owes(j, reg_t'(r), g, live_q, has_q, written_q, vd_q, dest_q)) begin
            if (ready[r][g]) ready_bad = 1'b1;
            if (seen) writer_twice = 1'b1;
            seen = 1'b1;
          end
        end
      end
    end
  end

  InvariantReadyBits :
  assert property (@(posedge clk_i) !rst_n || !ready_bad);
  InvariantOneWriter :
  assert property (@(posedge clk_i) !rst_n || !writer_twice);

  // A write in the bank registers has left its record but sets its ready bit
  // only with wrdone, so until then the group stays pending and unowed
  logic bank_write_bad;

  always_comb begin
    bank_write_bad = 1'b0;
    for (int b = 0; b < NVP_BANKS; b++) begin
      if (wrdone[b].valid) begin
        reg_t r;
        logic [GroupW-1:0] g;
        r = reg_t'(wrdone[b].vreg);
        g = GroupW'(wrdone[b].group);
        if (ready[r][g]) bank_write_bad = 1'b1;
        for (int j = 0; j < Slots; j++) begin
          if (issued_q[j][g] && owes(j, r, int'(g), live_q, has_q, written_q, vd_q, dest_q)) begin
            bank_write_bad = 1'b1;
          end
        end
      end
    end
  end

  InvariantBankWrite :
  assert property (@(posedge clk_i) !rst_n || !bank_write_bad);

  // A group in a collector entry or a unit job, checked against its record
  function automatic logic group_matches(nvp_tag_t tag, logic [NVP_GROUP_W-1:0] group,
                                         logic [Lanes-1:0] mask, logic last, int unsigned f);
    logic [SlotW-1:0] slot;
    slot = tag[SlotW-1:0];
    return same_record(tag, live_q, phase_q) && (issue_live[slot] || remnant[slot]) &&
        int'(group) < Groups &&
        has_q[slot][GroupW'(group)] && issued_q[slot][GroupW'(group)] &&
        !landed_q[slot][GroupW'(group)] && mask == lanes_q[slot][GroupW'(group)] &&
        last == (count_t'(group) + 1'b1 == issue_groups[slot]) &&
        unit_port(issue_payload[slot]) == f;
  endfunction

  for (genvar f = 0; f < NVP_FUS; f++) begin : g_place_check
    localparam int unsigned Entries = 3;
    localparam int unsigned EntryW = $clog2(Entries);
    localparam int unsigned Jobs = Depth;

    // issue queue
    logic [SlotW:0] queue_read;
    logic [SlotW:0] queue_write;
    logic [Slots-1:0][SlotW-1:0] queue_slots;
    logic queue_ok;

    assign queue_read = u_issue.g_unit[f].u_queue.read_q;
    assign queue_write = u_issue.g_unit[f].u_queue.write_q;
    assign queue_slots = u_issue.g_unit[f].u_queue.slots_q;

    always_comb begin
      logic [SlotW:0] fill;
      logic [SlotW-1:0] slot;
      logic [SlotW-1:0] previous;
      logic previous_live;
      fill = queue_write - queue_read;
      queue_ok = fill <= (SlotW + 1)'(Slots);
      previous = '0;
      previous_live = 1'b0;
      for (int i = 0; i < Slots; i++) begin
        if ((SlotW + 1)'(i) < fill) begin
          slot = queue_slots[SlotW'(queue_read[SlotW-1:0] + SlotW'(i))];
          if (issue_live[slot]) begin
            if (unit_port(issue_payload[slot]) != f || issue_next[slot] >= issue_groups[slot]) begin
              queue_ok = 1'b0;
            end
            if (previous_live && SlotW'(slot - issue_head[SlotW-1:0]) <=
                SlotW'(previous - issue_head[SlotW-1:0])) begin
              queue_ok = 1'b0;
            end
          end else if (!Traps) begin
            queue_ok = 1'b0;
          end
          previous = slot;
          previous_live = issue_live[slot];
        end
      end
    end

    InvariantQueue :
    assert property (@(posedge clk_i) !rst_n || queue_ok);

    // collector
    // An issued entry waits one cycle with its reads at the bank registers
    // (read_seal_q), is sealed in the next (seal_q) and is full after that.
    logic [1:0] collect_count;
    logic [EntryW-1:0] collect_fill;
    logic [EntryW-1:0] collect_head;
    logic [Entries-1:0] collect_full;
    logic [Entries-1:0] collect_killed;
    logic collect_read_seal;
    logic [EntryW-1:0] collect_read_entry;
    logic collect_seal;
    logic [EntryW-1:0] collect_seal_entry;
    nvp_group_t [Entries-1:0] collect_grp;
    logic read_started;
    logic [Entries-1:0] occupied;
    logic [1:0] occupied_count;
    logic collect_ok;

    assign collect_count = u_vrf.g_unit[f].u_collect.count_q;
    assign collect_fill = u_vrf.g_unit[f].u_collect.fill_q;
    assign collect_head = u_vrf.g_unit[f].u_collect.head_q;
    assign collect_full = u_vrf.g_unit[f].u_collect.full_q;
    assign collect_killed = u_vrf.g_unit[f].u_collect.killed_q;
    assign collect_read_seal = u_vrf.g_unit[f].u_collect.read_seal_q;
    assign collect_read_entry = u_vrf.g_unit[f].u_collect.read_entry_q;
    assign collect_seal = u_vrf.g_unit[f].u_collect.seal_q;
    assign collect_seal_entry = u_vrf.g_unit[f].u_collect.land_entry_q;
    assign collect_grp = u_vrf.g_unit[f].u_collect.grp_q;
    assign read_started = u_vrf.u_read.done_q[f] != '0;

    logic [Entries-1:0] entry_match;

    for (genvar e = 0; e < Entries; e++) begin : g_entry
      nvp_tag_t tag;
      logic [GroupW-1:0] group;
      logic [SlotW-1:0] slot;
      logic known;
      logic fresh;
      logic same_view;

      assign occupied[e] = collect_full[e] || (collect_seal && collect_seal_entry == EntryW'(e)) ||
          (collect_read_seal && collect_read_entry == EntryW'(e));
      assign tag = collect_grp[e].tag;
      assign group = GroupW'(collect_grp[e].group);
      assign slot = tag[SlotW-1:0];
      assign known = group_matches(
          tag, collect_grp[e].group, collect_grp[e].mask[Lanes-1:0], collect_grp[e].last, f
      );
      assign fresh = !written_q[slot][0][group] && !written_q[slot][1][group] &&
          (!trap_q[slot] || !cleared_q[slot][group]);
      assign same_view = view_matches(collect_grp[e].disp, nvp_unit_view(f, issue_payload[slot]));
      assign entry_match[e] = known && fresh && same_view;
    end

    assign occupied_count = 2'(occupied[0]) + 2'(occupied[1]) + 2'(occupied[2]);

    // Entry i places after e, around the ring
    function automatic logic [EntryW-1:0] ring(logic [EntryW-1:0] e, int unsigned i);
      return EntryW'((int'(e) + i) % Entries);
    endfunction

    always_comb begin
      collect_ok = int'(collect_count) == int'(occupied_count) + int'(read_started) &&
          int'(collect_count) <= Entries && int'(collect_fill) < Entries &&
          int'(collect_head) < Entries &&
          (!collect_read_seal || int'(collect_read_entry) < Entries) &&
          (!collect_seal || int'(collect_seal_entry) < Entries) &&
          collect_fill == ring(collect_head, int'(occupied_count)) &&
          (!collect_read_seal || (!collect_full[collect_read_entry] &&
                                  ring(collect_read_entry, 1) == collect_fill)) &&
          (!collect_seal || (!collect_full[collect_seal_entry] &&
                             ring(collect_seal_entry, 1 + int'(collect_read_seal)) ==
                                 collect_fill)) &&
          (Traps || collect_killed == '0);
      // the occupied entries run from the head
      for (int i = 0; i < Entries; i++) begin
        if (occupied[ring(collect_head, i)] != (i < int'(occupied_count))) collect_ok = 1'b0;
      end
      if ((occupied & ~collect_killed & ~entry_match) != '0) collect_ok = 1'b0;
      // killed entries leave unseen, so only live ones are ordered
      for (int i = 0; i < Entries; i++) begin
        for (int k = i + 1; k < Entries; k++) begin
          if (k < int'(occupied_count) && !collect_killed[ring(collect_head, i)] &&
              !collect_killed[ring(collect_head, k)] && !group_before(
                  collect_grp[ring(collect_head, i)].tag,
                  collect_grp[ring(collect_head, i)].group,
                  collect_grp[ring(collect_head, k)].tag,
                  collect_grp[ring(collect_head, k)].group
              )) begin
            collect_ok = 1'b0;
          end
        end
      end
    end

    InvariantCollector :
    assert property (@(posedge clk_i) !rst_n || collect_ok);

    // unit stand-in
    logic [$clog2(Jobs+1)-1:0] job_count;
    logic [Jobs-1:0] job_match;
    logic unit_ok;

    assign job_count = g_unit[f].u_unit.count_q;

    for (genvar e = 0; e < Jobs; e++) begin : g_job
      nvp_tag_t tag;
      logic [NVP_GROUP_W-1:0] group;
      logic [SlotW-1:0] slot;
      nvp_dispatch_t view;
      logic known;
      logic fields;
      logic order;
      logic raised;

      assign tag = g_unit[f].u_unit.job_q[e].tag;
      assign group = g_unit[f].u_unit.job_q[e].group;
      assign slot = tag[SlotW-1:0];
      assign view = nvp_unit_view(f, issue_payload[slot]);
      assign known = group_matches(
          tag, group, g_unit[f].u_unit.job_q[e].mask, g_unit[f].u_unit.job_q[e].last, f
      );
      assign fields = g_unit[f].u_unit.job_q[e].written[0] == written_q[slot][0][GroupW'(group)] &&
          g_unit[f].u_unit.job_q[e].written[1] == written_q[slot][1][GroupW'(group)] &&
          g_unit[f].u_unit.job_q[e].vd == vd_q[slot] &&
          g_unit[f].u_unit.job_q[e].wr_vd == dest_q[slot][0] &&
          g_unit[f].u_unit.job_q[e].wr_vd1 == dest_q[slot][1] &&
          g_unit[f].u_unit.job_q[e].check == trap_q[slot] &&
          g_unit[f].u_unit.job_q[e].store ==
              (f == NVP_FU_LSU && view.uop.func == 5'(NVP_LSU_VST)) &&
          g_unit[f].u_unit.job_q[e].can_fault == (view.uop.unit != NVP_UNIT_PERM) &&
          (g_unit[f].u_unit.job_q[e].check ?
               g_unit[f].u_unit.job_q[e].checked == cleared_q[slot][GroupW'(group)] :
               cleared_q[slot][GroupW'(group)]) &&
          (Traps || !g_unit[f].u_unit.job_q[e].fault);

      // program order against the job ahead, and the youngest job ahead of
      // every collector entry
      logic after_ahead;

      if (e > 0) begin : g_ahead
        assign after_ahead = group_before(
            g_unit[f].u_unit.job_q[e-1].tag, g_unit[f].u_unit.job_q[e-1].group, tag, group
        );
      end else begin : g_first
        assign after_ahead = 1'b1;
      end

      always_comb begin
        order = after_ahead;
        if (e + 1 == int'(job_count)) begin
          for (int c = 0; c < Entries; c++) begin
            if (occupied[c] && !collect_killed[c] &&
                !group_before(tag, group, collect_grp[c].tag, collect_grp[c].group)) begin
              order = 1'b0;
            end
          end
        end
      end

      // a held write request stays allowed
      assign raised = g_unit[f].u_unit.job_q[e].raised == '0 || (e == 0 &&
          (g_unit[f].u_unit.job_q[e].raised & g_unit[f].u_unit.job_q[e].written) == '0 &&
          cleared_q[slot][GroupW'(group)] && nvp_may_write(horizon, tag, group) &&
          (g_unit[f].u_unit.job_q[e].raised &
           ~{g_unit[f].u_unit.job_q[e].wr_vd1, g_unit[f].u_unit.job_q[e].wr_vd}) == '0 &&
          (f == NVP_FU_ROT || !g_unit[f].u_unit.job_q[e].raised[1] ||
           !g_unit[f].u_unit.job_q[e].wr_vd || g_unit[f].u_unit.job_q[e].written[0]));

      assign job_match[e] = e >= int'(job_count) || (known && fields && order && raised);
    end

    assign unit_ok = int'(job_count) <= Jobs && &job_match &&
        (Traps || !g_unit[f].u_unit.fault_held_q);

    InvariantUnit :
    assert property (@(posedge clk_i) !rst_n || unit_ok);

    // Every issued group of the unit that has not landed is in one of the places above
    logic [5:0] in_flight;
    logic [5:0] placed;

    always_comb begin
      in_flight = '0;
      for (int j = 0; j < Slots; j++) begin
        if ((issue_live[j] || remnant[j]) && unit_port(issue_payload[j]) == f) begin
          for (int g = 0; g < Groups; g++) begin
            in_flight += 6'(has_q[j][g] && issued_q[j][g] && !landed_q[j][g]);
          end
        end
      end
      placed = 6'(job_count);
      for (int c = 0; c < Entries; c++) begin
        placed += 6'(occupied[c] && !collect_killed[c]);
      end
    end

    // The next group the issue queue offers comes after every placed group
    logic [SlotW-1:0] queue_head;
    logic head_after;

    assign queue_head = queue_slots[queue_read[SlotW-1:0]];

    always_comb begin
      head_after = 1'b1;
      if (queue_write != queue_read && issue_live[queue_head]) begin
        for (int c = 0; c < Entries; c++) begin
          if (occupied[c] && !collect_killed[c] && !group_before(
                  collect_grp[c].tag,
                  collect_grp[c].group,
                  rec_tag[queue_head],
                  NVP_GROUP_W'(issue_next[queue_head])
              )) begin
            head_after = 1'b0;
          end
        end
        for (int e = 0; e < Jobs; e++) begin
          if (e < int'(job_count) && !group_before(
                  g_unit[f].u_unit.job_q[e].tag,
                  g_unit[f].u_unit.job_q[e].group,
                  rec_tag[queue_head],
                  NVP_GROUP_W'(issue_next[queue_head])
              )) begin
            head_after = 1'b0;
          end
        end
      end
    end

    InvariantQueueAfter :
    assert property (@(posedge clk_i) !rst_n || head_after);

    InvariantInFlight :
    assert property (@(posedge clk_i) !rst_n || in_flight == placed);

    // A done report waiting in the unit belongs to a record in the window
    logic done_ok;

    always_comb begin
      done_ok = 1'b1;
      for (int k = 0; k < 2; k++) begin
        if (unit_done[f][k].valid && !(same_record(
                unit_done[f][k].tag, live_q, phase_q
            ) && (issue_live[unit_done[f][k].tag[SlotW-1:0]] || Traps) &&
                (has_q[unit_done[f][k].tag[SlotW-1:0]] &
                 ~landed_q[unit_done[f][k].tag[SlotW-1:0]]) == '0)) begin
          done_ok = 1'b0;
        end
      end
    end

    InvariantDone :
    assert property (@(posedge clk_i) !rst_n || done_ok);
  end

  // The trap controller stays in Run when nothing can trap
  InvariantNoTrap :
  assert property (@(posedge clk_i) !rst_n || Traps ||
      (trap_state == 2'd0 && !u_trap.u_ctrl.drain_q && u_trap.u_ctrl.fault_q == '0 &&
       !u_trap.u_ctrl.irq_q && !resume_next_q && remnant == '0));

  // Invariants of the trap controller
  // Once an entry has fixed its trap point, the point is the horizon, or the
  // tail when every instruction has cleared. The trapping instruction has
  // cleared every group below the point and none from it on. An interrupt
  // point sits at the next group to issue, or at the resume element when
  // the resumed instruction has not issued, and a fault point on its stored
  // fault. An interrupted VMVS is cut whole, cleared groups included, and its
  // point does not wait for its issued groups.
  logic trap_found;
  logic trap_in_window;
  nvp_tag_t trap_point;
  logic [NVP_GROUP_W-1:0] point_group;
  logic [NVP_LANE_W-1:0] point_lane;
  logic [SlotW-1:0] point_slot;
  logic point_ok;

  assign trap_found = trap_state == 2'd1 && u_trap.u_ctrl.found_q;
  assign trap_in_window = u_trap.u_ctrl.point_in_window_q;
  assign trap_point = u_trap.u_ctrl.point_tag_q;
  assign point_group = u_trap.u_ctrl.point_elem_q[NVP_ELEM_W-1:NVP_LANE_W];
  assign point_lane = u_trap.u_ctrl.point_elem_q[NVP_LANE_W-1:0];
  assign point_slot = trap_point[SlotW-1:0];

  always_comb begin
    point_ok = horizon.valid == trap_in_window;
    if (trap_in_window) begin
      if (horizon.tag != trap_point || count_t'(point_group) > issue_next[point_slot]) begin
        point_ok = 1'b0;
      end
      if (u_trap.u_ctrl.fault_q[point_slot].valid &&
          {u_trap.u_ctrl.fault_q[point_slot].group, u_trap.u_ctrl.fault_q[point_slot].lane} !=
          u_trap.u_ctrl.point_elem_q) begin
        point_ok = 1'b0;
      end
      if (point_lane != '0 && count_t'(point_group) == issue_next[point_slot] &&
          int'(point_group) < Groups &&
          (lanes_q[point_slot][GroupW'(point_group)] & ~({Lanes{1'b1}} << point_lane)) != '0) begin
        point_ok = 1'b0;
      end
      for (int g = 0; g < Groups; g++) begin
        if (g >= int'(point_group) && has_q[point_slot][g] && cleared_q[point_slot][g] &&
            !u_trap.u_ctrl.whole_q[point_slot]) begin
          point_ok = 1'b0;
        end
        if (g < int'(point_group) && !cleared_q[point_slot][g]) point_ok = 1'b0;
        if (!u_trap.u_ctrl.fault_q[point_slot].valid && count_t'(g) < issue_next[point_slot] &&
            !cleared_q[point_slot][g] && !u_trap.u_ctrl.whole_q[point_slot]) begin
          point_ok = 1'b0;
        end
      end
    end else if (trap_point != trap_tail) begin
      point_ok = 1'b0;
    end
  end

  InvariantTrapPoint :
  assert property (@(posedge clk_i) !rst_n || !trap_found || point_ok);

  // Without ABORT requests there is no abort state and no drain
  InvariantTrapAbort :
  assert property (@(posedge clk_i) !rst_n || (Traps && Abort) ||
      (trap_state != 2'd3 && !u_trap.u_ctrl.abort_q && !u_trap.u_ctrl.drain_q));

  // Squashed slots wait in the unit queues of nvp_issue only behind the live
  // ones, and only until the resume or restart flushes them
  logic trap_flushing;

  assign trap_flushing = trap_state == 2'd2 || trap_state == 2'd3 || u_trap.u_ctrl.drain_q;

  for (genvar f = 0; f < NVP_FUS; f++) begin : g_trap_queue
    logic [SlotW:0] read;
    logic [SlotW:0] write;
    logic [Slots-1:0][SlotW-1:0] slots;
    logic ok;

    assign read = u_issue.g_unit[f].u_queue.read_q;
    assign write = u_issue.g_unit[f].u_queue.write_q;
    assign slots = u_issue.g_unit[f].u_queue.slots_q;

    always_comb begin
      logic dead;
      dead = 1'b0;
      ok = 1'b1;
      for (int i = 0; i < Slots; i++) begin
        if ((SlotW + 1)'(i) < (SlotW + 1)'(write - read)) begin
          if (issue_live[slots[SlotW'(read[SlotW-1:0] + SlotW'(i))]]) begin
            if (dead) ok = 1'b0;
          end else begin
            dead = 1'b1;
            if (!trap_flushing) ok = 1'b0;
          end
        end
      end
    end

    InvariantTrapQueue :
    assert property (@(posedge clk_i) !rst_n || ok);
  end

  // A stored fault sits on a lane of a group that has issued, and neither
  // that group nor a later one of the instruction has cleared
  for (genvar j = 0; j < Slots; j++) begin : g_trap_fault
    logic [NVP_GROUP_W-1:0] group;
    logic [NVP_LANE_W-1:0] lane;
    logic ok;

    assign group = u_trap.u_ctrl.fault_q[j].group;
    assign lane = u_trap.u_ctrl.fault_q[j].lane;

    always_comb begin
      ok = int'(group) < Groups && int'(lane) < Lanes && live_q[j] &&
          has_q[j][GroupW'(group)] && issued_q[j][GroupW'(group)] &&
          lanes_q[j][GroupW'(group)][LaneW'(lane)] && !u_trap.u_ctrl.whole_q[j];
      for (int g = 0; g < Groups; g++) begin
        if (g >= int'(group) && has_q[j][g] && cleared_q[j][g]) ok = 1'b0;
      end
    end

    InvariantTrapFault :
    assert property (@(posedge clk_i) !rst_n || !trap_live[j] || !u_trap.u_ctrl.fault_q[j].valid ||
        ok);
  end

  // nvp_trap_ctrl knows a VMVS by its own flag
  logic [Slots-1:0] whole_ok;

  for (genvar j = 0; j < Slots; j++) begin : g_trap_whole
    assign whole_ok[j] = !issue_live[j] || u_trap.u_ctrl.whole_q[j] ==
        (issue_payload[j].uop.unit == NVP_UNIT_PERM &&
         issue_payload[j].uop.func == 5'(NVP_PERM_VMVS));
  end

  InvariantTrapWhole :
  assert property (@(posedge clk_i) !rst_n || &whole_ok);

  // Element numbers of the trap point, the trap record and the resumed
  // instruction name a lane the build has. Until the resumed instruction has
  // issued a group, it waits at the resume element, and it stays in the
  // window until it commits.
  logic [SlotW-1:0] resumed_slot;
  logic [NVP_ELEM_W-1:0] resumed_elem;

  assign resumed_slot = u_trap.u_ctrl.res_tag_q[SlotW-1:0];
  assign resumed_elem = u_trap.u_ctrl.res_elem_q;

  InvariantTrapResume :
  assert property (@(posedge clk_i) !rst_n ||
      (int'(u_trap.u_ctrl.point_elem_q[NVP_LANE_W-1:0]) < Lanes &&
       int'(u_trap.u_ctrl.rec_elem_q[NVP_LANE_W-1:0]) < Lanes &&
       int'(resumed_elem[NVP_LANE_W-1:0]) < Lanes &&
       (!u_trap.u_ctrl.res_live_q || u_trap.u_ctrl.res_disp_q ||
        resumed_elem == u_trap.u_ctrl.rec_elem_q) &&
       (!u_trap.u_ctrl.res_live_q || !u_trap.u_ctrl.res_disp_q ||
        (nvp_tag_t'(u_trap.u_ctrl.res_tag_q - trap_head) < nvp_tag_t'(trap_tail - trap_head) &&
         u_trap.u_ctrl.res_tag_q == rec_tag[resumed_slot] &&
         (issue_started[resumed_slot] ?
              count_t'(resumed_elem[NVP_ELEM_W-1:NVP_LANE_W]) < issue_next[resumed_slot] :
              (issue_next[resumed_slot] == count_t'(resumed_elem[NVP_ELEM_W-1:NVP_LANE_W]) &&
               u_issue.start_lane_q[resumed_slot] == resumed_elem[NVP_LANE_W-1:0]))))));

  // An uncommitted instruction that can trap is known as such to nvp_issue,
  // which stops its requests during an entry
  logic [Slots-1:0] may_trap_ok;

  for (genvar j = 0; j < Slots; j++) begin : g_trap_may_trap
    assign may_trap_ok[j] = !trap_live[j] ||
        u_issue.may_trap_q[j] == entry_may_trap(issue_payload[j]);
  end

  InvariantTrapMayTrap :
  assert property (@(posedge clk_i) !rst_n || &may_trap_ok);

  // Only an instruction that can trap is cut by a squash, and it keeps its
  // record after the squash only until its kept groups have landed, which
  // the resume waits for
  InvariantTrapRemnant :
  assert property (@(posedge clk_i) !rst_n ||
      ((remnant & ~trap_q) == '0 && (remnant == '0 || trap_flushing)));

  // A stored fault is held by the unit that reported it, on a job that
  // stays in the unit until the squash
  logic [NVP_FUS-1:0] unit_fault_held;
  nvp_tag_t [NVP_FUS-1:0] unit_fault_tag;
  logic [NVP_FUS-1:0][Depth-1:0] job_faulted;
  nvp_tag_t [NVP_FUS-1:0][Depth-1:0] job_tag;
  logic [NVP_FUS-1:0][Depth-1:0][NVP_GROUP_W-1:0] job_group;

  for (genvar f = 0; f < NVP_FUS; f++) begin : g_trap_unit
    assign unit_fault_held[f] = g_unit[f].u_unit.fault_held_q;
    assign unit_fault_tag[f] = g_unit[f].u_unit.fault_tag_q;
    for (genvar e = 0; e < Depth; e++) begin : g_job
      assign job_faulted[f][e] = e < int'(g_unit[f].u_unit.count_q) &&
          g_unit[f].u_unit.job_q[e].fault && !g_unit[f].u_unit.job_q[e].checked;
      assign job_tag[f][e] = g_unit[f].u_unit.job_q[e].tag;
      assign job_group[f][e] = g_unit[f].u_unit.job_q[e].group;
    end
  end

  logic [Slots-1:0] fault_held;

  always_comb begin
    for (int j = 0; j < Slots; j++) begin
      fault_held[j] = 1'b0;
      for (int f = 0; f < NVP_FUS; f++) begin
        if (unit_port(issue_payload[j]) == f && unit_fault_held[f] &&
            unit_fault_tag[f] == rec_tag[j]) begin
          for (int e = 0; e < Depth; e++) begin
            if (job_faulted[f][e] && job_tag[f][e] == rec_tag[j] &&
                job_group[f][e] == u_trap.u_ctrl.fault_q[j].group) begin
              fault_held[j] = 1'b1;
            end
          end
        end
      end
      if (!trap_live[j] || !u_trap.u_ctrl.fault_q[j].valid) fault_held[j] = 1'b1;
    end
  end

  InvariantTrapFaultHeld :
  assert property (@(posedge clk_i) !rst_n || &fault_held);

  // An instruction that can trap clears its groups in order
  logic [Slots-1:0] clear_order_ok;

  always_comb begin
    for (int j = 0; j < Slots; j++) begin
      clear_order_ok[j] = 1'b1;
      for (int g = 0; g < Groups; g++) begin
        for (int h = g + 1; h < Groups; h++) begin
          if (live_q[j] && trap_q[j] && has_q[j][g] && has_q[j][h] && !cleared_q[j][g] &&
              cleared_q[j][h]) begin
            clear_order_ok[j] = 1'b0;
          end
        end
      end
    end
  end

  InvariantTrapClearOrder :
  assert property (@(posedge clk_i) !rst_n || &clear_order_ok);

  // A unit holds a fault for the job that reported it, no job ahead of that
  // one still waits to clear, and nvp_trap_ctrl has stored the fault
  for (genvar f = 0; f < NVP_FUS; f++) begin : g_trap_unit_fault
    logic ok;

    always_comb begin
      logic waiting;
      logic found;
      waiting = 1'b0;
      found = 1'b0;
      ok = 1'b1;
      for (int e = 0; e < Depth; e++) begin
        if (e < int'(g_unit[f].u_unit.count_q)) begin
          if (g_unit[f].u_unit.job_q[e].fault) begin
            found = 1'b1;
            if (!unit_fault_held[f] || unit_fault_tag[f] != job_tag[f][e] || waiting ||
                !g_unit[f].u_unit.job_q[e].check || g_unit[f].u_unit.job_q[e].checked ||
                !u_trap.u_ctrl.fault_q[job_tag[f][e][SlotW-1:0]].valid ||
                u_trap.u_ctrl.fault_q[job_tag[f][e][SlotW-1:0]].group != job_group[f][e]) begin
              ok = 1'b0;
            end
          end
          if (g_unit[f].u_unit.job_q[e].check && !g_unit[f].u_unit.job_q[e].checked) begin
            waiting = 1'b1;
          end
        end
      end
      if (unit_fault_held[f] && !found) ok = 1'b0;
    end

    InvariantTrapUnitFault :
    assert property (@(posedge clk_i) !rst_n || ok);
  end

  // Nothing younger than the horizon has been written or has landed, so a
  // squash at the horizon finds nothing to take back
  logic [Slots-1:0] landed_ok;

  for (genvar j = 0; j < Slots; j++) begin : g_landed_check
    assign landed_ok[j] = !live_q[j] || !horizon.valid || !nvp_older(horizon.tag, rec_tag[j]) ||
        (landed_q[j] == '0 && written_q[j] == '0);
  end

  InvariantLandedBehindHorizon :
  assert property (@(posedge clk_i) !rst_n || &landed_ok);

  // Every group a record has keeps at least one lane
  logic [Slots-1:0] lanes_ok;

  always_comb begin
    for (int j = 0; j < Slots; j++) begin
      lanes_ok[j] = 1'b1;
      for (int g = 0; g < Groups; g++) begin
        if (live_q[j] && has_q[j][g] && lanes_q[j][g] == '0) lanes_ok[j] = 1'b0;
      end
    end
  end

  InvariantRecordLanes :
  assert property (@(posedge clk_i) !rst_n || &lanes_ok);

  // Reach
  // Corners that a bounded proof has to be deep enough to reach. A tag wrap is
  // counted only when the new tag follows the previous one, because the
  // dispatch after a squash also takes a lower tag.
  nvp_tag_t last_tag_q;
  logic dispatched_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      last_tag_q   <= '0;
      dispatched_q <= 1'b0;
    end else if (disp_fire) begin
      last_tag_q   <= dispatched.tag;
      dispatched_q <= 1'b1;
    end
  end

  CoverFullWindow :
  cover property (@(posedge clk_i) rst_n &&
      nvp_tag_t'(issue_tail - issue_head) == nvp_tag_t'(Slots));
  CoverTagWrap :
  cover property (@(posedge clk_i) rst_n && disp_fire && dispatched_q &&
      dispatched.tag < last_tag_q && dispatched.tag == last_tag_q + 1'b1);
  CoverSquash :
  cover property (@(posedge clk_i) rst_n && squash.valid);
  CoverResumeDispatch :
  cover property (@(posedge clk_i) rst_n && disp_fire && resume_next_q);

  // Collisions
  // Two units want one bank in the same cycle, and a read takes a group that
  // an older instruction has written while it still owes its other group.
  logic [NVP_BANKS-1:0] bank_shared;
  logic [NVP_BANKS-1:0] chained;

  for (genvar b = 0; b < NVP_BANKS; b++) begin : g_collide
    assign bank_shared[b] = read_en[b] && $countones(u_vrf.u_read.candidate[b]) > 1;

    always_comb begin
      chained[b] = 1'b0;
      for (int f = 0; f < NVP_FUS; f++) begin
        for (int j = 0; j < Slots; j++) begin
          for (int d = 0; d < 2; d++) begin
            if (read_win[b][f] && live_q[j] && nvp_older(rec_tag[j], rdreq[f].grp.tag) &&
                dest_q[j][d] && vd_q[j] + reg_t'(d) == g_read[b].read_reg &&
                written_q[j][d][g_read[b].read_group[GroupW-1:0]] &&
                (has_q[j] & ~written_q[j][d]) != '0) begin
              chained[b] = 1'b1;
            end
          end
        end
      end
    end
  end

  CoverBankShared :
  cover property (@(posedge clk_i) rst_n && bank_shared != '0);
  CoverChain :
  cover property (@(posedge clk_i) rst_n && chained != '0);

endmodule
