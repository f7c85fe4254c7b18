// Load return buffer of the load-store unit
//
// Every load group takes the next slot when its words enter the bank queues.
// The banks return words in any order, each tagged with its slot and lane, and
// the oldest slot writes the register file once all its lanes are in and the
// horizon allows it. Slots retire in order, so loads write in program order.
`include "nvp_assert.svh"

module nvp_lsu_return
  import nvp_pkg::*;
  import nvp_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                               alloc_valid_i,
    input  nvp_lsu_info_t                      alloc_info_i,
    output logic                               alloc_ready_o,
    output logic          [NVP_LSU_SLOT_W-1:0] alloc_slot_o,

    input logic          [NVP_TCM_BANKS-1:0]       ret_valid_i,
    input nvp_lsu_rtag_t [NVP_TCM_BANKS-1:0]       ret_tag_i,
    input logic          [NVP_TCM_BANKS-1:0][31:0] ret_data_i,

    input  nvp_horizon_t                       horizon_i,
    input  nvp_squash_t                        squash_i,
    output nvp_wrreq_t                         wrreq_o,
    output logic         [NVP_LANES-1:0][31:0] wr_data_o,
    input  logic                               wr_gnt_i,
    output nvp_done_t                          load_done_o,
    output logic                               empty_o
);

  localparam int unsigned Depth = NVP_LSU_RETURN_DEPTH;
  localparam int unsigned SlotW = NVP_LSU_SLOT_W;

  logic          [    Depth-1:0]                valid_q;
  nvp_lsu_info_t                                info_q    [Depth];
  logic          [    Depth-1:0][NVP_LANES-1:0] arrived_q;
  logic          [NVP_LANES-1:0][         31:0] data_q    [Depth];
  logic          [    SlotW-1:0]                head_q;
  logic          [    SlotW-1:0]                tail_q;
  logic          [    Depth-1:0]                dead_q;
  logic          [    Depth-1:0][NVP_LANES-1:0] keep;

  // Allocation and retirement
  logic                                         retire;
  nvp_lsu_info_t                                head_info;

  assign alloc_ready_o = !valid_q[tail_q];
  assign alloc_slot_o = tail_q;
  assign head_info = info_q[head_q];
  // Squashed loads still get their words from the banks, because they are
  // already queued there. Their slots then leave without a write.
  logic dead_retire;

  assign dead_retire = valid_q[head_q] && dead_q[head_q] && (&arrived_q[head_q]);
  assign retire = (wrreq_o.valid && wr_gnt_i) || dead_retire;

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      keep[slot] =
          nvp_squash_mask(squash_i, info_q[slot].tag, info_q[slot].group, info_q[slot].mask);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dead_q <= '0;
      arrived_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      for (int b = 0; b < NVP_TCM_BANKS; b++) begin
        if (ret_valid_i[b]) begin
          arrived_q[ret_tag_i[b].slot][ret_tag_i[b].lane] <= 1'b1;
        end
      end
      if (squash_i.valid) begin
        for (int slot = 0; slot < Depth; slot++) begin
          if (keep[slot] == '0) dead_q[slot] <= 1'b1;
        end
      end
      if (alloc_valid_i) begin
        dead_q[tail_q] <= 1'b0;
        valid_q[tail_q] <= 1'b1;
        arrived_q[tail_q] <= ~alloc_info_i.mask;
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
        info_q[slot].mask <= keep[slot];
      end
    end
    if (alloc_valid_i) begin
      info_q[tail_q] <= alloc_info_i;
    end
    for (int b = 0; b < NVP_TCM_BANKS; b++) begin
      if (ret_valid_i[b]) begin
        data_q[ret_tag_i[b].slot][ret_tag_i[b].lane] <= ret_data_i[b];
      end
    end
  end

  // Register file write of the oldest slot
  always_comb begin
    wrreq_o.valid = valid_q[head_q] && !dead_q[head_q] && (&arrived_q[head_q]) &&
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

  assign empty_o = valid_q == '0;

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
    `NVP_ASSERT(ReturnOnce, ret_valid_i[b] |-> !arrived_q[ret_tag_i[b].slot][ret_tag_i[b].lane])
  end
  `NVP_ASSERT(NoOverflow, alloc_valid_i |-> alloc_ready_o)
  `NVP_ASSERT(NoAllocOnSquash, squash_i.valid |-> !alloc_valid_i)
  `NVP_ASSERT(GrantOnRequest, wr_gnt_i |-> wrreq_o.valid)
  `NVP_ASSERT(RequestHeld,
              wrreq_o.valid && !wr_gnt_i && !squash_i.valid |=> wrreq_o.valid && $stable(wrreq_o))
  `NVP_ASSERT_KNOWN(RequestKnown, wrreq_o.valid)
  `NVP_COVER(WriteStalled, wrreq_o.valid && !wr_gnt_i)
  /* verilator lint_on SYNCASYNCNET */

endmodule
