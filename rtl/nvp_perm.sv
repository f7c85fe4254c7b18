// Permute unit: slides, reductions, interleave, butterfly exchange and moves.
//
// Input groups arrive in group order, and the elements that some output will
// read wait in a staging buffer of one register (64 entries at eight lanes)
// until that output has read them. Every cycle we pick the lowest pending
// output whose inputs are in and gather it through the buffer's crossbar for
// the register write. An instruction whose inputs are all in can hand its
// remaining outputs to a drain that goes first, so that the next
// instruction's groups come in meanwhile. VMVS writes no register, and its
// element waits in a value queue for its commit.
`include "nvp_assert.svh"

module nvp_perm
  import nvp_pkg::*;
  import nvp_perm_pkg::*;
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
    // Only the fields that permute instructions use are read from the group.
    input  nvp_group_t                        opnd_grp_i,
    // VS3 is never read by a permute instruction.
    input  logic       [2:0][Lanes-1:0][31:0] opnd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              opnd_ready_o,

    // register file write
    output nvp_wrreq_t                   wrreq_o,
    output logic       [Lanes-1:0][31:0] wr_data_o,
    input  logic                         wr_gnt_i,

    input  nvp_horizon_t horizon_i,
    input  nvp_squash_t  squash_i,
    input  nvp_commit_t  commit_i,
    output nvp_clear_t   clear_o,
    output nvp_done_t    done_o,

    // VMVS value at its commit
    output logic        result_push_o,
    output logic [31:0] result_data_o,

    output logic sat_set_o,
    output logic busy_o
);

  localparam int unsigned Outputs = NVP_PERM_OUTPUTS;
  localparam int unsigned OutputW = NVP_PERM_OUTPUT_W;
  localparam int unsigned Quads = Outputs / 4;
  localparam int unsigned CountW = NVP_GROUP_W + 1;
  localparam int unsigned ValueDepth = NVP_RESULT_SLOTS;

  // A register is NVP_GROUPS groups of Lanes elements
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned ElemW = NVP_GROUP_W + LaneW;
  localparam int unsigned IndexW = ElemW + 1;

  // A group issued in the squash cycle reaches us three cycles later. Once
  // that has passed and no group is offered, the operand collector holds no
  // group of a squashed instruction.
  localparam int unsigned DrainCycles = 4;

  typedef logic [CountW-1:0] count_t;

  // Lowest set bit, found in the lowest group of four and in each group side
  // by side. Written over all sixteen bits, it was mapped to a chain.
  function automatic logic [Outputs-1:0] lowest(logic [Outputs-1:0] bits);
    logic [  Quads-1:0] any;
    logic [  Quads-1:0] first;
    logic [Outputs-1:0] onehot;
    for (int q = 0; q < Quads; q++) begin
      any[q] = bits[4*q+:4] != '0;
    end
    for (int q = 0; q < Quads; q++) begin
      first[q] = any[q] && (any & Quads'((1 << q) - 1)) == '0;
    end
    for (int j = 0; j < Outputs; j++) begin
      onehot[j] = first[j/4] && bits[j] && (bits[4*(j/4)+:4] & 4'((1 << (j % 4)) - 1)) == '0;
    end
    return onehot;
  endfunction

  function automatic logic [Lanes-1:0] slide_keeps_vs2(nvp_perm_e func, logic [NVP_VL_W-1:0] vl,
                                                       logic [NVP_VL_W-1:0] amount,
                                                       logic [NVP_GROUP_W-1:0] group);
    logic signed [NVP_VL_W+1:0] wrap;
    logic [Lanes-1:0] keeps;
    wrap = $signed((NVP_VL_W + 2)'(vl)) - $signed((NVP_VL_W + 2)'(amount));
    for (int lane = 0; lane < Lanes; lane++) begin
      unique case (func)
        NVP_PERM_VSLUP: keeps[lane] = $signed((NVP_VL_W + 2)'({group, LaneW'(lane)})) >= wrap;
        NVP_PERM_VSLDN: keeps[lane] = NVP_VL_W'({group, LaneW'(lane)}) < amount;
        default: keeps[lane] = 1'b0;
      endcase
    end
    return keeps;
  endfunction

  typedef struct packed {
    nvp_tag_t tag;
    logic [NVP_VREG_W-1:0] vreg;
    logic [NVP_GROUP_W-1:0] group;
    logic [Lanes-1:0] mask;
    logic last;
    logic sat;
  } write_t;

  if (Lanes < 2 || Lanes > NVP_LANES || (Lanes & (Lanes - 1)) != 0) begin : g_bad_lanes
    $error("nvp_perm: Lanes must be a power of two from 2 to NVP_LANES");
  end

  // Incoming group
  /* verilator lint_off UNUSEDSIGNAL */
  // The uop carries fields of every unit, and only the permute ones are used.
  nvp_uop_t uop;
  /* verilator lint_on UNUSEDSIGNAL */
  nvp_perm_e in_func;
  nvp_perm_ins_t in_ins;
  nvp_perm_ins_t in_keep_ins;
  logic [NVP_VL_W-1:0] in_amount;
  logic stale_now;
  logic stale_record;
  logic in_stale;
  logic in_buffered;
  logic in_pair;
  logic [Lanes-1:0] in_used_vs1;
  logic [Lanes-1:0] in_used_vs2;
  logic [Lanes-1:0] in_take_vs2;
  logic [Lanes-1:0] main_used;
  logic [Lanes-1:0][31:0] main_data;
  logic room;
  logic accept;
  logic keep;
  logic start;
  logic take;
  logic first_wait;

  // Current instruction
  logic ins_active_q;
  logic reduction_q;
  logic ins_open;
  nvp_perm_ins_t ins_q;
  count_t arrived_q;
  count_t arrived_d;
  logic [Outputs-1:0] pending_q;
  logic [Outputs-1:0] pending_d;
  logic [Outputs-1:0] pending_init;
  logic [Outputs-1:0][NVP_GROUP_W-1:0] need_q;
  logic [Outputs-1:0][NVP_GROUP_W-1:0] need_d;
  logic [Outputs-1:0][NVP_GROUP_W-1:0] need_init;
  logic [Outputs-1:0] have_q;
  logic [Outputs-1:0] have_d;
  logic drop_ins;
  logic all_in;

  // Draining instruction, whose inputs are all in
  nvp_perm_ins_t drain_q;
  logic [Outputs-1:0] drain_pending_q;
  logic [Outputs-1:0] drain_pending_d;
  logic draining_q;
  logic draining;
  logic stays;
  logic may_hand_over;
  logic hand_over;
  logic drop_drain;

  // Staging buffer
  logic buffer_write;
  logic [Lanes-1:0] buffer_read;
  logic [Lanes-1:0][IndexW-1:0] buffer_index;
  logic [Lanes-1:0][31:0] buffer_data;
  logic buffer_empty;

  // Reduction
  logic reduce_valid;
  logic reduce_done;
  logic [31:0] reduce_result;
  logic reduce_saturated;
  logic reduce_busy;
  nvp_perm_red_e in_op;

  // Pick
  logic [Outputs-1:0] ready;
  logic [Outputs-1:0] candidates;
  logic pick_drain;
  nvp_perm_ins_t pick_ins_q;
  nvp_perm_ins_t pick_ins;
  logic results_in;
  logic [Outputs-1:0] pick_onehot;
  logic [OutputW-1:0] pick_index;
  logic pick_valid;
  logic pick;
  logic pick_second;
  logic [NVP_GROUP_W-1:0] pick_group;
  nvp_perm_source_t [Outputs-1:0][Lanes-1:0] output_source;
  nvp_perm_source_t [Lanes-1:0] source;
  logic [Lanes-1:0][31:0] gathered;
  write_t pick_write;

  // Write stage
  logic write_valid_q;
  write_t write_q;
  logic [Lanes-1:0][31:0] write_data_q;
  logic [Lanes-1:0] write_keep;
  logic may_write;
  logic write_leave;
  logic write_free;
  logic write_done;

  // VMVS
  logic vmvs_q;
  logic value_taken_q;
  logic [NVP_GROUP_W-1:0] elem_group_q;
  count_t clear_pos_q;
  logic [NVP_GROUP_W-1:0] clear_group;
  logic clear_now;
  nvp_clear_t clear_q;
  logic in_vmvs;
  logic [NVP_GROUP_W-1:0] in_elem_group;
  logic in_elem_past_vl;
  logic value_push;
  logic [31:0] value_in;
  logic vmvs_done;

  logic [ValueDepth-1:0] value_valid_q;
  nvp_tag_t [ValueDepth-1:0] value_tag_q;
  logic [ValueDepth-1:0][31:0] value_data_q;
  logic value_pop;

  // Squash record
  logic record_valid_q;
  nvp_tag_t record_tag_q;
  logic [$clog2(DrainCycles+1)-1:0] record_count_q;

  nvp_done_t done_q;
  logic sat_set_q;

  // Incoming instruction
  assign uop = opnd_grp_i.disp.uop;
  assign in_func = nvp_perm_e'(uop.func);
  assign in_amount = (uop.src == NVP_SRC_SCAL) ? NVP_VL_W'(uop.scalar0[6:0]) : NVP_VL_W'(uop.imm);

  always_comb begin
    in_ins.tag = opnd_grp_i.tag;
    in_ins.func = in_func;
    in_ins.vd = uop.vd;
    in_ins.q15 = uop.q15;
    in_ins.sat = uop.sat_en ? uop.sat : opnd_grp_i.disp.mode.sat;
    in_ins.vl = opnd_grp_i.disp.mode.vl;
    in_ins.groups = opnd_grp_i.disp.groups;
    in_ins.last_mask = opnd_grp_i.disp.last_mask;
    in_ins.amount = (in_amount > opnd_grp_i.disp.mode.vl) ? opnd_grp_i.disp.mode.vl : in_amount;
    in_ins.wrap = opnd_grp_i.disp.mode.vl - in_ins.amount;
    in_ins.distance = uop.imm[2:0];
    in_ins.elem = NVP_ELEM_W'(uop.imm[ElemW-1:0]);
    in_ins.scalar = uop.scalar0;
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int g = 0; g < NVP_GROUPS; g++) begin
        need_init[k*NVP_GROUPS+g] = nvp_perm_need(in_ins, k[0], NVP_GROUP_W'(g), LaneW);
        pending_init[k*NVP_GROUPS+g] = (CountW'(g) < opnd_grp_i.disp.groups) &&
                                       ((k == 0) ? uop.wr_vd : uop.wr_vd1);
      end
    end
  end

  // Elements that some output reads
  assign in_buffered = nvp_perm_buffered(in_func);
  assign in_pair = nvp_perm_paired(in_func);

  // The kept rule takes the slide amount before it is clipped to VL. An amount
  // above VL keeps the same elements either way, and the clip stays off the
  // path into the buffer.
  always_comb begin
    in_keep_ins = in_ins;
    in_keep_ins.amount = in_amount;
    for (int lane = 0; lane < Lanes; lane++) begin
      in_used_vs1[lane] = nvp_perm_used(in_keep_ins, 1'b0,
                                        NVP_ELEM_W'({opnd_grp_i.group, LaneW'(lane)}));
      in_used_vs2[lane] = nvp_perm_used(in_keep_ins, 1'b1,
                                        NVP_ELEM_W'({opnd_grp_i.group, LaneW'(lane)}));
    end
  end

  // Lanes of a slide that keep VS2
  // A slide keeps VS2 from element VL-s up (VSLUP) or below element s (VSLDN).
  // This select steers the data of every buffer entry, so we find it with one
  // compare per lane instead of the kept rule's adders, for both sources of s
  // before choosing one. In a lane that keeps an element it agrees with the
  // kept rule.
  assign in_take_vs2 = (uop.src == NVP_SRC_SCAL) ?
      slide_keeps_vs2(in_func, opnd_grp_i.disp.mode.vl, uop.scalar0[6:0], opnd_grp_i.group) :
      slide_keeps_vs2(in_func, opnd_grp_i.disp.mode.vl, uop.imm, opnd_grp_i.group);

  // The main part of a group is VS1. An unpaired function keeps at most one of
  // VS1 and VS2 per lane, so its main part holds whichever is kept.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      main_used[lane] = in_pair ? in_used_vs1[lane] : in_used_vs1[lane] || in_used_vs2[lane];
      main_data[lane] = in_take_vs2[lane] ? opnd_data_i[1][lane] : opnd_data_i[0][lane];
    end
  end

  // Input handshake
  // A first group waits until the instruction before it has picked every
  // output, or has all its inputs in and can hand its outputs over to the
  // drain. Any group waits for a free slot (two when paired). Groups of a
  // squashed instruction are taken and dropped.
  assign stale_now = squash_i.valid && !nvp_older(opnd_grp_i.tag, squash_i.tag);
  assign stale_record = record_valid_q && !nvp_older(opnd_grp_i.tag, record_tag_q);
  assign in_stale = stale_now || stale_record;
  assign all_in = arrived_q == count_t'(ins_q.groups);
  assign ins_open = ins_active_q && !(all_in && pending_q == '0 && !vmvs_q);
  assign draining = draining_q;

  // A VMVS or a reduction stays where it is, since its clears or its
  // reduction result belong to the current instruction. An incoming reduction
  // also waits for an empty drain, so that its first write is not held behind
  // it. The drain can still hold outputs after a VMVS that took over from a
  // writing instruction has closed.
  assign stays = vmvs_q || reduction_q || nvp_perm_reduction(in_func);
  assign may_hand_over = ins_active_q && all_in && !draining && !stays;
  assign first_wait = (ins_open && !may_hand_over) || (draining && nvp_perm_reduction(in_func));

  assign opnd_ready_o = in_stale || !((opnd_grp_i.first && first_wait) || (in_buffered && !room));
  assign accept = opnd_valid_i && opnd_ready_o;
  assign keep = accept && !in_stale && (opnd_grp_i.first || ins_active_q);
  assign start = keep && opnd_grp_i.first;
  assign take = keep && !opnd_grp_i.first;
  assign hand_over = start && ins_open;
  assign drop_ins = squash_i.valid && ins_active_q && !nvp_older(ins_q.tag, squash_i.tag);
  assign drop_drain = squash_i.valid && draining && !nvp_older(drain_q.tag, squash_i.tag);

  // Staging buffer
  assign buffer_write = keep && in_buffered;

  nvp_perm_buffer #(
      .Lanes(Lanes)
  ) u_buffer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (buffer_write),
      .pair_i       (in_pair),
      .group_i      (opnd_grp_i.group),
      .part_used_i  ({in_used_vs2, main_used}),
      .part_data_i  ({opnd_data_i[1], main_data}),
      .room_o       (room),
      .hand_over_i  (hand_over),
      .flush_i      (drop_ins),
      .flush_drain_i(drop_drain),
      .read_drain_i (pick_drain),
      .read_i       (buffer_read),
      .index_i      (buffer_index),
      .data_o       (buffer_data),
      .empty_o      (buffer_empty)
  );

  // Instruction state
  always_comb begin
    pending_d = pending_q;
    if (pick && !pick_drain) begin
      pending_d = pending_q & ~pick_onehot;
    end
    if (drop_ins) begin
      pending_d = '0;
    end
    if (start) begin
      pending_d = pending_init;
    end
  end

  assign arrived_d = (start || take) ? count_t'(opnd_grp_i.group) + 1'b1 : arrived_q;
  assign need_d = start ? need_init : need_q;

  // Pending outputs whose highest input group is in, a cycle ahead of the
  // pick, so that the pick starts from flops.
  always_comb begin
    for (int j = 0; j < Outputs; j++) begin
      have_d[j] = pending_d[j] && (count_t'(need_d[j]) < arrived_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_active_q <= 1'b0;
      reduction_q <= 1'b0;
      ins_q <= '0;
      arrived_q <= '0;
      pending_q <= '0;
      need_q <= '0;
      have_q <= '0;
    end else begin
      arrived_q <= arrived_d;
      pending_q <= pending_d;
      need_q <= need_d;
      have_q <= have_d;
      if (drop_ins) begin
        ins_active_q <= 1'b0;
      end else if (ins_active_q && !ins_open) begin
        ins_active_q <= 1'b0;
      end
      if (start) begin
        ins_active_q <= 1'b1;
        reduction_q <= nvp_perm_reduction(in_func);
        ins_q <= in_ins;
      end
    end
  end

  always_comb begin
    drain_pending_d = drain_pending_q;
    if (drop_drain) begin
      drain_pending_d = '0;
    end else if (hand_over) begin
      drain_pending_d = pending_q & ~(pick ? pick_onehot : '0);
    end else if (pick && pick_drain) begin
      drain_pending_d = drain_pending_q & ~pick_onehot;
    end
  end

  // The drain flag and the record of the instruction that picks next have
  // flops of their own, so that no drain select sits at the head of the path
  // into the crossbar.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
      drain_pending_q <= '0;
      draining_q <= 1'b0;
      pick_ins_q <= '0;
    end else begin
      if (hand_over && !drop_drain) begin
        drain_q <= ins_q;
      end
      drain_pending_q <= drain_pending_d;
      draining_q <= drain_pending_d != '0;
      if (drain_pending_d != '0) begin
        pick_ins_q <= (hand_over && !drop_drain) ? ins_q : drain_q;
      end else begin
        pick_ins_q <= start ? in_ins : ins_q;
      end
    end
  end

  // Reduction
  always_comb begin
    unique case (in_func)
      NVP_PERM_VREDMAX: in_op = NVP_PERM_RED_MAX;
      NVP_PERM_VREDMIN: in_op = NVP_PERM_RED_MIN;
      default: in_op = NVP_PERM_RED_SUM;
    endcase
  end

  assign reduce_valid = keep && nvp_perm_reduction(in_func);

  nvp_perm_reduce #(
      .Lanes(Lanes)
  ) u_reduce (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (reduce_valid),
      .first_i    (opnd_grp_i.first),
      .last_i     (opnd_grp_i.last),
      .mask_i     (opnd_grp_i.mask[Lanes-1:0]),
      .data_i     (opnd_data_i[0]),
      .op_i       (in_op),
      .q15_i      (uop.q15),
      .sat_i      (in_ins.sat),
      .flush_i    (drop_ins),
      .done_o     (reduce_done),
      .result_o   (reduce_result),
      .saturated_o(reduce_saturated),
      .busy_o     (reduce_busy)
  );

  // Pick
  // An output is ready once its highest input group is in. That group is never
  // below the output group itself, so the destination group has issued and
  // its ready bit is clear before we write it. The drain goes first, and
  // every output it holds is ready.
  assign results_in = !reduction_q || reduce_done;
  assign ready = have_q & {Outputs{results_in}};

  assign pick_drain = draining;
  assign candidates = pick_drain ? drain_pending_q : ready;
  assign pick_ins = pick_ins_q;
  assign pick_valid = candidates != '0;

  // The lowest candidate is found in the drain and in the current
  // instruction's outputs straight from their flops, and the drain flag and
  // the reduction's done choose between the two afterwards.
  assign pick_onehot = pick_drain ? lowest(drain_pending_q) : results_in ? lowest(have_q) : '0;

  always_comb begin
    pick_index = '0;
    for (int j = 0; j < Outputs; j++) begin
      if (pick_onehot[j]) pick_index = pick_index | OutputW'(j);
    end
  end

  assign pick_second = pick_index[OutputW-1];
  assign pick_group = pick_index[NVP_GROUP_W-1:0];
  assign pick = pick_valid && write_free && !(pick_drain ? drop_drain : drop_ins);

  // Sources of every output
  // We work out the sources of all outputs beside the pick and select one set
  // with the pick's one-hot. The pick and the source rule in series were the
  // longest path into the crossbar at eight lanes.
  for (genvar j = 0; j < Outputs; j++) begin : g_output
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      assign output_source[j][lane] = nvp_perm_source(
          pick_ins, j >= NVP_GROUPS, NVP_ELEM_W'({NVP_GROUP_W'(j), LaneW'(lane)})
      );
    end
  end

  // Each bit is one OR over the outputs, which maps to a tree. Written as a
  // loop of ORs it became a chain of sixteen gates.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_pick_lane
    for (genvar b = 0; b < $bits(nvp_perm_source_t); b++) begin : g_bit
      logic [Outputs-1:0] column;
      for (genvar j = 0; j < Outputs; j++) begin : g_output
        assign column[j] = pick_onehot[j] && output_source[j][lane][b];
      end
      assign source[lane][b] = |column;
    end
  end

  // Gather
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    // The source rule flags VS2 at bit NVP_ELEM_W at any lane count, so we
    // move the flag down next to the element bits of a smaller register.
    assign buffer_index[lane] = {source[lane].index[NVP_ELEM_W], source[lane].index[ElemW-1:0]};
    assign buffer_read[lane] = pick && pick_write.mask[lane] && source[lane].read;

    always_comb begin
      if (source[lane].zero) begin
        gathered[lane] = '0;
      end else if (source[lane].scalar) begin
        gathered[lane] = pick_ins.scalar;
      end else if (source[lane].reduce) begin
        gathered[lane] = reduce_result;
      end else begin
        gathered[lane] = buffer_data[lane];
      end
    end
  end

  always_comb begin
    pick_write.tag = pick_ins.tag;
    pick_write.vreg = pick_ins.vd + NVP_VREG_W'(pick_second);
    pick_write.group = pick_group;
    pick_write.mask = (count_t'(pick_group) == count_t'(pick_ins.groups - 1'b1)) ?
        pick_ins.last_mask[Lanes-1:0] : '1;
    pick_write.last = pick_drain ? (drain_pending_q & ~pick_onehot) == '0 :
        (pending_q & ~pick_onehot) == '0 && all_in;
    pick_write.sat = !pick_drain && reduction_q && reduce_saturated;
  end

  // Write stage
  // The request goes out once the horizon allows it and stays until granted.
  // Lanes that a squash drops leave the mask, and an empty mask drops the group.
  assign may_write   = nvp_may_write(horizon_i, write_q.tag, write_q.group);
  assign write_keep  = Lanes'(nvp_squash_mask(squash_i, write_q.tag, write_q.group,
                                              NVP_LANES'(write_q.mask)));
  assign write_leave = write_valid_q && may_write && wr_gnt_i;
  assign write_free  = !write_valid_q || write_leave;
  assign write_done  = write_leave && write_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_q <= '0;
    end else begin
      if (pick) begin
        write_valid_q <= 1'b1;
        write_q <= pick_write;
      end else if (write_leave) begin
        write_valid_q <= 1'b0;
      end else if (squash_i.valid) begin
        write_valid_q <= write_valid_q && write_keep != '0;
        write_q.mask  <= write_keep;
      end
    end
  end

  // The data loads whenever the write stage is free, picked or not, which
  // keeps the squash compare off the enables of its flops.
  always_ff @(posedge clk_i) begin
    if (write_free) begin
      write_data_q <= gathered;
    end
  end

  always_comb begin
    wrreq_o = '0;
    wrreq_o.valid = write_valid_q && may_write;
    wrreq_o.tag = write_q.tag;
    wrreq_o.vreg = write_q.vreg;
    wrreq_o.group = write_q.group;
    wrreq_o.mask[Lanes-1:0] = write_q.mask;
  end

  assign wr_data_o = write_data_q;

  // VMVS element and clears
  // Until the element is read, only groups that have arrived clear, so an
  // interrupt's trap point stays at or below the element's group and the
  // resumed VMVS reads it again. After that the later groups clear from the top
  // down and the element's group last, which takes the instruction straight to
  // fully cleared.
  assign in_vmvs = in_func == NVP_PERM_VMVS;
  assign in_elem_past_vl = NVP_VL_W'(uop.imm[ElemW-1:0]) >= opnd_grp_i.disp.mode.vl;
  assign in_elem_group = in_elem_past_vl ? NVP_GROUP_W'(opnd_grp_i.disp.groups - 1'b1) :
      uop.imm[ElemW-1:LaneW];
  assign value_push = keep && in_vmvs && (opnd_grp_i.group == in_elem_group);
  assign value_in = in_elem_past_vl ? '0 : opnd_data_i[0][uop.imm[LaneW-1:0]];

  always_comb begin
    if (clear_pos_q < count_t'(elem_group_q)) begin
      clear_group = NVP_GROUP_W'(clear_pos_q);
      clear_now   = clear_pos_q < arrived_q;
    end else begin
      clear_group = NVP_GROUP_W'(count_t'(ins_q.groups) - 1'b1 - clear_pos_q +
                                 count_t'(elem_group_q));
      clear_now = value_taken_q;
    end
    clear_now = clear_now && vmvs_q && clear_pos_q < count_t'(ins_q.groups) && !drop_ins;
  end

  assign vmvs_done = vmvs_q && clear_pos_q == count_t'(ins_q.groups) && all_in && !write_done &&
                     !drop_ins;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vmvs_q <= 1'b0;
      value_taken_q <= 1'b0;
      elem_group_q <= '0;
      clear_pos_q <= '0;
      clear_q <= '0;
    end else begin
      clear_q <= '0;
      if (clear_now) begin
        clear_q.valid <= 1'b1;
        clear_q.tag   <= ins_q.tag;
        clear_q.group <= clear_group;
        clear_pos_q   <= clear_pos_q + 1'b1;
      end
      if (value_push) begin
        value_taken_q <= 1'b1;
      end
      if (vmvs_done || drop_ins) begin
        vmvs_q <= 1'b0;
      end
      if (start) begin
        vmvs_q <= in_vmvs;
        value_taken_q <= value_push;
        elem_group_q <= in_elem_group;
        clear_pos_q <= count_t'(opnd_grp_i.group);
      end
    end
  end

  assign clear_o   = clear_q;

  // VMVS values
  // Values wait in program order for the commit of their VMVS. Every VMVS
  // holds a result slot, so the queue has as many entries as there are slots.
  assign value_pop = commit_i.valid && value_valid_q[0] && (commit_i.tag == value_tag_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_valid_q <= '0;
      value_tag_q   <= '0;
    end else begin
      logic [ValueDepth-1:0] valid;
      nvp_tag_t [ValueDepth-1:0] tag;
      valid = value_valid_q;
      tag   = value_tag_q;
      if (value_pop) begin
        valid = valid >> 1;
        tag   = tag >> $bits(nvp_tag_t);
      end
      if (squash_i.valid) begin
        for (int k = 0; k < ValueDepth; k++) begin
          valid[k] = valid[k] && nvp_older(tag[k], squash_i.tag);
        end
      end
      if (value_push && !drop_ins) begin
        for (int k = ValueDepth - 1; k >= 0; k--) begin
          if (!valid[k] && (k == 0 || valid[k-1])) begin
            valid[k] = 1'b1;
            tag[k]   = opnd_grp_i.tag;
          end
        end
      end
      value_valid_q <= valid;
      value_tag_q   <= tag;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [ValueDepth-1:0][31:0] data;
    logic [ValueDepth-1:0] valid;
    data  = value_data_q;
    valid = value_valid_q;
    if (value_pop) begin
      data  = data >> 32;
      valid = valid >> 1;
    end
    if (value_push) begin
      for (int k = ValueDepth - 1; k >= 0; k--) begin
        if (!valid[k] && (k == 0 || valid[k-1])) data[k] = value_in;
      end
    end
    value_data_q <= data;
  end

  assign result_push_o = value_pop;
  assign result_data_o = value_data_q[0];

  // Squash record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      record_tag_q   <= '0;
      record_count_q <= '0;
    end else if (squash_i.valid) begin
      record_valid_q <= 1'b1;
      record_tag_q   <= squash_i.tag;
      record_count_q <= ($clog2(DrainCycles + 1))'(DrainCycles);
    end else if (record_valid_q) begin
      if (record_count_q != '0) begin
        record_count_q <= record_count_q - 1'b1;
      end else if (!opnd_valid_i) begin
        record_valid_q <= 1'b0;
      end
    end
  end

  // Done and saturation flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      sat_set_q <= 1'b0;
    end else begin
      done_q.valid <= write_done || vmvs_done;
      done_q.tag <= write_done ? write_q.tag : ins_q.tag;
      sat_set_q <= write_leave && write_q.sat;
    end
  end

  assign done_o = done_q;
  assign sat_set_o = sat_set_q;
  assign busy_o = ins_active_q || draining || write_valid_q || reduce_busy || done_q.valid ||
                  clear_q.valid || sat_set_q || (|value_valid_q) || record_valid_q;

  // handshakes
  `NVP_ASSERT_KNOWN(OpndValidKnown, opnd_valid_i)
  `NVP_ASSERT_KNOWN(WrGntKnown, wr_gnt_i)
  `NVP_ASSERT_KNOWN(SquashValidKnown, squash_i.valid)
  `NVP_ASSERT(OpndIsPerm, !opnd_valid_i || (uop.unit == NVP_UNIT_PERM))
  `NVP_ASSERT(
      OpndFuncKnown,
      !opnd_valid_i || (uop.func inside {NVP_PERM_VSLUP, NVP_PERM_VSLDN, NVP_PERM_VREDSUM, NVP_PERM_VREDMAX, NVP_PERM_VREDMIN, NVP_PERM_VZIP, NVP_PERM_VUNZIP, NVP_PERM_VBFLY, NVP_PERM_VMV, NVP_PERM_VSPLAT, NVP_PERM_VMVS, NVP_PERM_VINS}))
  `NVP_ASSERT(OpndStable, opnd_valid_i && !opnd_ready_o |=> opnd_valid_i && $stable(opnd_grp_i))
  `NVP_ASSERT(WrReqStable,
              (wrreq_o.valid && !wr_gnt_i && !squash_i.valid) |=> (wrreq_o.valid && $stable
              (wrreq_o) && $stable(wr_data_o)))
  `NVP_ASSERT(WrReqAllowed, !wrreq_o.valid || nvp_may_write(horizon_i, wrreq_o.tag, wrreq_o.group))
  `NVP_ASSERT(GntOnlyOnRequest, !wr_gnt_i || wrreq_o.valid)
  `NVP_ASSERT(NoWriteOfSquashed, !(write_leave && squash_i.valid) || (write_keep == write_q.mask))

  // input order
  `NVP_ASSERT(KeptDataSide, !opnd_valid_i || in_pair ||
              ((in_take_vs2 & in_used_vs1) == '0 && (in_used_vs2 & ~in_take_vs2) == '0))
  `NVP_ASSERT(InGroupOrder,
              !take || (opnd_grp_i.tag == ins_q.tag && count_t'(opnd_grp_i.group) == arrived_q))
  `NVP_ASSERT(FirstWhenClosed, !start || !ins_open || may_hand_over)
  `NVP_ASSERT(FirstIntoEmpty, !start || hand_over || draining || buffer_empty)
  `NVP_ASSERT(ReductionWithoutDrain, !(ins_active_q && nvp_perm_reduction(ins_q.func)) || !draining)
  `NVP_ASSERT(
      GroupsInRange,
      !start || (opnd_grp_i.disp.groups != '0 && opnd_grp_i.disp.groups <= count_t'(NVP_GROUPS)))
  `NVP_ASSERT(
      OnlyVmvsTraps,
      !(squash_i.valid && ins_active_q && squash_i.tag == ins_q.tag) || (ins_q.func == NVP_PERM_VMVS))

  // every output group once, after its destination group issued
  `NVP_ASSERT(PickLowest, pick_onehot == (candidates & ~(candidates - 1'b1)))
  `NVP_ASSERT(PickPending, !pick || pick_drain || $onehot(pick_onehot & pending_q))
  `NVP_ASSERT(PickAfterIssue, !pick || pick_drain || (count_t'(pick_group) < arrived_q))
  `NVP_ASSERT(PickInRange, !pick || (count_t'(pick_group) < count_t'(pick_ins.groups)))
  `NVP_ASSERT(DrainFlag, draining_q == (drain_pending_q != '0))
  `NVP_ASSERT(ReductionFlag, reduction_q == nvp_perm_reduction(ins_q.func))
  for (genvar j = 0; j < Outputs; j++) begin : g_have_check
    `NVP_ASSERT(HaveFlag, have_q[j] == (pending_q[j] && count_t'(need_q[j]) < arrived_q))
  end
  `NVP_ASSERT(PickRecord, pick_ins_q == (draining ? drain_q : ins_q))
  `NVP_ASSERT(DrainOlder, !(draining && ins_active_q) || nvp_older(drain_q.tag, ins_q.tag))
  `NVP_ASSERT(DoneAfterLastPick,
              !done_q.valid || !(ins_active_q && ins_q.tag == done_q.tag && pending_q != '0))

  // VMVS
  `NVP_ASSERT(ClearInRange, !clear_q.valid || (count_t'(clear_q.group) < count_t'(ins_q.groups)))
  `NVP_ASSERT(ClearAfterValue,
              !(clear_now && clear_pos_q >= count_t'(elem_group_q)) || value_taken_q)
  `NVP_ASSERT(ValueNoOverflow, !value_push || !value_valid_q[ValueDepth-1] || value_pop)
  `NVP_ASSERT(ValuePacked, (value_valid_q & (value_valid_q + 1'b1)) == '0)
  `NVP_ASSERT(ValueCommitAtHead, !commit_i.valid || value_pop || !(value_valid_q[0] && nvp_older(
              value_tag_q[0], commit_i.tag)))

  `NVP_COVER(GrantStall, wrreq_o.valid && !wr_gnt_i)
  `NVP_COVER(HorizonStall, write_valid_q && !may_write)
  `NVP_COVER(FullRate, pick && write_leave)
  `NVP_COVER(OutOfOrderPick, pick && pick_group != NVP_GROUP_W'(arrived_q - 1'b1))
  `NVP_COVER(VmvsCommit, value_pop)
  `NVP_COVER(SquashDropsInstruction, drop_ins)
  `NVP_COVER(StaleGroupDropped, accept && in_stale)
  `NVP_COVER(WaitForRoom, opnd_valid_i && !opnd_grp_i.first && !opnd_ready_o)
  `NVP_COVER(HandOver, hand_over && pending_q != '0)
  `NVP_COVER(DrainDropped, drop_drain)

endmodule
