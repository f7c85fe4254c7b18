// Per-bank word queues between the load-store unit and the TCM
//
// A group reserves room for all its words in one cycle, and every bank then
// writes one word per cycle at its tail, so a group that puts several words in
// one bank, or meets a bank that holds all the words it can, spills them over
// the next cycles in lane order. Each bank offers its oldest word to the TCM
// and drops a squashed load word at the head without an access. A granted word
// reaches its bank in the next cycle and read data comes back in the cycle
// after that. The return buffer takes one word per lane and half of the banks
// in a cycle, so banks whose oldest words are reads for one lane may wait.
`include "nvp_assert.svh"

module nvp_lsu_bankq
  import nvp_pkg::*;
  import nvp_lsu_pkg::*;
#(
    parameter int unsigned Lanes = NVP_LANES
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                                  enq_valid_i,
    input  logic         [        Lanes-1:0]                      enq_active_i,
    input  logic         [        Lanes-1:0][ NVP_TCM_BANK_W-1:0] enq_bank_i,
    input  logic         [NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] enq_need_i,
    input  nvp_lsu_req_t [        Lanes-1:0]                      enq_req_i,
    output logic                                                  enq_ready_o,

    // lanes of every return slot that are still wanted
    input logic [NVP_LSU_RETURN_DEPTH-1:0][Lanes-1:0] live_i,

    output logic          [NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] free_o,
    output logic          [NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] count_next_o,
    output logic          [NVP_TCM_BANKS-1:0]                      pop_o,
    output logic          [NVP_TCM_BANKS-1:0]                      drop_o,
    output nvp_lsu_rtag_t [NVP_TCM_BANKS-1:0]                      head_tag_o,
    output logic                                                   empty_o,

    output logic [NVP_TCM_BANKS-1:0]                    tcm_req_o,
    output logic [NVP_TCM_BANKS-1:0]                    tcm_we_o,
    output logic [NVP_TCM_BANKS-1:0][NVP_TCM_ROW_W-1:0] tcm_row_o,
    output logic [NVP_TCM_BANKS-1:0][             31:0] tcm_wdata_o,
    input  logic [NVP_TCM_BANKS-1:0]                    tcm_gnt_i,
    input  logic [NVP_TCM_BANKS-1:0]                    tcm_rvalid_i,

    output nvp_lsu_rtag_t [NVP_TCM_BANKS-1:0] ret_tag_o
);

  localparam int unsigned Depth = NVP_LSU_QUEUE_DEPTH;
  localparam int unsigned Entries = NVP_LSU_QUEUE_ENTRIES;
  localparam int unsigned PtrW = NVP_LSU_QUEUE_W;
  localparam int unsigned TagW = $bits(nvp_lsu_rtag_t);
  localparam int unsigned LaneW = $clog2(Lanes);

  // Words of the group still to be written
  logic                                                 spill;
  logic         [        Lanes-1:0]                     rest_q;
  logic         [        Lanes-1:0][NVP_TCM_BANK_W-1:0] spill_bank_q;
  nvp_lsu_req_t [        Lanes-1:0]                     spill_req_q;
  logic         [        Lanes-1:0]                     active;
  logic         [        Lanes-1:0][NVP_TCM_BANK_W-1:0] bank;
  nvp_lsu_req_t [        Lanes-1:0]                     req;
  logic         [        Lanes-1:0]                     first;
  logic         [        Lanes-1:0]                     taken;
  logic         [NVP_TCM_BANKS-1:0]                     space;

  assign spill = rest_q != '0;
  assign enq_ready_o = !spill;

  always_comb begin
    active = spill ? rest_q : (enq_valid_i ? enq_active_i : '0);
    bank = spill ? spill_bank_q : enq_bank_i;
    req = spill ? spill_req_q : enq_req_i;
  end

  // The lowest waiting lane of every bank goes in now
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      first[lane] = active[lane];
      for (int other = 0; other < lane; other++) begin
        if (active[other] && (bank[other] == bank[lane])) begin
          first[lane] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_q <= '0;
    end else begin
      rest_q <= active & ~taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!spill) begin
      spill_bank_q <= enq_bank_i;
      spill_req_q  <= enq_req_i;
    end
  end

  // Word of each bank
  logic [NVP_TCM_BANKS-1:0] fill;
  nvp_lsu_req_t [NVP_TCM_BANKS-1:0] word;

  // Only one lane per bank is first, so the select is one-hot and an AND-OR
  // of the lanes is enough
  always_comb begin
    for (int b = 0; b < NVP_TCM_BANKS; b++) begin
      fill[b] = 1'b0;
      word[b] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (first[lane] && (bank[lane] == NVP_TCM_BANK_W'(b))) begin
          fill[b] = space[b];
          word[b] = word[b] | req[lane];
        end
      end
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      taken[lane] = first[lane] && space[bank[lane]];
    end
  end

  // Queue storage
  // count_q covers every reserved word and pending_q those not yet written.
  logic [NVP_TCM_BANKS-1:0][PtrW-1:0] head_q;
  logic [NVP_TCM_BANKS-1:0][PtrW-1:0] write_q;
  logic [NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] count_q;
  logic [NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] pending_q;
  nvp_lsu_req_t [NVP_TCM_BANKS-1:0] head_req;

  for (genvar b = 0; b < NVP_TCM_BANKS; b++) begin : g_bank
    nvp_lsu_req_t [Entries-1:0] entry_q;

    always_ff @(posedge clk_i) begin
      if (fill[b]) begin
        entry_q[write_q[b]] <= word[b];
      end
    end

    assign head_req[b] = entry_q[head_q[b]];
  end

  // Oldest word of each bank
  // A load word whose lane was squashed leaves without a request. Its slot
  // stays allocated until the word is gone, so the lookup always finds the
  // right slot.
  logic [NVP_TCM_BANKS-1:0] head_valid;
  logic [NVP_TCM_BANKS-1:0] head_dead;
  logic [NVP_TCM_BANKS-1:0] wants_read;
  logic [NVP_TCM_BANKS-1:0] lower;
  logic [NVP_TCM_BANKS-1:0] read_ok;

  always_comb begin
    for (int b = 0; b < NVP_TCM_BANKS; b++) begin
      head_tag_o[b] = head_req[b].payload[TagW-1:0];
      head_valid[b] = count_q[b] != pending_q[b];
      space[b] = count_q[b] - pending_q[b] < NVP_LSU_COUNT_W'(Entries);
      head_dead[b] = !head_req[b].we && !live_i[head_tag_o[b].slot][head_tag_o[b].lane[LaneW-1:0]];
      wants_read[b] = head_valid[b] && !head_dead[b] && !head_req[b].we;
    end
  end

  // Return lanes
  // The return buffer has two ports per lane, one for each half of the banks.
  // Of the banks in one half whose oldest word is a read for the same lane,
  // the lowest goes ahead. The two groups of a unit-stride stream that can
  // meet sit in different halves, so such a stream is never held here.
  always_comb begin
    for (int b = 0; b < NVP_TCM_BANKS; b++) begin
      lower[b] = 1'b0;
      for (int other = 0; other < NVP_TCM_BANKS; other++) begin
        if ((other < b) && ((other ^ b) < NVP_TCM_BANKS / 2) && wants_read[other] &&
            (head_tag_o[other].lane[LaneW-1:0] == head_tag_o[b].lane[LaneW-1:0])) begin
          lower[b] = 1'b1;
        end
      end
      read_ok[b] = wants_read[b] && !lower[b];
    end
  end

  always_comb begin
    for (int b = 0; b < NVP_TCM_BANKS; b++) begin
      tcm_req_o[b] = head_valid[b] && !head_dead[b] && (head_req[b].we || read_ok[b]);
      tcm_we_o[b] = tcm_req_o[b] && head_req[b].we;
      tcm_row_o[b] = head_req[b].row;
      tcm_wdata_o[b] = head_req[b].payload;
      drop_o[b] = head_valid[b] && head_dead[b];
      pop_o[b] = (tcm_req_o[b] && tcm_gnt_i[b]) || drop_o[b];
      count_next_o[b] = count_q[b] + enq_need_i[b] - NVP_LSU_COUNT_W'(pop_o[b]);
      free_o[b] = NVP_LSU_COUNT_W'(Depth) - count_q[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      write_q   <= '0;
      count_q   <= '0;
      pending_q <= '0;
    end else begin
      for (int b = 0; b < NVP_TCM_BANKS; b++) begin
        if (pop_o[b]) begin
          head_q[b] <= head_q[b] + 1'b1;
        end
        if (fill[b]) begin
          write_q[b] <= write_q[b] + 1'b1;
        end
        count_q[b]   <= count_next_o[b];
        pending_q[b] <= pending_q[b] + enq_need_i[b] - NVP_LSU_COUNT_W'(fill[b]);
      end
    end
  end

  // Words on their way to the banks. A store word has landed only at the end
  // of the cycle after its grant, and read data returns one cycle later still.
  logic [NVP_TCM_BANKS-1:0] write_sent_q;
  logic [NVP_TCM_BANKS-1:0] read_sent_q;
  logic [NVP_TCM_BANKS-1:0] read_pending_q;
  nvp_lsu_rtag_t [NVP_TCM_BANKS-1:0] sent_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_sent_q   <= '0;
      read_sent_q    <= '0;
      read_pending_q <= '0;
    end else begin
      write_sent_q   <= tcm_gnt_i & tcm_req_o & tcm_we_o;
      read_sent_q    <= tcm_gnt_i & tcm_req_o & ~tcm_we_o;
      read_pending_q <= read_sent_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NVP_TCM_BANKS; b++) begin
      if (tcm_req_o[b] && tcm_gnt_i[b] && !tcm_we_o[b]) begin
        sent_tag_q[b] <= head_tag_o[b];
      end
      if (read_sent_q[b]) begin
        ret_tag_o[b] <= sent_tag_q[b];
      end
    end
  end

  assign empty_o = (count_q == '0) && !spill && write_sent_q == '0;

  // The checks sample rst_ni through disable iff, beside the asynchronous
  // resets of the flops, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar b = 0; b < NVP_TCM_BANKS; b++) begin : g_check
    `NVP_ASSERT(NoOverflow, enq_valid_i |-> enq_need_i[b] <= free_o[b])
    `NVP_ASSERT(CountInRange, count_q[b] <= NVP_LSU_COUNT_W'(Depth))
    `NVP_ASSERT(PendingInCount, pending_q[b] <= count_q[b])
    `NVP_ASSERT(HeldInEntries, count_q[b] - pending_q[b] <= NVP_LSU_COUNT_W'(Entries))
    `NVP_COVER(DeadWordDropped, head_valid[b] && head_dead[b])
  end
  `NVP_ASSERT(EnqueueWhenReady, enq_valid_i |-> enq_ready_o)
  `NVP_ASSERT(NeedOfGroup, enq_need_i == nvp_lsu_need(enq_valid_i ? NVP_LANES'(enq_active_i) : '0,
                                                      nvp_lsu_banks_t'(enq_bank_i)))
  `NVP_ASSERT(GrantOnRequest, (tcm_gnt_i & ~tcm_req_o) == '0)
  `NVP_ASSERT(ReadReturns, tcm_rvalid_i == read_pending_q)
  `NVP_ASSERT_KNOWN(RequestKnown, {tcm_req_o, tcm_we_o})
  `NVP_COVER(FullGroupOneBank, enq_valid_i && (enq_need_i[0] == NVP_LSU_COUNT_W'(Lanes)))
  `NVP_COVER(Spilled, spill)
  /* verilator lint_on SYNCASYNCNET */

endmodule
