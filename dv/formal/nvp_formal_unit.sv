// Functional unit of the formal harness. It takes operand groups from its
// collector, clears them in order when the instruction can trap, and lands
// their writes behind the horizon, each step after a delay picked by the
// solver. Groups go through in order, at most Depth at a time.

module nvp_formal_unit
  import nvp_pkg::*;
#(
    parameter int unsigned Lanes     = 2,
    parameter int unsigned Regs      = 4,
    parameter int unsigned Depth     = 2,
    // two write ports (the rotator) instead of one port used twice
    parameter bit          PortPair  = 1'b0,
    // stores report done on the second done port
    parameter bit          LoadStore = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // solver choices
    input logic                  take_i,
    input logic                  clear_go_i,
    input logic                  fault_i,
    input logic [NVP_LANE_W-1:0] fault_lane_i,
    input logic [           1:0] write_go_i,
    input logic                  effect_go_i,

    // operand side
    input  logic       opnd_valid_i,
    input  nvp_group_t opnd_grp_i,
    output logic       opnd_ready_o,

    // clears and horizon
    output nvp_clear_t   clear_o,
    input  nvp_horizon_t horizon_i,
    input  nvp_squash_t  squash_i,

    // writes
    output nvp_wrreq_t [1:0] wrreq_o,
    input  logic       [1:0] wr_gnt_i,

    // completion
    output nvp_done_t [            1:0] done_o,
    output logic                        effect_o,
    output nvp_tag_t                    effect_tag_o,
    output logic      [NVP_GROUP_W-1:0] effect_group_o,
    output logic                        empty_o
);

  localparam int unsigned RegW = $clog2(Regs);
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef struct packed {
    nvp_tag_t tag;
    logic [NVP_GROUP_W-1:0] group;
    logic last;
    logic [Lanes-1:0] mask;
    logic [RegW-1:0] vd;
    logic wr_vd;
    logic wr_vd1;
    logic store;
    logic check;
    logic can_fault;
    logic checked;
    logic fault;
    logic [1:0] written;
    logic [1:0] raised;
  } job_t;

  job_t [Depth-1:0] job_q;
  job_t [Depth-1:0] job_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic fault_held_q;
  nvp_tag_t fault_tag_q;
  nvp_done_t [1:0] done_q;

  // Incoming group
  job_t incoming;
  nvp_dispatch_t disp;

  assign disp = opnd_grp_i.disp;
  assign opnd_ready_o = take_i && count_q < CountW'(Depth) && !squash_i.valid;

  always_comb begin
    incoming = '0;
    incoming.tag = opnd_grp_i.tag;
    incoming.group = opnd_grp_i.group;
    incoming.last = opnd_grp_i.last;
    incoming.mask = opnd_grp_i.mask[Lanes-1:0];
    incoming.vd = disp.uop.vd[RegW-1:0];
    incoming.wr_vd = disp.uop.wr_vd;
    incoming.wr_vd1 = disp.uop.wr_vd1;
    incoming.store = LoadStore && disp.uop.func == 5'(NVP_LSU_VST);
    incoming.check = disp.uop.unit == NVP_UNIT_LSU ||
        (disp.uop.unit == NVP_UNIT_FMA && (disp.mode.trap_ovf || disp.mode.trap_inv)) ||
        (disp.uop.unit == NVP_UNIT_PERM && disp.uop.func == 5'(NVP_PERM_VMVS));
    incoming.can_fault = disp.uop.unit != NVP_UNIT_PERM;
  end

  // Clears go out in group order, and a faulting instruction clears nothing more
  logic [Depth-1:0] waiting_clear;
  logic [Depth-1:0] clear_pick;

  always_comb begin
    logic earlier;
    earlier = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      waiting_clear[e] = e < int'(count_q) && job_q[e].check && !job_q[e].checked &&
          !job_q[e].fault;
      clear_pick[e] = waiting_clear[e] && !earlier &&
          !(fault_held_q && job_q[e].tag == fault_tag_q);
      earlier |= waiting_clear[e] || (e < int'(count_q) && job_q[e].fault);
    end
  end

  logic clear_fire;
  logic [$clog2(Depth)-1:0] clear_index;
  logic [NVP_LANE_W-1:0] lane;
  logic fault;

  always_comb begin
    clear_index = '0;
    for (int e = Depth - 1; e >= 0; e--) begin
      if (clear_pick[e]) clear_index = e[$clog2(Depth)-1:0];
    end
  end

  // A fault sits on a lane the group has. The permute unit never faults.
  always_comb begin
    lane = fault_lane_i;
    if (!job_q[clear_index].mask[lane[$clog2(Lanes)-1:0]] || int'(fault_lane_i) >= Lanes) begin
      lane = '0;
      for (int l = Lanes - 1; l >= 0; l--) begin
        if (job_q[clear_index].mask[l]) lane = NVP_LANE_W'(l);
      end
    end
  end

  assign clear_fire = |clear_pick && clear_go_i && !squash_i.valid;
  assign fault = fault_i && job_q[clear_index].can_fault;

  always_comb begin
    clear_o = '0;
    clear_o.valid = clear_fire;
    clear_o.tag = job_q[clear_index].tag;
    clear_o.group = job_q[clear_index].group;
    clear_o.fault = fault;
    clear_o.cause = fault ? NVP_CAUSE_PROT : NVP_CAUSE_NONE;
    clear_o.detail = fault ? NVP_FAULT_REGION : NVP_FAULT_NONE;
    clear_o.lane = lane;
  end

  // Effects of the oldest group
  job_t head;
  logic allowed;
  logic [1:0] wants;
  logic [1:0] landed;
  logic finished;

  assign head = job_q[0];
  assign allowed = count_q != '0 && (!head.check || head.checked) && nvp_may_write(
      horizon_i, head.tag, head.group
  );
  assign wants = {head.wr_vd1, head.wr_vd} & ~head.written;

  // One port takes VD first and VD+1 after it
  logic [1:0] request;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      request[k] = count_q != '0 && wants[k] && (head.raised[k] || (allowed && write_go_i[k] &&
          !squash_i.valid && (PortPair || k == 0 || !wants[0])));
    end
  end

  always_comb begin
    wrreq_o = '0;
    for (int k = 0; k < 2; k++) begin
      int unsigned port;
      port = PortPair ? k : 0;
      if (request[k]) begin
        wrreq_o[port].valid = 1'b1;
        wrreq_o[port].tag   = head.tag;
        wrreq_o[port].vreg  = NVP_VREG_W'(k == 0 ? head.vd : RegW'(head.vd + 1'b1));
        wrreq_o[port].group = head.group;
        wrreq_o[port].mask  = NVP_LANES'(head.mask);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      landed[k] = request[k] && wr_gnt_i[PortPair?k : 0];
    end
  end

  assign finished = count_q != '0 && allowed &&
      ((wants != '0 && (wants & ~landed) == '0) ||
       (wants == '0 && effect_go_i && !squash_i.valid));

  assign effect_o = finished;
  assign effect_tag_o = head.tag;
  assign effect_group_o = head.group;

  // Queue
  always_comb begin
    job_d = job_q;
    count_d = count_q;

    job_d[0].written = head.written | landed;
    job_d[0].raised = request & ~landed;

    if (clear_fire) begin
      job_d[clear_index].checked = !fault;
      job_d[clear_index].fault   = fault;
    end

    if (finished) begin
      for (int e = 0; e < Depth - 1; e++) begin
        job_d[e] = job_d[e+1];
      end
      job_d[Depth-1] = '0;
      count_d = count_d - 1'b1;
    end

    if (opnd_valid_i && opnd_ready_o) begin
      job_d[count_d] = incoming;
      count_d = count_d + 1'b1;
    end

    // Squashed groups leave from the young end, and the kept lanes of the
    // trapping instruction count as cleared
    if (squash_i.valid) begin
      logic [CountW-1:0] kept;
      logic cut;
      kept = '0;
      cut  = 1'b0;
      for (int e = 0; e < Depth; e++) begin
        logic [NVP_LANES-1:0] keep;
        keep = nvp_squash_mask(squash_i, job_d[e].tag, job_d[e].group, NVP_LANES'(job_d[e].mask));
        if (e >= int'(count_d) || keep[Lanes-1:0] == '0) begin
          cut = 1'b1;
        end else if (!cut) begin
          kept = CountW'(e + 1);
          job_d[e].mask = keep[Lanes-1:0];
          if (job_d[e].tag == squash_i.tag) begin
            job_d[e].checked = 1'b1;
            job_d[e].fault   = 1'b0;
          end
        end
      end
      count_d = kept;
    end
  end

  // Every squash drops a young end of the queue
  logic [Depth-1:0] survives;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      survives[e] = e < int'(count_q) &&
          nvp_squash_mask(squash_i, job_q[e].tag, job_q[e].group, NVP_LANES'(job_q[e].mask)) != '0;
    end
  end

  for (genvar e = 1; e < Depth; e++) begin : g_suffix
    SquashYoungEnd :
    assert property (@(posedge clk_i) !rst_ni || !squash_i.valid || !survives[e] || survives[e-1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
      count_q <= '0;
      fault_held_q <= 1'b0;
      fault_tag_q <= '0;
      done_q <= '0;
    end else begin
      job_q   <= job_d;
      count_q <= count_d;
      if (squash_i.valid) begin
        fault_held_q <= 1'b0;
      end else if (clear_fire && fault) begin
        fault_held_q <= 1'b1;
        fault_tag_q  <= clear_o.tag;
      end
      done_q <= '0;
      if (finished && head.last) begin
        done_q[head.store].valid <= 1'b1;
        done_q[head.store].tag   <= head.tag;
      end
    end
  end

  assign done_o  = done_q;
  assign empty_o = count_q == '0 && done_q == '0;

endmodule
