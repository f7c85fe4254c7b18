// Staging buffer of the permute unit: eight slots of one group each (64
// entries at eight lanes), and a crossbar that reads one entry per lane. Even
// slots are written from one bus and odd slots from the other, so every entry
// has a single source. A map from source group to slot finds the elements
// again, and each entry stays taken until the one output that reads it has
// been picked.
`include "nvp_assert.svh"

module nvp_perm_buffer
  import nvp_pkg::*;
  import nvp_perm_pkg::*;
#(
    parameter int unsigned Lanes = NVP_LANES
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample rst_ni in their disable clause.
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Part 0 is the main part of the group. Part 1 is VS2 of a paired function.
    input  logic                                    write_i,
    input  logic                                    pair_i,
    input  logic [NVP_GROUP_W-1:0]                  group_i,
    input  logic [            1:0][Lanes-1:0]       part_used_i,
    input  logic [            1:0][Lanes-1:0][31:0] part_data_i,
    output logic                                    room_o,

    // The instruction in the drain keeps its slots and its own map.
    input logic hand_over_i,
    input logic flush_i,
    input logic flush_drain_i,
    input logic read_drain_i,

    input  logic [Lanes-1:0]                              read_i,
    input  logic [Lanes-1:0][NVP_GROUP_W+$clog2(Lanes):0] index_i,
    output logic [Lanes-1:0][                       31:0] data_o,
    output logic                                          empty_o
);

  localparam int unsigned Slots = NVP_PERM_SLOTS;
  localparam int unsigned SlotW = NVP_PERM_SLOT_W;
  localparam int unsigned Pairs = Slots / 2;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned ElemW = NVP_GROUP_W + LaneW;
  localparam int unsigned Entries = Slots * Lanes;
  localparam int unsigned EntryW = SlotW + LaneW;

  typedef logic [SlotW-1:0] slot_t;

  logic [Slots-1:0][Lanes-1:0][31:0] entry_q;
  logic [Entries-1:0][31:0] entry_flat;
  logic [Slots-1:0][Lanes-1:0] taken_q;
  slot_t [1:0][NVP_GROUPS-1:0] map_q;
  slot_t [1:0][NVP_GROUPS-1:0] drain_map_q;
  logic [Slots-1:0] drain_slot_q;
  slot_t [1:0][NVP_GROUPS-1:0] read_map;
  logic [Slots-1:0] flushed;

  logic [Slots-1:0] free;
  logic [1:0][Pairs-1:0] free_side;
  logic [1:0] side_free;
  slot_t [1:0] side_slot;
  logic swap;
  logic unpaired_side;
  logic [1:0] side_write;
  logic [1:0][Lanes-1:0] side_used;
  logic [1:0][Lanes-1:0][31:0] side_data;
  logic [Lanes-1:0][EntryW-1:0] entry;
  logic [Entries-1:0] released;

  // Free slots, even ones on side 0 and odd ones on side 1
  always_comb begin
    for (int s = 0; s < Slots; s++) free[s] = taken_q[s] == '0;
    for (int k = 0; k < Pairs; k++) begin
      free_side[0][k] = free[2*k];
      free_side[1][k] = free[2*k+1];
    end
  end

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      side_free[side] = free_side[side] != '0;
      side_slot[side] = slot_t'(side);
      for (int k = Pairs - 1; k >= 0; k--) begin
        if (free_side[side][k]) side_slot[side] = slot_t'(2 * k + side);
      end
    end
  end

  assign room_o = pair_i ? &side_free : |side_free;
  assign empty_o = &free;

  // Side buses
  // Paired groups alternate which side takes VS1. A butterfly at distance 32
  // holds VS2 of groups 0 to 3 until groups 4 to 7 arrive, and with VS2
  // always on one side those four would fill it.
  assign swap = group_i[0];
  assign unpaired_side = !side_free[0];

  always_comb begin
    if (pair_i) begin
      side_write   = {write_i, write_i};
      side_used[0] = part_used_i[swap];
      side_used[1] = part_used_i[!swap];
      side_data[0] = part_data_i[swap];
      side_data[1] = part_data_i[!swap];
    end else begin
      side_write = '0;
      side_write[unpaired_side] = write_i;
      side_used = {2{part_used_i[0]}};
      side_data = {2{part_data_i[0]}};
    end
  end

  // Entries read this cycle
  assign read_map = read_drain_i ? drain_map_q : map_q;

  always_comb begin
    released = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      entry[lane] = {
        read_map[index_i[lane][ElemW]][index_i[lane][ElemW-1:LaneW]], index_i[lane][LaneW-1:0]
      };
      if (read_i[lane]) released[entry[lane]] = 1'b1;
    end
  end

  // Slots to clear at a squash
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      flushed[s] = drain_slot_q[s] ? flush_drain_i : flush_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      drain_slot_q <= '0;
      map_q <= '0;
      drain_map_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (flushed[s]) begin
          taken_q[s] <= '0;
        end else if (side_write[s%2] && side_slot[s%2] == slot_t'(s)) begin
          taken_q[s] <= side_used[s%2];
        end else begin
          taken_q[s] <= taken_q[s] & ~released[s*Lanes+:Lanes];
        end
        if (side_write[s%2] && side_slot[s%2] == slot_t'(s)) begin
          drain_slot_q[s] <= 1'b0;
        end else if (hand_over_i) begin
          drain_slot_q[s] <= 1'b1;
        end
      end
      if (hand_over_i) begin
        drain_map_q <= map_q;
      end
      if (write_i) begin
        map_q[0][group_i] <= pair_i ? side_slot[swap] : side_slot[unpaired_side];
        map_q[1][group_i] <= pair_i ? side_slot[!swap] : side_slot[unpaired_side];
      end
    end
  end

  // Each side's lowest free slot takes that side's data in every cycle, and
  // write_i only decides whether entries are taken. A free slot holds nothing
  // that an output reads, and this way the enables of the entry flops come
  // from the taken bits alone instead of from the input handshake.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (free[s] && side_slot[s%2] == slot_t'(s)) begin
        entry_q[s] <= side_data[s%2];
      end
    end
  end

  // Read crossbar
  // We index the flat entry array. Indexed by slot and then by lane, synthesis
  // builds a 256-bit slot multiplexer per lane first, and the buffer takes
  // more than twice the cells.
  assign entry_flat = entry_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      data_o[lane] = entry_flat[entry[lane]];
    end
  end

  `NVP_ASSERT_KNOWN(WriteKnown, write_i)
  `NVP_ASSERT_KNOWN(ReadKnown, read_i)
  `NVP_ASSERT(WriteWithRoom, !write_i || room_o)
  `NVP_ASSERT(WriteNotFlushed, !(write_i && flush_i))
  `NVP_ASSERT(DrainDroppedWithCurrent, !flush_drain_i || flush_i || (~free & ~drain_slot_q) == '0)

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_check
    `NVP_ASSERT(ReadTaken,
                !read_i[lane] || taken_q[entry[lane][EntryW-1:LaneW]][entry[lane][LaneW-1:0]])
    for (genvar other = lane + 1; other < Lanes; other++) begin : g_other
      `NVP_ASSERT(ReadOnce, !(read_i[lane] && read_i[other]) || entry[lane] != entry[other])
    end
  end

  `NVP_COVER(BufferFull, free == '0)

endmodule
