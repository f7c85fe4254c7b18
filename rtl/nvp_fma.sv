// binary32 unit: fused multiply-add, add, multiply, compare, min, max and Q31 conversions
//
// Each accepted group moves through six register stages (OP, UN, M1, M2, AD,
// NM) that advance independently, so a bubble closes up behind a stall.
// Rounding happens on the way into WR, a queue of three entries whose head
// waits for the horizon and the register file grant. An instruction that may
// trap clears each group as it enters WR, with a fault on its lowest lane that
// raises an enabled overflow or invalid. Three entries cover the two cycles a
// clear takes to reach the horizon, so such an instruction keeps full rate.
`include "nvp_assert.svh"

module nvp_fma
  import nvp_pkg::*;
  import nvp_fma_pkg::*;
#(
    parameter int unsigned Lanes = NVP_LANES
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample rst_ni in their disable clause, which Verilator
    // counts as a synchronous use beside the asynchronous reset.
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // operands
    input  logic                               opnd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields that binary32 instructions use are read from the group.
    input  nvp_group_t                         opnd_grp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ 2:0][Lanes-1:0][31:0] opnd_data_i,
    input  logic       [31:0]                  opnd_elem_i,
    output logic                               opnd_ready_o,

    // register file write
    output nvp_wrreq_t                   wrreq_o,
    output logic       [Lanes-1:0][31:0] wr_data_o,
    input  logic                         wr_gnt_i,

    input  nvp_horizon_t       horizon_i,
    input  nvp_squash_t        squash_i,
    output nvp_clear_t         clear_o,
    output nvp_done_t          done_o,
    output logic         [3:0] flags_set_o,
    output logic               busy_o
);

  typedef struct packed {
    nvp_tag_t               tag;
    logic [NVP_GROUP_W-1:0] group;
    logic                   last;
    logic [Lanes-1:0]       mask;
    logic [Lanes-1:0]       suppress;
    nvp_fma_e               func;
    nvp_frm_e               frm;
    logic                   ftz;
    logic                   trap_ovf;
    logic                   trap_inv;
    logic [NVP_VREG_W-1:0]  vd;
  } ctl_t;

  localparam int unsigned Stages = 6;
  localparam int unsigned OP = 0;
  localparam int unsigned UN = 1;
  localparam int unsigned M1 = 2;
  localparam int unsigned M2 = 3;
  localparam int unsigned AD = 4;
  localparam int unsigned NM = 5;
  localparam int unsigned WrDepth = 3;

  /* verilator lint_off UNUSEDSIGNAL */
  // The uop carries fields of every unit, and only the binary32 ones are used.
  nvp_uop_t                                           uop;
  /* verilator lint_on UNUSEDSIGNAL */
  ctl_t                                               decoded;

  logic           [          31:0]                    elem_q;
  logic           [          31:0]                    elem_value;
  logic           [     Lanes-1:0][       31:0]       b_operand;

  // stage state
  logic                                               skid_valid_q;
  ctl_t                                               skid_q;
  logic           [    Stages-1:0]                    valid_q;
  ctl_t           [    Stages-1:0]                    ctl_q;
  ctl_t           [    Stages-1:0]                    ctl_in;
  logic           [    Stages-1:0]                    load;
  logic           [    Stages-1:0]                    leave;
  logic                                               wr_push;
  logic           [    Stages-1:0]                    keep;
  ctl_t           [    Stages-1:0]                    squashed;
  ctl_t                                               skid_squashed;
  ctl_t                                               decoded_squashed;
  logic                                               wr_leave;

  // WR queue
  logic           [   WrDepth-1:0]                    wr_valid_q;
  ctl_t           [   WrDepth-1:0]                    wr_q;
  ctl_t           [   WrDepth-1:0]                    wr_squashed;
  ctl_t           [   WrDepth-1:0]                    wr_in;
  ctl_t           [   WrDepth-1:0]                    wr_next;
  logic           [   WrDepth-1:0]                    wr_tail;
  logic           [   WrDepth-1:0]                    wr_from_next;
  logic           [   WrDepth-1:0]                    wr_load;
  logic           [   WrDepth-1:0]                    wr_shifted;
  logic           [   WrDepth-1:0]                    wr_valid_d;
  logic           [   WrDepth-1:0]                    wr_arrival;
  logic           [   WrDepth-1:0]                    wr_survives;
  logic           [   WrDepth-1:0]                    wr_fresh_q;
  logic                                               allowed_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The trap check reads only the tag, group, lanes and trap enables.
  ctl_t                                               fresh;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               fresh_valid;
  logic                                               fault_held_q;
  nvp_tag_t                                           fault_tag_q;

  // stage enables
  logic                                               accept;
  logic                                               skid_load;
  logic                                               op_free;

  // lane results
  logic           [     Lanes-1:0][WrDepth-1:0][31:0] result;
  nvp_fma_flags_t [     Lanes-1:0][WrDepth-1:0]       flags;
  nvp_fma_flags_t [     Lanes-1:0]                    fresh_flags;
  logic           [     Lanes-1:0]                    excepting;
  logic                                               fault;
  logic           [NVP_LANE_W-1:0]                    fault_lane;
  nvp_fma_flags_t                                     group_flags;

  logic           [           3:0]                    flags_set_q;
  nvp_done_t                                          done_q;

  if (Lanes > NVP_LANES) begin : g_bad_lanes
    $error("nvp_fma: Lanes is larger than the group mask");
  end

  // Squash keeps the surviving lanes of a group. The trapping instruction is
  // replayed from its trap point, so its trap group loses its last flag and
  // never reports done.
  function automatic ctl_t squash_ctl(ctl_t ctl, nvp_squash_t squash);
    ctl_t survivor;
    survivor = ctl;
    survivor.mask = Lanes'(nvp_squash_mask(squash, ctl.tag, ctl.group, NVP_LANES'(ctl.mask)));
    if (squash.valid && ctl.tag == squash.tag && ctl.group >= squash.group) begin
      survivor.last = 1'b0;
    end
    return survivor;
  endfunction

  // decode
  assign uop = opnd_grp_i.disp.uop;

  always_comb begin
    decoded.tag = opnd_grp_i.tag;
    decoded.group = opnd_grp_i.group;
    decoded.last = opnd_grp_i.last;
    decoded.mask = opnd_grp_i.mask[Lanes-1:0];
    decoded.suppress = '0;
    if (opnd_grp_i.disp.resume.resumed && opnd_grp_i.disp.resume.suppress_fp &&
        opnd_grp_i.disp.resume.elem[NVP_ELEM_W-1:NVP_LANE_W] == opnd_grp_i.group) begin
      decoded.suppress[opnd_grp_i.disp.resume.elem[NVP_LANE_W-1:0]] = 1'b1;
    end
    decoded.func = nvp_fma_e'(uop.func);
    decoded.frm = uop.rnd_en ? nvp_frm_e'(uop.rnd) : opnd_grp_i.disp.mode.frm;
    decoded.ftz = opnd_grp_i.disp.mode.ftz;
    decoded.trap_ovf = opnd_grp_i.disp.mode.trap_ovf;
    decoded.trap_inv = opnd_grp_i.disp.mode.trap_inv;
    decoded.vd = uop.vd;
  end

  // second operand
  // The element operand comes with the first group only and is kept for the
  // later groups of the same instruction.
  always_ff @(posedge clk_i) begin
    if (accept && opnd_grp_i.first && (uop.src == NVP_SRC_ELEM)) begin
      elem_q <= opnd_elem_i;
    end
  end

  assign elem_value = opnd_grp_i.first ? opnd_elem_i : elem_q;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      unique case (uop.src)
        NVP_SRC_SCAL: b_operand[lane] = uop.scalar0;
        NVP_SRC_ELEM: b_operand[lane] = elem_value;
        default:      b_operand[lane] = opnd_data_i[1][lane];
      endcase
    end
  end

  // stage moves
  // A stage loads when the one after it is empty or moving on. The WR head
  // leaves once the horizon allowed its write a cycle earlier and the grant
  // comes, so the chain starts at wr_gnt_i and ends at the skid register.
  assign wr_leave = wr_valid_q[0] && allowed_q && wr_gnt_i;
  assign wr_push  = valid_q[NM] && (!wr_valid_q[WrDepth-1] || wr_leave);
  assign load[NM] = valid_q[AD] && (!valid_q[NM] || wr_push);
  for (genvar stage = UN; stage < NM; stage++) begin : g_load
    assign load[stage] = valid_q[stage-1] && (!valid_q[stage] || load[stage+1]);
  end
  assign op_free = !valid_q[OP] || load[UN];
  assign leave = {wr_push, load[NM:UN]};

  // skid register
  // A group accepted while OP cannot move waits here, and ready drops until
  // OP has taken it.
  assign opnd_ready_o = !skid_valid_q;
  assign accept = opnd_valid_i && opnd_ready_o;
  assign skid_load = accept && !op_free;
  assign load[OP] = (skid_valid_q || opnd_valid_i) && op_free;

  assign decoded_squashed = squash_ctl(decoded, squash_i);
  assign skid_squashed = squash_ctl(skid_q, squash_i);
  assign ctl_in[OP] = skid_valid_q ? skid_squashed : decoded_squashed;
  for (genvar stage = 0; stage < Stages; stage++) begin : g_squash
    assign squashed[stage] = squash_ctl(ctl_q[stage], squash_i);
    assign keep[stage] = squashed[stage].mask != '0;
    if (stage > 0) begin : g_in
      assign ctl_in[stage] = squashed[stage-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      skid_q <= '0;
    end else begin
      if (skid_load) begin
        skid_valid_q <= decoded_squashed.mask != '0;
        skid_q <= decoded_squashed;
      end else if (op_free) begin
        skid_valid_q <= 1'b0;
      end else begin
        skid_valid_q <= skid_valid_q && (skid_squashed.mask != '0);
        skid_q <= skid_squashed;
      end
    end
  end

  // stage control
  // A group whose lanes are all squashed becomes a bubble in place.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ctl_q   <= '0;
    end else begin
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        if (load[stage]) begin
          valid_q[stage] <= ctl_in[stage].mask != '0;
          ctl_q[stage]   <= ctl_in[stage];
        end else if (leave[stage]) begin
          valid_q[stage] <= 1'b0;
        end else begin
          valid_q[stage] <= valid_q[stage] && keep[stage];
          ctl_q[stage]   <= squashed[stage];
        end
      end
    end
  end

  // WR queue
  // Entries fill from the head, and each takes the next entry's group while
  // that one is valid and the rounded group from NM otherwise. A squash only
  // ever drops the youngest groups, so the valid entries stay packed.
  for (genvar slot = 0; slot < WrDepth; slot++) begin : g_wr_squash
    assign wr_squashed[slot] = squash_ctl(wr_q[slot], squash_i);
  end
  assign wr_tail = ~wr_valid_q & {wr_valid_q[WrDepth-2:0], 1'b1};
  assign wr_from_next = wr_valid_q >> 1;
  assign wr_load = (wr_valid_q & {WrDepth{wr_leave}}) | (wr_tail & {WrDepth{wr_push}});
  assign wr_shifted = wr_leave ? wr_from_next : wr_valid_q;
  assign wr_valid_d = wr_push ? {wr_shifted[WrDepth-2:0], 1'b1} : wr_shifted;

  for (genvar slot = 0; slot < WrDepth - 1; slot++) begin : g_wr_in
    assign wr_in[slot] = wr_from_next[slot] ? wr_squashed[slot+1] : squashed[NM];
  end
  assign wr_in[WrDepth-1] = squashed[NM];

  always_comb begin
    for (int unsigned slot = 0; slot < WrDepth; slot++) begin
      wr_next[slot] = wr_load[slot] ? wr_in[slot] : wr_squashed[slot];
      wr_survives[slot] = wr_next[slot].mask != '0;
      wr_arrival[slot] = wr_load[slot] && wr_valid_d[slot] && !wr_from_next[slot];
    end
  end

  // The head writes on a horizon seen one cycle earlier. That is safe because
  // the horizon never moves back over a group it has let through.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= '0;
      wr_q <= '0;
      wr_fresh_q <= '0;
      allowed_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_valid_d & wr_survives;
      wr_q <= wr_next;
      wr_fresh_q <= wr_arrival & wr_survives;
      allowed_q <= nvp_may_write(
          horizon_i, wr_next[0].tag, wr_next[0].group
      ) && wr_valid_d[0] && wr_survives[0];
    end
  end

  // lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    nvp_fma_lane #(
        .WrDepth(WrDepth)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .skid_load_i   (skid_load),
        .skid_take_i   (skid_valid_q),
        .op_load_i     (load[OP]),
        .a_i           (opnd_data_i[0][lane]),
        .b_i           (b_operand[lane]),
        .c_i           (opnd_data_i[2][lane]),
        .un_load_i     (load[UN]),
        .un_func_i     (ctl_q[OP].func),
        .un_ftz_i      (ctl_q[OP].ftz),
        .un_frm_i      (ctl_q[OP].frm),
        .m1_load_i     (load[M1]),
        .m2_load_i     (load[M2]),
        .ad_load_i     (load[AD]),
        .ad_frm_i      (ctl_q[M2].frm),
        .nm_load_i     (load[NM]),
        .wr_load_i     (wr_load),
        .wr_from_next_i(wr_from_next[WrDepth-2:0]),
        .wr_frm_i      (ctl_q[NM].frm),
        .wr_ftz_i      (ctl_q[NM].ftz),
        .result_o      (result[lane]),
        .flags_o       (flags[lane])
    );
  end

  // trap check
  // A group reports its clear in its first cycle in WR. A lane faults when it
  // raises an enabled overflow or invalid, unless it is the resumed element
  // that has already trapped once. After a fault the later groups of the same
  // instruction report nothing, because the squash will remove them.
  always_comb begin
    fresh = '0;
    fresh_valid = 1'b0;
    fresh_flags = '0;
    for (int unsigned slot = 0; slot < WrDepth; slot++) begin
      if (wr_fresh_q[slot]) begin
        fresh = wr_q[slot];
        fresh_valid = wr_valid_q[slot];
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          fresh_flags[lane] = flags[lane][slot];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      excepting[lane] = fresh.mask[lane] && !fresh.suppress[lane] &&
          ((fresh.trap_ovf && fresh_flags[lane].overflow) ||
           (fresh.trap_inv && fresh_flags[lane].invalid));
    end
  end

  always_comb begin
    fault = 1'b0;
    fault_lane = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (excepting[lane]) begin
        fault = 1'b1;
        fault_lane = NVP_LANE_W'(lane);
      end
    end
  end

  always_comb begin
    clear_o = '0;
    clear_o.valid = fresh_valid && (fresh.trap_ovf || fresh.trap_inv) &&
        !(fault_held_q && fresh.tag == fault_tag_q);
    clear_o.tag = fresh.tag;
    clear_o.group = fresh.group;
    clear_o.fault = fault;
    clear_o.cause = fault ? NVP_CAUSE_FP : NVP_CAUSE_NONE;
    clear_o.detail = NVP_FAULT_NONE;
    clear_o.lane = fault_lane;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_held_q <= 1'b0;
      fault_tag_q  <= '0;
    end else if (squash_i.valid) begin
      fault_held_q <= 1'b0;
    end else if (clear_o.valid && clear_o.fault) begin
      fault_held_q <= 1'b1;
      fault_tag_q  <= clear_o.tag;
    end
  end

  // register write
  always_comb begin
    wrreq_o = '0;
    wrreq_o.valid = wr_valid_q[0] && allowed_q;
    wrreq_o.tag = wr_q[0].tag;
    wrreq_o.vreg = wr_q[0].vd;
    wrreq_o.group = wr_q[0].group;
    wrreq_o.mask[Lanes-1:0] = wr_q[0].mask;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      wr_data_o[lane] = result[lane][0];
    end
  end

  // done and sticky flags
  always_comb begin
    group_flags = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (wr_q[0].mask[lane]) begin
        group_flags = group_flags | flags[lane][0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      flags_set_q <= '0;
    end else begin
      done_q.valid <= wr_leave && wr_q[0].last;
      done_q.tag   <= wr_q[0].tag;
      flags_set_q  <= wr_leave ? group_flags : '0;
    end
  end

  assign done_o = done_q;
  assign flags_set_o = flags_set_q;
  assign busy_o = skid_valid_q || (|valid_q) || (|wr_valid_q) || done_q.valid ||
                  (flags_set_q != '0);

  // handshakes
  `NVP_ASSERT_KNOWN(OpndValidKnown, opnd_valid_i)
  `NVP_ASSERT_KNOWN(WrGntKnown, wr_gnt_i)
  `NVP_ASSERT_KNOWN(SquashValidKnown, squash_i.valid)
  `NVP_ASSERT(OpndIsFma, !opnd_valid_i || (uop.unit == NVP_UNIT_FMA))
  `NVP_ASSERT(OpndFuncKnown, !opnd_valid_i || (uop.func <= 5'(NVP_FMA_VQCVTF)))
  `NVP_ASSERT(OpndSrcDefined, !opnd_valid_i || (uop.src != 2'd3))
  `NVP_ASSERT(OpndWritesVd, !opnd_valid_i || uop.wr_vd)
  `NVP_ASSERT(WrReqStable,
              (wrreq_o.valid && !wr_gnt_i && !squash_i.valid) |=> (wrreq_o.valid && $stable
              (wrreq_o) && $stable(wr_data_o)))
  `NVP_ASSERT(WrReqAllowed, !wrreq_o.valid || nvp_may_write(horizon_i, wrreq_o.tag, wrreq_o.group))
  `NVP_ASSERT(GntOnlyOnRequest, !wr_gnt_i || wrreq_o.valid)
  `NVP_ASSERT(SkidNoOverwrite, !(skid_load && skid_valid_q))
  `NVP_ASSERT(SkidStable,
              (skid_valid_q && !op_free && !squash_i.valid) |=> (skid_valid_q && $stable(skid_q)))

  // WR queue
`ifndef SYNTHESIS
  logic wr_lanes_missing;
  always_comb begin
    wr_lanes_missing = 1'b0;
    for (int unsigned slot = 0; slot < WrDepth; slot++) begin
      wr_lanes_missing = wr_lanes_missing || (wr_valid_q[slot] && wr_q[slot].mask == '0);
    end
  end
`endif

  `NVP_ASSERT(WrNoOverflow, !(wr_push && wr_valid_q[WrDepth-1] && !wr_leave))
  `NVP_ASSERT(WrValidPacked, (wr_valid_q & (wr_valid_q + WrDepth'(1))) == '0)
  `NVP_ASSERT(WrOneFresh, $onehot0(wr_fresh_q))
  `NVP_ASSERT(WrHeadHeld,
              (wr_valid_q[0] && !wr_leave && !squash_i.valid) |=> (wr_valid_q[0] && $stable
              (wr_q[0])))

  // pipeline invariants
  `NVP_ASSERT(WrHasLanes, !wr_lanes_missing)
  `NVP_ASSERT(ClearOnlyWhenTrapping, !clear_o.valid || fresh.trap_ovf || fresh.trap_inv)
  `NVP_ASSERT(TrapWriteAfterClear,
              !(wrreq_o.valid && wr_fresh_q[0] && (wr_q[0].trap_ovf || wr_q[0].trap_inv)))
  `NVP_ASSERT(SquashSparesWrite, !(wr_leave && squash_i.valid) || (nvp_squash_mask(
              squash_i, wrreq_o.tag, wrreq_o.group, wrreq_o.mask) == wrreq_o.mask))
  `NVP_ASSERT(DoneAfterLeave, !done_q.valid || $past(wr_leave))
  `NVP_ASSERT(BusyWhileValid, !((|valid_q) || (|wr_valid_q)) || busy_o)

  `NVP_COVER(HorizonWait, wr_valid_q[0] && !allowed_q)
  `NVP_COVER(WrQueueFull, &wr_valid_q)
  `NVP_COVER(GrantStall, wrreq_o.valid && !wr_gnt_i)
  `NVP_COVER(SkidUsed, skid_load)
  `NVP_COVER(FaultCleared, clear_o.valid && clear_o.fault)

  `NVP_COVER(SquashInFlight, squash_i.valid && ((|valid_q) || (|wr_valid_q)))

endmodule
