// Load return buffer of the load-store unit
//
// Every load group takes the next slot when its words enter the bank queues.
// The banks return words in any order, each tagged with its slot and lane, and
// cross to their lane on one of two ports per lane. The oldest slot writes the
// register file once all its lanes are in and the horizon allows it, so loads
// write in program order. A slot is kept until each of its words has returned
// or been dropped, so no read is left in flight to a slot that was given up.
`include "nvp_assert.svh"

module nvp_lsu_return
  import nvp_pkg::*;
  import nvp_lsu_pkg::*;
#(
    parameter int unsigned Lanes = NVP_LANES
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                               alloc_valid_i,
    input  nvp_lsu_info_t                      alloc_info_i,
    output logic                               alloc_ready_o,
    output logic          [NVP_LSU_SLOT_W-1:0] alloc_slot_o,

    input logic          [NVP_TCM_BANKS-1:0]       ret_valid_i,
    input nvp_lsu_rtag_t [NVP_TCM_BANKS-1:0]       ret_tag_i,
    input logic          [NVP_TCM_BANKS-1:0][31:0] ret_data_i,

    // squashed load words dropped from the bank queues
    input logic          [NVP_TCM_BANKS-1:0] drop_i,
    input nvp_lsu_rtag_t [NVP_TCM_BANKS-1:0] drop_tag_i,

    input  nvp_horizon_t                                       horizon_i,
    input  nvp_squash_t                                        squash_i,
    output logic         [NVP_LSU_RETURN_DEPTH-1:0][Lanes-1:0] live_o,
    output nvp_wrreq_t                                         wrreq_o,
    output logic         [               Lanes-1:0][     31:0] wr_data_o,
    input  logic                                               wr_gnt_i,
    output nvp_done_t                                          load_done_o,
    output logic                                               empty_o
);

  localparam int unsigned Depth = NVP_LSU_RETURN_DEPTH;
  localparam int unsigned SlotW = NVP_LSU_SLOT_W;
  localparam int unsigned LaneW = $clog2(Lanes);

  logic          [Depth-1:0]            valid_q;
  logic          [Depth-1:0]            dead_q;
  nvp_lsu_info_t                        info_q      [Depth];
  logic          [Depth-1:0][Lanes-1:0] arrived_q;
  logic          [Depth-1:0][Lanes-1:0] left_q;
  logic          [Lanes-1:0][     31:0] data_q      [Depth];
  logic          [SlotW-1:0]            head_q;
  logic          [SlotW-1:0]            tail_q;
  nvp_lsu_info_t                        head_info;
  logic                                 retire;
  logic                                 dead_retire;

  assign alloc_ready_o = !valid_q[tail_q];
  assign alloc_slot_o = tail_q;
  assign head_info = info_q[head_q];

  // Lanes still wanted after this cycle's squash
  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      live_o[slot] = valid_q[slot] ? Lanes'(
          nvp_squash_mask(squash_i, info_q[slot].tag, info_q[slot].group, info_q[slot].mask)) : '0;
    end
  end

  // Crossbar from the banks to the lanes
  // Each lane has a port for the low half of the banks and one for the high
  // half, and the bank queues send at most one word per lane and half.
  localparam int unsigned Half = NVP_TCM_BANKS / 2;

  logic [1:0][Lanes-1:0] port_valid;
  logic [1:0][Lanes-1:0][Half-1:0] port_select;
  logic [1:0][Lanes-1:0][SlotW-1:0] port_slot;
  logic [1:0][Lanes-1:0][31:0] port_data;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        port_slot[half][lane] = '0;
        port_data[half][lane] = '0;
        for (int b = 0; b < Half; b++) begin
          port_select[half][lane][b] = ret_valid_i[half*Half+b] &&
              (ret_tag_i[half*Half+b].lane[LaneW-1:0] == LaneW'(lane));
          if (port_select[half][lane][b]) begin
            port_slot[half][lane] = port_slot[half][lane] | ret_tag_i[half*Half+b].slot;
            port_data[half][lane] = port_data[half][lane] | ret_data_i[half*Half+b];
          end
        end
        port_valid[half][lane] = port_select[half][lane] != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Depth; slot++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (port_valid[0][lane] && (port_slot[0][lane] == SlotW'(slot))) begin
          data_q[slot][lane] <= port_data[0][lane];
        end else if (port_valid[1][lane] && (port_slot[1][lane] == SlotW'(slot))) begin
          data_q[slot][lane] <= port_data[1][lane];
        end
      end
    end
  end

  // Slot state
  // A slot stays until every word of its group has returned or been dropped,
  // because the banks look up squashed lanes by slot and a squashed lane may
  // still have a read in flight. A squashed slot then leaves without a write.
  logic head_left;

  assign head_left = &(left_q[head_q] | arrived_q[head_q]);
  assign dead_retire = valid_q[head_q] && dead_q[head_q] && head_left;
  assign retire = (wrreq_o.valid && wr_gnt_i) || dead_retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dead_q <= '0;
      arrived_q <= '0;
      left_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (port_valid[half][lane]) begin
            arrived_q[port_slot[half][lane]][lane] <= 1'b1;
          end
        end
      end
      for (int b = 0; b < NVP_TCM_BANKS; b++) begin
        if (drop_i[b]) begin
          left_q[drop_tag_i[b].slot][drop_tag_i[b].lane[LaneW-1:0]] <= 1'b1;
        end
      end
      if (squash_i.valid) begin
        for (int slot = 0; slot < Depth; slot++) begin
          if (live_o[slot] == '0) dead_q[slot] <= 1'b1;
        end
      end
      if (alloc_valid_i) begin
        dead_q[tail_q] <= 1'b0;
        valid_q[tail_q] <= 1'b1;
        arrived_q[tail_q] <= '0;
        left_q[tail_q] <= ~alloc_info_i.mask[Lanes-1:0];
        tail_q <= tail_q + 1'b1;
      end
      if (retire) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (squash_i.valid) begin
      for (int slot = 0; slot < Depth; slot++) begin
        info_q[slot].mask <= NVP_LANES'(live_o[slot]);
      end
    end
    if (alloc_valid_i) begin
      info_q[tail_q] <= alloc_info_i;
    end
  end

  // Register file write of the oldest slot
  always_comb begin
    wrreq_o.valid = valid_q[head_q] && !dead_q[head_q] && head_left &&
        (&(arrived_q[head_q] | ~head_info.mask[Lanes-1:0])) &&
        nvp_may_write(horizon_i, head_info.tag, head_info.group);
    wrreq_o.tag = head_info.tag;
    wrreq_o.vreg = head_info.vd;
    wrreq_o.group = head_info.group;
    wrreq_o.mask = head_info.mask;
  end

  assign wr_data_o = data_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_done_o <= '0;
    end else begin
      load_done_o.valid <= retire && !dead_retire && head_info.last;
      load_done_o.tag   <= head_info.tag;
    end
  end

  // A squashed slot only waits for its words to leave the bank queues
  assign empty_o = (valid_q & ~dead_q) == '0;

  // Unused fields of the group record
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_info;
  assign unused_info = ^{head_info.first, head_info.store, head_info.nowatch};
  /* verilator lint_on UNUSEDSIGNAL */

  // The checks sample rst_ni through disable iff, beside the asynchronous
  // resets of the flops, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar b = 0; b < NVP_TCM_BANKS; b++) begin : g_check
    `NVP_ASSERT(ReturnToLiveSlot, ret_valid_i[b] |-> valid_q[ret_tag_i[b].slot])
    `NVP_ASSERT(ReturnOnce,
                ret_valid_i[b] |-> !arrived_q[ret_tag_i[b].slot][ret_tag_i[b].lane[LaneW-1:0]])
    `NVP_ASSERT(ReturnOnPort,
                ret_valid_i[b] |-> $onehot(port_select[b/Half][ret_tag_i[b].lane[LaneW-1:0]]))
  end
  for (genvar b = 0; b < NVP_TCM_BANKS; b++) begin : g_drop_check
    `NVP_ASSERT(DropFromLiveSlot,
                drop_i[b] |-> valid_q[drop_tag_i[b].slot] &&
                                   !left_q[drop_tag_i[b].slot][drop_tag_i[b].lane[LaneW-1:0]])
  end
  `NVP_ASSERT(NoOverflow, alloc_valid_i |-> alloc_ready_o)
  `NVP_ASSERT(NoAllocOnSquash, squash_i.valid |-> !alloc_valid_i)
  `NVP_ASSERT(GrantOnRequest, wr_gnt_i |-> wrreq_o.valid)
  `NVP_ASSERT(RequestHeld,
              wrreq_o.valid && !wr_gnt_i && !squash_i.valid |=> wrreq_o.valid && $stable(wrreq_o))
  `NVP_ASSERT_KNOWN(RequestKnown, wrreq_o.valid)
  `NVP_COVER(WriteStalled, wrreq_o.valid && !wr_gnt_i)
  `NVP_COVER(BothPorts, (port_valid[0] & port_valid[1]) != '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
