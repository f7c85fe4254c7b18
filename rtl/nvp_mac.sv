// Fixed-point unit: Q31 and Q15-pair multiply-accumulate, add, shift, compare and logic
//
// Each accepted group moves through five register stages (OP, M1, M2, AC, RS)
// that advance independently, so a bubble closes up behind a stall. M2 is a
// short queue whose head waits until the horizon lets it write, while the
// groups behind it keep coming, and RS holds its register write until the
// grant. Since the accumulator is read, updated and written in the AC stage,
// back-to-back groups see each other's results without forwarding.
`include "nvp_assert.svh"

module nvp_mac
  import nvp_pkg::*;
  import nvp_mac_pkg::*;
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
    // Only the fields that fixed-point instructions use are read from the group.
    input  nvp_group_t                         opnd_grp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ 2:0][Lanes-1:0][31:0] opnd_data_i,
    input  logic       [31:0]                  opnd_elem_i,
    output logic                               opnd_ready_o,

    // register file write
    output nvp_wrreq_t                   wrreq_o,
    output logic       [Lanes-1:0][31:0] wr_data_o,
    input  logic                         wr_gnt_i,

    input  nvp_horizon_t horizon_i,
    input  nvp_squash_t  squash_i,
    output nvp_done_t    done_o,
    output logic         sat_set_o,
    output logic         busy_o
);

  typedef struct packed {
    nvp_tag_t                   tag;
    logic [NVP_GROUP_W-1:0]     group;
    logic                       last;
    logic [Lanes-1:0]           mask;
    nvp_mac_e                   func;
    logic                       q15;
    nvp_rnd_e                   rnd;
    logic                       sat;
    logic [NVP_MAC_SHIFT_W-1:0] shift;
    logic [NVP_ACC_IDX_W-1:0]   entry;
    logic                       multiply;
    logic                       acc_write;
    logic                       reg_write;
    logic [NVP_VREG_W-1:0]      vd;
  } ctl_t;

  // Five entries in M2 let a horizon hold of up to four cycles pass at full
  // rate without dropping opnd_ready_o.
  localparam int unsigned M2Depth = 5;

  /* verilator lint_off UNUSEDSIGNAL */
  // The uop carries fields of every unit, and only the fixed-point ones are used.
  nvp_uop_t                                uop;
  /* verilator lint_on UNUSEDSIGNAL */
  ctl_t                                    decoded;
  logic                                    accumulate;
  logic                                    readout;
  logic        [NVP_READOUT_SHIFT_W-1:0]   readout_shift;

  logic        [               31:0]       elem_q;
  logic        [               31:0]       elem_value;
  logic        [          Lanes-1:0][31:0] b_operand;

  // stage state
  logic                                    skid_valid_q;
  ctl_t                                    skid_q;
  logic                                    op_valid_q;
  logic                                    m1_valid_q;
  logic        [        M2Depth-1:0]       m2_valid_q;
  logic        [        M2Depth-1:0]       m2_read_q;
  logic        [        M2Depth-1:0]       m2_write_q;
  logic                                    ac_valid_q;
  logic                                    rs_valid_q;
  ctl_t                                    op_q;
  ctl_t                                    m1_q;
  ctl_t                                    m2_q          [M2Depth];
  ctl_t                                    m2_head;
  ctl_t                                    ac_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The RS stage reads only the write and done fields of its control word.
  ctl_t                                    rs_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // stage enables
  logic                                    accept;
  logic                                    skid_load;
  logic                                    op_free;
  logic                                    op_load;
  logic                                    m1_load;
  logic                                    m2_push;
  logic                                    m2_pop;
  logic                                    m2_head_valid;
  logic                                    m2_full;
  logic        [        M2Depth-1:0]       m2_load;
  logic        [        M2Depth-1:0]       m2_kept;
  logic        [        M2Depth-1:0]       m2_end;
  logic                                    ac_load;
  nvp_mac_m1_t                             m1_ctl;
  nvp_mac_ac_t                             ac_ctl;
  nvp_mac_rs_t                             rs_ctl;
  logic                                    rs_load;
  logic                                    rs_leave;
  logic                                    may_write;

  logic        [          Lanes-1:0]       saturated;
  logic                                    sat_set_q;
  nvp_done_t                               done_q;

  if (Lanes > NVP_LANES) begin : g_bad_lanes
    $error("nvp_mac: Lanes is larger than the group mask");
  end

  // decode
  assign uop = opnd_grp_i.disp.uop;
  assign accumulate = uop.func inside {NVP_MAC_VMAC, NVP_MAC_VMSU, NVP_MAC_VMACS,
                                       NVP_MAC_VMACR, NVP_MAC_VMSUR};
  assign readout = (accumulate && uop.wb) || (uop.func inside {NVP_MAC_VMUL, NVP_MAC_VRDACC});
  assign readout_shift = nvp_readout_shift(uop.q15, uop.shift);

  always_comb begin
    decoded.tag = opnd_grp_i.tag;
    decoded.group = opnd_grp_i.group;
    decoded.last = opnd_grp_i.last;
    decoded.mask = opnd_grp_i.mask[Lanes-1:0];
    decoded.func = nvp_mac_e'(uop.func);
    decoded.q15 = uop.q15;
    decoded.rnd = uop.rnd_en ? uop.rnd : opnd_grp_i.disp.mode.rnd;
    decoded.sat = uop.sat_en ? uop.sat : opnd_grp_i.disp.mode.sat;
    decoded.shift = readout ? readout_shift[NVP_MAC_SHIFT_W-1:0] : '0;
    decoded.entry = uop.acc + NVP_ACC_IDX_W'(opnd_grp_i.group);
    decoded.multiply = accumulate || (uop.func inside {NVP_MAC_VMUL, NVP_MAC_VSHL});
    decoded.acc_write = accumulate;
    decoded.reg_write = !accumulate || uop.wb;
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

  // Lanes that survive a squash, per stage
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tag, group and mask of a control word decide
  function automatic logic [Lanes-1:0] survive(ctl_t ctl);
    return Lanes'(nvp_squash_mask(squash_i, ctl.tag, ctl.group, NVP_LANES'(ctl.mask)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [Lanes-1:0] skid_keep;
  logic [Lanes-1:0] op_keep;
  logic [Lanes-1:0] m1_keep;
  logic [M2Depth-1:0][Lanes-1:0] m2_keep;

  always_comb begin
    skid_keep = survive(skid_q);
    op_keep   = survive(op_q);
    m1_keep   = survive(m1_q);
    for (int unsigned slot = 0; slot < M2Depth; slot++) begin
      m2_keep[slot] = survive(m2_q[slot]);
    end
  end

  // stage moves
  // A stage loads when the one after it is empty or moving on. The chain
  // starts at wr_gnt_i and horizon_i, so it ends at the skid register and
  // never reaches opnd_ready_o, which the register file uses for its grants.
  assign may_write = nvp_may_write(horizon_i, m2_head.tag, m2_head.group);
  assign rs_leave = rs_valid_q && (!rs_q.reg_write || wr_gnt_i);
  assign rs_load = ac_valid_q && (!rs_valid_q || rs_leave);
  // In a squash cycle the stages up to M2 stand still, so that the squash
  // can cut their groups in place. AC and RS only hold groups past the horizon.
  assign ac_load = m2_head_valid && may_write && (!ac_valid_q || rs_load) && !squash_i.valid;
  assign m2_pop = ac_load;
  assign m2_push = m1_valid_q && (!m2_full || m2_pop) && !squash_i.valid;
  assign m1_load = op_valid_q && (!m1_valid_q || m2_push) && !squash_i.valid;
  assign op_free = (!op_valid_q || m1_load) && !squash_i.valid;

  // skid register
  // A group accepted while OP cannot move waits here, and ready drops until
  // OP has taken it.
  assign opnd_ready_o = !skid_valid_q && !squash_i.valid;
  assign accept = opnd_valid_i && opnd_ready_o;
  assign skid_load = accept && !op_free;
  assign op_load = (skid_valid_q || opnd_valid_i) && op_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      skid_q <= '0;
    end else begin
      if (skid_load) begin
        skid_valid_q <= 1'b1;
        skid_q <= decoded;
      end else if (op_free) begin
        skid_valid_q <= 1'b0;
      end else if (squash_i.valid) begin
        skid_valid_q <= skid_valid_q && (skid_keep != '0);
        skid_q.mask  <= skid_keep;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      m1_valid_q <= 1'b0;
      m2_valid_q <= '0;
      m2_read_q  <= M2Depth'(1);
      m2_write_q <= M2Depth'(1);
      ac_valid_q <= 1'b0;
      rs_valid_q <= 1'b0;
    end else begin
      if (op_load || m1_load) begin
        op_valid_q <= op_load;
      end
      if (m1_load || m2_push) begin
        m1_valid_q <= m1_load;
      end
      if (m2_pop) begin
        m2_read_q <= {m2_read_q[M2Depth-2:0], m2_read_q[M2Depth-1]};
      end
      if (m2_push) begin
        m2_write_q <= {m2_write_q[M2Depth-2:0], m2_write_q[M2Depth-1]};
      end
      m2_valid_q <= (m2_valid_q & ~(m2_read_q &{M2Depth{m2_pop}})) | m2_load;
      if (ac_load || rs_load) begin
        ac_valid_q <= ac_load;
      end
      if (rs_load || rs_leave) begin
        rs_valid_q <= rs_load;
      end
      if (squash_i.valid) begin
        if (op_keep == '0) op_valid_q <= 1'b0;
        if (m1_keep == '0) m1_valid_q <= 1'b0;
        m2_valid_q <= m2_kept;
        m2_write_q <= (m2_end != '0) ? m2_end : m2_read_q;
      end
    end
  end

  // stage control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
      m1_q <= '0;
      for (int unsigned slot = 0; slot < M2Depth; slot++) begin
        m2_q[slot] <= '0;
      end
      ac_q <= '0;
      rs_q <= '0;
    end else begin
      if (op_load) begin
        op_q <= skid_valid_q ? skid_q : decoded;
      end
      if (m1_load) begin
        m1_q <= op_q;
      end
      for (int unsigned slot = 0; slot < M2Depth; slot++) begin
        if (m2_load[slot]) begin
          m2_q[slot] <= m1_q;
        end
      end
      if (ac_load) begin
        ac_q <= m2_head;
      end
      if (rs_load) begin
        rs_q <= ac_q;
      end
      if (squash_i.valid) begin
        op_q.mask <= op_keep;
        m1_q.mask <= m1_keep;
        for (int unsigned slot = 0; slot < M2Depth; slot++) begin
          m2_q[slot].mask <= m2_keep[slot];
        end
      end
    end
  end

  // M2 queue
  // A ring of entries with one-hot read and write pointers. Entries load
  // from M1 only, and the head reaches AC through one AND-OR select, which
  // keeps horizon_i on the load enables only. A push is allowed into the
  // slot that the head leaves in the same cycle.
  assign m2_full = &m2_valid_q;
  assign m2_load = m2_write_q & {M2Depth{m2_push}};
  assign m2_head_valid = |(m2_valid_q & m2_read_q);

  always_comb begin
    m2_head = '0;
    for (int unsigned slot = 0; slot < M2Depth; slot++) begin
      m2_head = m2_head | (m2_q[slot] & {$bits(ctl_t) {m2_read_q[slot]}});
    end
  end

  // A squash keeps the oldest groups, so the surviving entries still run
  // from the read pointer, and the write pointer moves back behind the last.
  always_comb begin
    for (int unsigned slot = 0; slot < M2Depth; slot++) begin
      m2_kept[slot] = m2_valid_q[slot] && (m2_keep[slot] != '0);
    end
    for (int unsigned slot = 0; slot < M2Depth; slot++) begin
      m2_end[slot] = m2_kept[(slot+M2Depth-1)%M2Depth] && !m2_kept[slot];
    end
  end

  // lane control
  always_comb begin
    m1_ctl.func = op_q.func;
    m1_ctl.q15 = op_q.q15;
    m1_ctl.multiply = op_q.multiply;
    m1_ctl.shift_left = op_q.func == NVP_MAC_VSHL;
    m1_ctl.shift_right = op_q.func == NVP_MAC_VSHR;
  end

  always_comb begin
    ac_ctl.entry = m2_head.entry;
    unique case (m2_head.func)
      NVP_MAC_VMAC, NVP_MAC_VMSU, NVP_MAC_VRDACC: ac_ctl.base = NVP_MAC_BASE_ENTRY;
      NVP_MAC_VMACR, NVP_MAC_VMSUR:               ac_ctl.base = NVP_MAC_BASE_C;
      default:                                    ac_ctl.base = NVP_MAC_BASE_ZERO;
    endcase
    ac_ctl.subtract = m2_head.func inside {NVP_MAC_VMSU, NVP_MAC_VMSUR, NVP_MAC_VSHL};
    ac_ctl.absolute = m2_head.func == NVP_MAC_VABS;
    ac_ctl.q15 = m2_head.q15;
    ac_ctl.shift_right = m2_head.func == NVP_MAC_VSHR;
    ac_ctl.shift = m2_head.shift;
  end

  always_comb begin
    rs_ctl.q15 = ac_q.q15;
    rs_ctl.rnd = ac_q.rnd;
    rs_ctl.sat = ac_q.sat;
  end

  // lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    nvp_mac_lane #(
        .M2Depth(M2Depth)
    ) u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .skid_load_i(skid_load),
        .skid_take_i(skid_valid_q),
        .op_load_i  (op_load),
        .a_i        (opnd_data_i[0][lane]),
        .b_i        (b_operand[lane]),
        .c_i        (opnd_data_i[2][lane]),
        .m1_load_i  (m1_load),
        .m1_i       (m1_ctl),
        .m2_load_i  (m2_load),
        .m2_read_i  (m2_read_q),
        .ac_load_i  (ac_load),
        .ac_write_i (ac_load && m2_head.acc_write && m2_head.mask[lane]),
        .ac_i       (ac_ctl),
        .rs_load_i  (rs_load),
        .rs_i       (rs_ctl),
        .result_o   (wr_data_o[lane]),
        .saturated_o(saturated[lane])
    );
  end

  // register write
  always_comb begin
    wrreq_o = '0;
    wrreq_o.valid = rs_valid_q && rs_q.reg_write;
    wrreq_o.tag = rs_q.tag;
    wrreq_o.vreg = rs_q.vd;
    wrreq_o.group = rs_q.group;
    wrreq_o.mask[Lanes-1:0] = rs_q.mask;
  end

  // done and saturation flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      sat_set_q <= 1'b0;
    end else begin
      done_q.valid <= rs_leave && rs_q.last;
      done_q.tag <= rs_q.tag;
      sat_set_q <= rs_leave && rs_q.reg_write && |(saturated & rs_q.mask);
    end
  end

  assign done_o = done_q;
  assign sat_set_o = sat_set_q;
  assign busy_o = skid_valid_q || op_valid_q || m1_valid_q || (|m2_valid_q) || ac_valid_q ||
                  rs_valid_q || done_q.valid || sat_set_q;

  // handshakes
  `NVP_ASSERT_KNOWN(OpndValidKnown, opnd_valid_i)
  `NVP_ASSERT_KNOWN(WrGntKnown, wr_gnt_i)
  `NVP_ASSERT(OpndIsMac, !opnd_valid_i || (uop.unit == NVP_UNIT_MAC))
  `NVP_ASSERT(
      OpndFuncKnown,
      !opnd_valid_i || (uop.func inside {NVP_MAC_VMUL, NVP_MAC_VMAC, NVP_MAC_VMSU, NVP_MAC_VMACS, NVP_MAC_VMACR, NVP_MAC_VMSUR, NVP_MAC_VRDACC, NVP_MAC_VADD, NVP_MAC_VSUB, NVP_MAC_VSHL, NVP_MAC_VSHR, NVP_MAC_VSEQ, NVP_MAC_VSLT, NVP_MAC_VSLE, NVP_MAC_VMIN, NVP_MAC_VMAX, NVP_MAC_VABS, NVP_MAC_VAND, NVP_MAC_VOR, NVP_MAC_VXOR}))
  `NVP_ASSERT(OpndSrcDefined, !opnd_valid_i || (uop.src != 2'd3))
  `NVP_ASSERT(OpndReadoutShiftLegal,
              !opnd_valid_i || !readout || !readout_shift[NVP_READOUT_SHIFT_W-1])
  `NVP_ASSERT(OpndWriteMatchesDecode, !opnd_valid_i || (uop.wr_vd == decoded.reg_write))
  `NVP_ASSERT(WrReqStable, (wrreq_o.valid && !wr_gnt_i) |=> (wrreq_o.valid && $stable(wrreq_o)
                           && $stable(wr_data_o)))
  `NVP_ASSERT(WrReqAllowed, !wrreq_o.valid || nvp_may_write(horizon_i, wrreq_o.tag, wrreq_o.group))
  `NVP_ASSERT(AccWriteAllowed, !(ac_load && m2_head.acc_write) || may_write)
  `NVP_ASSERT(GntOnlyOnRequest, !wr_gnt_i || wrreq_o.valid)
  `NVP_ASSERT(SkidNoOverwrite, !(skid_load && skid_valid_q))
  `NVP_ASSERT(SkidStable,
              (skid_valid_q && !op_free && !squash_i.valid) |=> (skid_valid_q && $stable(skid_q)))
  `NVP_ASSERT(SquashKeepsAcRs, squash_i.valid && ac_valid_q |-> survive(ac_q) == ac_q.mask)

  // M2 queue
  `NVP_ASSERT(M2NoOverflow, !(m2_push && m2_full && !m2_pop))
  `NVP_ASSERT(M2NoUnderflow, !m2_pop || m2_head_valid)
  `NVP_ASSERT(M2PointersOneHot, $onehot(m2_read_q) && $onehot(m2_write_q))
  `NVP_ASSERT(M2WriteSlotFree, m2_full || ((m2_valid_q & m2_write_q) == '0))
  `NVP_ASSERT(M2HeadFirst, (m2_valid_q == '0) || m2_head_valid)
  `NVP_ASSERT(M2PointersMeet, (m2_read_q != m2_write_q) || (m2_valid_q == '0) || m2_full)
  `NVP_ASSERT(M2HeadStable,
              (m2_head_valid && !m2_pop && !squash_i.valid) |=> (m2_head_valid && $stable(m2_head)))

  // pipeline invariants
  `NVP_ASSERT(DoneAfterLeave, !done_q.valid || $past(rs_leave))
  `NVP_ASSERT(BusyWhileValid, !(op_valid_q || rs_valid_q) || busy_o)

  `NVP_COVER(HorizonStall, m2_head_valid && !may_write)
  `NVP_COVER(HorizonWaitAccepting, m2_head_valid && !may_write && accept)
  `NVP_COVER(M2QueueFull, &m2_valid_q)
  `NVP_COVER(GrantStall, wrreq_o.valid && !wr_gnt_i)
  `NVP_COVER(SkidUsed, skid_load)
  `NVP_COVER(
      BackToBackEntry,
      ac_load && m2_head.acc_write && ac_valid_q && ac_q.acc_write && (ac_q.entry == m2_head.entry))
  `NVP_COVER(Q15Saturation, rs_leave && rs_q.q15 && |(saturated & rs_q.mask))

endmodule
