// Rotator unit: four pipelined CORDIC rotators, each serving two lanes
//
// A group waits in a two-entry input queue and enters the rotators in two
// halves on consecutive cycles, lanes 0 to 3 first, so one group passes every
// two cycles. A control pipe beside the rotators carries the group's tag and
// mask, and a two-entry output queue writes VD on the ROT0 port and VD+1 on
// the ROT1 port once the horizon allows. The whole pipeline stalls only when
// the output queue is full, which is known from registers alone.
`include "nvp_assert.svh"

module nvp_cordic
  import nvp_pkg::*;
  import nvp_cordic_pkg::*;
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
    input  logic                              opnd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields that rotator instructions use are read from the group.
    input  nvp_group_t                        opnd_grp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [2:0][Lanes-1:0][31:0] opnd_data_i,
    output logic                              opnd_ready_o,

    // register file writes, VD on port 0 and VD+1 on port 1
    output nvp_wrreq_t [1:0]                  wrreq_o,
    output logic       [1:0][Lanes-1:0][31:0] wr_data_o,
    input  logic       [1:0]                  wr_gnt_i,

    input  nvp_horizon_t horizon_i,
    input  nvp_squash_t  squash_i,
    output nvp_done_t    done_o,
    output logic         sat_set_o,
    output logic         busy_o
);

  localparam int unsigned Rotators = Lanes / 2;
  localparam int unsigned Latency = nvp_cordic_latency(NVP_CORDIC_WIDTH);
  localparam int unsigned Depth = 2;

  typedef struct packed {
    nvp_tag_t               tag;
    logic [NVP_GROUP_W-1:0] group;
    logic                   last;
    logic [Lanes-1:0]       mask;
    logic [NVP_VREG_W-1:0]  vd;
    logic                   wr_vd;
    logic                   wr_vd1;
  } ctl_t;

  typedef struct packed {
    ctl_t                   ctl;
    nvp_rot_e               func;
    logic [3:0]             log2n;
    logic [Lanes-1:0][31:0] x;
    logic [Lanes-1:0][31:0] y;
    logic [Lanes-1:0][31:0] z;
  } in_entry_t;

  typedef struct packed {
    ctl_t ctl;
    logic half;
  } pipe_t;

  typedef struct packed {
    ctl_t                   ctl;
    logic [Lanes-1:0][31:0] vd;
    logic [Lanes-1:0][31:0] vd1;
    logic [Lanes-1:0]       sat;
  } out_entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The uop carries fields of every unit, and only the rotator ones are used.
  nvp_uop_t                        uop;
  /* verilator lint_on UNUSEDSIGNAL */
  in_entry_t                       incoming;

  // input queue
  logic       [   Depth-1:0]       in_valid_q;
  in_entry_t  [   Depth-1:0]       in_q;
  logic       [   Depth-1:0]       in_valid_d;
  in_entry_t  [   Depth-1:0]       in_d;
  logic                            half_q;
  logic                            accept;
  logic                            feed;
  logic                            in_pop;
  in_entry_t                       head_in;

  // rotators and control pipe
  logic                            advance;
  logic       [ Latency-1:0]       pipe_valid_q;
  pipe_t      [ Latency-1:0]       pipe_q;
  pipe_t                           pipe_in;
  pipe_t                           pipe_out;
  logic                            pipe_out_valid;
  logic       [Rotators-1:0]       rot_valid;
  logic       [Rotators-1:0][31:0] rot_vd;
  logic       [Rotators-1:0][31:0] rot_vd1;
  logic       [Rotators-1:0]       rot_sat;
  logic       [Rotators-1:0][31:0] collect_vd_q;
  logic       [Rotators-1:0][31:0] collect_vd1_q;
  logic       [Rotators-1:0]       collect_sat_q;

  // output queue
  logic       [   Depth-1:0]       out_valid_q;
  out_entry_t [   Depth-1:0]       out_q;
  logic       [   Depth-1:0]       out_valid_d;
  out_entry_t [   Depth-1:0]       out_d;
  out_entry_t                      completed;
  out_entry_t                      head_out;
  logic                            out_push;
  logic                            out_pop;
  logic       [         1:0]       written_q;
  logic       [         1:0]       port_used;
  logic       [         1:0]       port_sent;
  logic                            may_write;

  nvp_done_t                       done_q;
  logic                            sat_set_q;

  if (Lanes > NVP_LANES || Lanes % 2 != 0) begin : g_bad_lanes
    $error("nvp_cordic: Lanes must be even and at most the group width");
  end

  // Lanes of a group that survive a squash
  function automatic ctl_t squashed(nvp_squash_t squash, ctl_t ctl);
    ctl_t result;
    result = ctl;
    result.mask = Lanes'(nvp_squash_mask(squash, ctl.tag, ctl.group, NVP_LANES'(ctl.mask)));
    return result;
  endfunction

  // decode
  assign uop = opnd_grp_i.disp.uop;

  always_comb begin
    incoming.ctl.tag = opnd_grp_i.tag;
    incoming.ctl.group = opnd_grp_i.group;
    incoming.ctl.last = opnd_grp_i.last;
    incoming.ctl.mask = opnd_grp_i.mask[Lanes-1:0];
    incoming.ctl.vd = uop.vd;
    incoming.ctl.wr_vd = uop.wr_vd;
    incoming.ctl.wr_vd1 = uop.wr_vd1;
    incoming.func = nvp_rot_e'(uop.func);
    incoming.log2n = uop.log2n;
    incoming.x = opnd_data_i[0];
    incoming.y = opnd_data_i[1];
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      incoming.z[lane] = (uop.src == NVP_SRC_SCAL) ? uop.scalar0 : opnd_data_i[2][lane];
    end
  end

  // input queue
  // Entries fill from slot 0. A squash never keeps a younger entry behind a
  // dropped one, so the queue stays packed without moving entries.
  assign opnd_ready_o = !in_valid_q[Depth-1];
  assign accept = opnd_valid_i && opnd_ready_o;
  assign head_in = in_q[0];
  assign feed = advance && in_valid_q[0];
  assign in_pop = feed && half_q;

  always_comb begin
    in_valid_d = in_valid_q;
    in_d = in_q;
    if (in_pop) begin
      in_valid_d = {1'b0, in_valid_q[Depth-1:1]};
      in_d[0] = in_q[1];
    end
    if (accept) begin
      if (!in_valid_d[0]) begin
        in_valid_d[0] = 1'b1;
        in_d[0] = incoming;
      end else begin
        in_valid_d[1] = 1'b1;
        in_d[1] = incoming;
      end
    end
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      in_d[slot].ctl   = squashed(squash_i, in_d[slot].ctl);
      in_valid_d[slot] = in_valid_d[slot] && (in_d[slot].ctl.mask != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
      half_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid_d;
      if (!in_valid_d[0] || in_pop) begin
        half_q <= 1'b0;
      end else if (feed) begin
        half_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    in_q <= in_d;
  end

  // rotators
  for (genvar rotator = 0; rotator < Rotators; rotator++) begin : g_rotator
    localparam int unsigned HighLane = rotator + Rotators;

    nvp_cordic_rotator #(
        .Width(NVP_CORDIC_WIDTH)
    ) u_rotator (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .advance_i(advance),
        .valid_i  (feed),
        .func_i   (head_in.func),
        .log2n_i  (head_in.log2n),
        .x_i      (half_q ? head_in.x[HighLane] : head_in.x[rotator]),
        .y_i      (half_q ? head_in.y[HighLane] : head_in.y[rotator]),
        .z_i      (half_q ? head_in.z[HighLane] : head_in.z[rotator]),
        .valid_o  (rot_valid[rotator]),
        .vd_o     (rot_vd[rotator]),
        .vd1_o    (rot_vd1[rotator]),
        .sat_o    (rot_sat[rotator])
    );
  end

  // control pipe
  // The pipe moves with the rotators. A squash masks or drops its groups in
  // place, whether the pipe moves or not.
  assign advance = !out_valid_q[Depth-1];
  assign pipe_in.ctl = head_in.ctl;
  assign pipe_in.half = half_q;
  assign pipe_out = pipe_q[Latency-1];
  assign pipe_out_valid = pipe_valid_q[Latency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_q <= '0;
    end else begin
      for (int unsigned stage = 0; stage < Latency; stage++) begin
        pipe_t next;
        logic  next_valid;
        if (!advance) begin
          next = pipe_q[stage];
          next_valid = pipe_valid_q[stage];
        end else if (stage == 0) begin
          next = pipe_in;
          next_valid = feed;
        end else begin
          next = pipe_q[stage-1];
          next_valid = pipe_valid_q[stage-1];
        end
        next.ctl = squashed(squash_i, next.ctl);
        pipe_q[stage] <= next;
        pipe_valid_q[stage] <= next_valid && (next.ctl.mask != '0);
      end
    end
  end

  // collect the low half
  always_ff @(posedge clk_i) begin
    if (advance && pipe_out_valid && !pipe_out.half) begin
      collect_vd_q  <= rot_vd;
      collect_vd1_q <= rot_vd1;
      collect_sat_q <= rot_sat;
    end
  end

  always_comb begin
    completed.ctl = pipe_out.ctl;
    completed.vd  = {rot_vd, collect_vd_q};
    completed.vd1 = {rot_vd1, collect_vd1_q};
    completed.sat = {rot_sat, collect_sat_q};
  end

  // output queue
  assign out_push  = advance && pipe_out_valid && pipe_out.half;
  assign head_out  = out_q[0];
  assign may_write = nvp_may_write(horizon_i, head_out.ctl.tag, head_out.ctl.group);
  assign port_used = {head_out.ctl.wr_vd1, head_out.ctl.wr_vd};
  assign port_sent = ~port_used | written_q | wr_gnt_i;
  assign out_pop   = out_valid_q[0] && (&port_sent);

  always_comb begin
    out_valid_d = out_valid_q;
    out_d = out_q;
    if (out_pop) begin
      out_valid_d = {1'b0, out_valid_q[Depth-1:1]};
      out_d[0] = out_q[1];
    end
    if (out_push) begin
      if (!out_valid_d[0]) begin
        out_valid_d[0] = 1'b1;
        out_d[0] = completed;
      end else begin
        out_valid_d[1] = 1'b1;
        out_d[1] = completed;
      end
    end
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      out_d[slot].ctl   = squashed(squash_i, out_d[slot].ctl);
      out_valid_d[slot] = out_valid_d[slot] && (out_d[slot].ctl.mask != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      written_q   <= '0;
    end else begin
      out_valid_q <= out_valid_d;
      if (out_pop || !out_valid_d[0]) begin
        written_q <= '0;
      end else if (out_valid_q[0]) begin
        written_q <= written_q | wr_gnt_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_q <= out_d;
  end

  // register writes
  always_comb begin
    for (int unsigned port = 0; port < 2; port++) begin
      wrreq_o[port] = '0;
      wrreq_o[port].valid = out_valid_q[0] && port_used[port] && !written_q[port] && may_write;
      wrreq_o[port].tag = head_out.ctl.tag;
      wrreq_o[port].vreg = head_out.ctl.vd + NVP_VREG_W'(port);
      wrreq_o[port].group = head_out.ctl.group;
      wrreq_o[port].mask[Lanes-1:0] = head_out.ctl.mask;
    end
    wr_data_o[0] = head_out.vd;
    wr_data_o[1] = head_out.vd1;
  end

  // done and saturation flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      sat_set_q <= 1'b0;
    end else begin
      done_q.valid <= out_pop && head_out.ctl.last;
      done_q.tag <= head_out.ctl.tag;
      sat_set_q <= out_pop && |(head_out.sat & head_out.ctl.mask);
    end
  end

  assign done_o = done_q;
  assign sat_set_o = sat_set_q;
  assign busy_o = (|in_valid_q) || (|pipe_valid_q) || (|out_valid_q) || done_q.valid || sat_set_q;

  // handshakes
  `NVP_ASSERT_KNOWN(OpndValidKnown, opnd_valid_i)
  `NVP_ASSERT_KNOWN(WrGntKnown, wr_gnt_i)
  `NVP_ASSERT_KNOWN(SquashKnown, squash_i.valid)
  `NVP_ASSERT(OpndIsRot, !opnd_valid_i || (uop.unit == NVP_UNIT_ROT))
  `NVP_ASSERT(
      OpndFuncKnown,
      !opnd_valid_i || (uop.func inside {NVP_ROT_VROTK, NVP_ROT_VROTA, NVP_ROT_VMAGPH, NVP_ROT_VLN, NVP_ROT_VEXP, NVP_ROT_VCROT, NVP_ROT_VCVEC, NVP_ROT_VHROT, NVP_ROT_VHVEC, NVP_ROT_VLROT, NVP_ROT_VLVEC}))
  `NVP_ASSERT(OpndSrcVectorOrScalar, !opnd_valid_i || (uop.src inside {NVP_SRC_VEC, NVP_SRC_SCAL}))
  `NVP_ASSERT(OpndWritesVd, !opnd_valid_i || uop.wr_vd)
  for (genvar port = 0; port < 2; port++) begin : g_port_check
    `NVP_ASSERT(WrReqStable,
                (wrreq_o[port].valid && !wr_gnt_i[port] && !squash_i.valid) |=>
                (wrreq_o[port].valid && $stable(
                    wrreq_o[port]
                ) && $stable(
                    wr_data_o[port]
                )))
    `NVP_ASSERT(WrReqAllowed, !wrreq_o[port].valid || nvp_may_write(
                horizon_i, wrreq_o[port].tag, wrreq_o[port].group))
    `NVP_ASSERT(GntOnlyOnRequest, !wr_gnt_i[port] || wrreq_o[port].valid)
  end

  // queues
  `NVP_ASSERT(InQueuePacked, in_valid_q[0] || !in_valid_q[1])
  `NVP_ASSERT(OutQueuePacked, out_valid_q[0] || !out_valid_q[1])
  `NVP_ASSERT(InNoOverflow, !accept || !in_valid_q[Depth-1])
  `NVP_ASSERT(OutNoOverflow, !out_push || !out_valid_q[Depth-1])
  `NVP_ASSERT(HalfOnlyWithHead, !half_q || in_valid_q[0])

  // pipeline invariants
  `NVP_ASSERT(PipeMatchesRotator, !pipe_out_valid || (&rot_valid))
  `NVP_ASSERT(DoneAfterPop, !done_q.valid || $past(out_pop))
  `NVP_ASSERT(BusyWhileValid, !(|pipe_valid_q) || busy_o)

  `NVP_COVER(FullRate, out_push && $past(out_push, 2) && $past(out_push, 4))
  `NVP_COVER(OutputStall, !advance && pipe_out_valid)
  `NVP_COVER(HorizonWait, out_valid_q[0] && !may_write)
  `NVP_COVER(PortsApart, wrreq_o[0].valid && wrreq_o[1].valid && (wr_gnt_i == 2'b01))
  `NVP_COVER(SquashInFlight, squash_i.valid && (|pipe_valid_q))
  `NVP_COVER(Saturation, sat_set_q)

endmodule
