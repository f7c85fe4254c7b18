// Write side of the AXI slave: bursts in order through an eight-beat ring
//
// Each accepted W beat takes the next entry with its address, its strobes cut
// to the beat's byte lanes, and its data. The scheduler plans a prefix of the
// waiting entries at phase 3 and the banks write them in phase 0. Beats of the
// same 64-bit word merge into the newest entry while their words are within
// its own and the banks are not writing it in this cycle, so narrow and FIXED
// bursts fill entries as wide as full-width ones. A burst whose last beat is
// in joins the response queue, and its B is sent once the entries ahead of
// that point have been written.
`include "nvp_assert.svh"

module nvp_tcm_axi_write
  import nvp_pkg::*;
  import nvp_tcm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // write address
    input  nvp_axi_addr_t aw_i,
    input  logic          awvalid_i,
    output logic          awready_o,

    // write data
    input  logic [NVP_AXI_DATA_W-1:0] wdata_i,
    input  logic [NVP_AXI_STRB_W-1:0] wstrb_i,
    input  logic                      wlast_i,
    input  logic                      wvalid_i,
    output logic                      wready_o,

    // write response
    output logic [NVP_AXI_ID_W-1:0] bid_o,
    output logic [             1:0] bresp_o,
    output logic                    bvalid_o,
    input  logic                    bready_i,

    // slot plan, oldest waiting beat first
    output logic          [NVP_AXI_BEATS-1:0]                     candidate_valid_o,
    output nvp_axi_beat_t [NVP_AXI_BEATS-1:0]                     candidate_o,
    output logic          [NVP_AXI_BEATS-1:0][NVP_AXI_BEAT_W-1:0] candidate_entry_o,
    input  logic                                                  plan_i,
    input  logic          [ NVP_AXI_BEAT_W:0]                     plan_count_i,
    input  logic                                                  all_planned_i,

    // ring entries, which the banks write in phase 0
    input  logic                                         slot_i,
    output logic [NVP_AXI_BEATS-1:0][NVP_AXI_DATA_W-1:0] entry_data_o,
    output logic [NVP_AXI_BEATS-1:0][NVP_AXI_STRB_W-1:0] entry_strb_o
);

  localparam int unsigned Beats = NVP_AXI_BEATS;
  localparam int unsigned Responses = NVP_AXI_BEATS;

  logic                                                   busy_q;
  logic                                                   error_q;
  logic                                                   next_valid_q;
  logic                                                   awready_q;
  logic                                                   wready_q;
  nvp_axi_addr_t                                          next_q;
  logic          [  NVP_AXI_ID_W-1:0]                     id_q;
  nvp_axi_ptr_t                                           head_q;
  nvp_axi_ptr_t                                           plan_q;
  nvp_axi_ptr_t                                           tail_q;
  nvp_axi_beat_t [         Beats-1:0]                     beat_q;
  logic          [         Beats-1:0][NVP_AXI_STRB_W-1:0] strb_q;
  logic          [         Beats-1:0][NVP_AXI_DATA_W-1:0] data_q;

  // Data handshake
  nvp_axi_beat_t                                          beat;
  logic                                                   ring_empty;
  logic                                                   ring_full;
  logic                                                   queue_full;
  logic                                                   newest_planned;
  logic                                                   merge;
  logic                                                   accept;
  logic                                                   store;
  logic                                                   finish;
  logic          [NVP_AXI_BEAT_W-1:0]                     tail;
  logic          [NVP_AXI_BEAT_W-1:0]                     newest;
  logic          [NVP_AXI_STRB_W-1:0]                     strobes;

  assign tail = tail_q[NVP_AXI_BEAT_W-1:0];
  assign newest = tail - 1'b1;
  assign ring_empty = tail_q == head_q;
  assign ring_full = (tail_q - head_q) == (NVP_AXI_BEAT_W + 1)'(Beats);
  assign newest_planned = !ring_empty && plan_q == tail_q;
  // The plan enables banks from the entry's words, so a merge may not widen them
  assign merge = !ring_empty && !(slot_i && newest_planned) && beat_q[newest].dword == beat.dword &&
                 (beat.words & ~beat_q[newest].words) == '0;
  assign wready_o = wready_q;
  assign accept = wvalid_i && wready_q;
  assign store = accept && !beat.error;
  assign finish = accept && beat.last;
  assign strobes = wstrb_i & beat.lanes;

  // Address handshake. A burst goes straight to the generator when the
  // generator is free or takes its last beat in this cycle, otherwise it
  // waits in next_q. AWREADY has its own flop, equal to !next_valid_q except
  // in the first cycle after reset.
  logic          take;
  logic          start;
  logic          next_valid_d;
  nvp_axi_addr_t start_burst;
  nvp_axi_beat_t next_beat;

  assign awready_o = awready_q;
  assign take = awvalid_i && awready_q;
  assign start = (!busy_q || finish) && (next_valid_q || take);
  assign start_burst = next_valid_q ? next_q : aw_i;
  assign next_valid_d = (next_valid_q || take) && !start;

  nvp_tcm_axi_addr u_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start),
      .addr_i     (start_burst.addr),
      .len_i      (start_burst.len),
      .size_i     (start_burst.size),
      .burst_i    (start_burst.burst),
      .step_i     (accept),
      .beat_o     (beat),
      .next_beat_o(next_beat)
  );

  // Candidates and planned entries
  nvp_axi_ptr_t waiting;
  nvp_axi_ptr_t written;

  assign waiting = tail_q - plan_q;
  assign written = slot_i ? plan_q - head_q : '0;

  for (genvar i = 0; i < Beats; i++) begin : g_candidate
    logic [NVP_AXI_BEAT_W-1:0] position;

    assign position = plan_q[NVP_AXI_BEAT_W-1:0] + NVP_AXI_BEAT_W'(i);
    assign candidate_valid_o[i] = nvp_axi_ptr_t'(i) < waiting;
    assign candidate_o[i] = beat_q[position];
    assign candidate_entry_o[i] = position;
  end

  assign entry_data_o = data_q;
  assign entry_strb_o = strb_q;

  // Response queue. Each burst counts down the entries that were in the ring
  // when its last beat came in, and its B is due at zero.
  logic         [  NVP_AXI_ID_W-1:0] queue_id_q   [Responses];
  logic                              queue_error_q[Responses];
  nvp_axi_ptr_t                      queue_ahead_q[Responses];
  nvp_axi_ptr_t                      queue_head_q;
  nvp_axi_ptr_t                      queue_tail_q;
  nvp_axi_ptr_t                      ahead;
  logic         [NVP_AXI_BEAT_W-1:0] queue_head;
  logic                              respond;

  assign ahead = (tail_q + nvp_axi_ptr_t'(store && !merge)) - (slot_i ? plan_q : head_q);
  assign queue_head = queue_head_q[NVP_AXI_BEAT_W-1:0];
  assign queue_full = (queue_tail_q - queue_head_q) == (NVP_AXI_BEAT_W + 1)'(Responses);
  assign bvalid_o = queue_tail_q != queue_head_q && queue_ahead_q[queue_head] == '0;
  assign bid_o = queue_id_q[queue_head];
  assign bresp_o = queue_error_q[queue_head] ? NVP_AXI_SLVERR : NVP_AXI_OKAY;
  assign respond = bvalid_o && bready_i;

  // WREADY for the next cycle. The data handshake rule is applied to the
  // state after this edge, so the flop holds what a gate on that state
  // would give, and W keeps one beat per cycle without a skid register.
  nvp_axi_ptr_t                       tail_d;
  nvp_axi_ptr_t                       head_d;
  nvp_axi_ptr_t                       plan_d;
  nvp_axi_ptr_t                       queue_tail_d;
  nvp_axi_ptr_t                       queue_head_d;
  logic         [NVP_AXI_DWORD_W-1:0] newest_dword_d;
  logic         [                1:0] newest_words_d;
  logic                               busy_d;
  logic                               merge_d;
  logic                               ring_full_d;
  logic                               queue_full_d;
  logic                               wready_d;

  assign tail_d = tail_q + nvp_axi_ptr_t'(store && !merge);
  assign head_d = slot_i ? plan_q : head_q;
  assign plan_d = plan_i ? plan_q + plan_count_i : plan_q;
  assign queue_tail_d = queue_tail_q + nvp_axi_ptr_t'(finish);
  assign queue_head_d = queue_head_q + nvp_axi_ptr_t'(respond);
  assign busy_d = start || (busy_q && !finish);
  assign newest_dword_d = store && !merge ? beat.dword : beat_q[newest].dword;
  assign newest_words_d = store && !merge ? beat.words : beat_q[newest].words;

  // The phase counter runs freely, so the cycle after the plan is the slot.
  // plan_d reaches tail_d exactly when the plan takes every waiting beat and
  // no new entry comes in, and that form leaves the plan's adder off WREADY.
  logic newest_planned_d;

  assign newest_planned_d = plan_i && all_planned_i && !(store && !merge);
  assign merge_d = tail_d != head_d && !newest_planned_d &&
                   newest_dword_d == next_beat.dword && (next_beat.words & ~newest_words_d) == '0;
  assign ring_full_d = (tail_d - head_d) == (NVP_AXI_BEAT_W + 1)'(Beats);
  assign queue_full_d = (queue_tail_d - queue_head_d) == (NVP_AXI_BEAT_W + 1)'(Responses);
  assign wready_d = busy_d && (next_beat.error || merge_d || !ring_full_d) &&
                    !(next_beat.last && queue_full_d);

  // The strobes are cut to the lanes only once the beat is taken
  logic unused_next_lanes;
  assign unused_next_lanes = ^next_beat.lanes;

  // Burst and ring control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      error_q <= 1'b0;
      next_valid_q <= 1'b0;
      awready_q <= 1'b0;
      wready_q <= 1'b0;
      id_q <= '0;
      head_q <= '0;
      plan_q <= '0;
      tail_q <= '0;
      queue_head_q <= '0;
      queue_tail_q <= '0;
      for (int q = 0; q < Responses; q++) begin
        queue_ahead_q[q] <= '0;
      end
    end else begin
      if (accept) begin
        error_q <= error_q || beat.error;
      end
      if (start) begin
        error_q <= 1'b0;
        id_q <= start_burst.id;
      end
      busy_q <= busy_d;
      next_valid_q <= next_valid_d;
      awready_q <= !next_valid_d;
      wready_q <= wready_d;
      tail_q <= tail_d;
      plan_q <= plan_d;
      head_q <= head_d;
      for (int q = 0; q < Responses; q++) begin
        queue_ahead_q[q] <= queue_ahead_q[q] > written ? queue_ahead_q[q] - written : '0;
      end
      if (finish) begin
        queue_ahead_q[queue_tail_q[NVP_AXI_BEAT_W-1:0]] <= ahead;
      end
      queue_tail_q <= queue_tail_d;
      queue_head_q <= queue_head_d;
    end
  end

  // Waiting burst, response IDs and ring payload. A merged beat replaces the
  // bytes it strobes.
  always_ff @(posedge clk_i) begin
    if (take && !start) begin
      next_q <= aw_i;
    end
    if (finish) begin
      queue_id_q[queue_tail_q[NVP_AXI_BEAT_W-1:0]] <= id_q;
      queue_error_q[queue_tail_q[NVP_AXI_BEAT_W-1:0]] <= error_q || beat.error;
    end
    if (store && merge) begin
      for (int k = 0; k < NVP_AXI_STRB_W; k++) begin
        if (strobes[k]) begin
          data_q[newest][8*k+:8] <= wdata_i[8*k+:8];
        end
      end
      strb_q[newest] <= strb_q[newest] | strobes;
    end else if (store) begin
      beat_q[tail] <= beat;
      strb_q[tail] <= strobes;
      data_q[tail] <= wdata_i;
    end
  end

  // Channel checks
  `NVP_ASSERT(NewestPlannedAhead, newest_planned_d == (plan_i && plan_d == tail_d))
  `NVP_ASSERT(AwValidHeld, awvalid_i && !awready_o |=> awvalid_i)
  `NVP_ASSERT(AwStable, awvalid_i && !awready_o |=> $stable(aw_i))
  `NVP_ASSERT(WValidHeld, wvalid_i && !wready_o |=> wvalid_i)
  `NVP_ASSERT(WStable, wvalid_i && !wready_o |=> $stable({wdata_i, wstrb_i, wlast_i}))
  `NVP_ASSERT(WLastOnLastBeat, accept |-> wlast_i == beat.last)
  `NVP_ASSERT(BValidHeld, bvalid_o && !bready_i |=> bvalid_o)
  `NVP_ASSERT(BStable, bvalid_o && !bready_i |=> $stable({bid_o, bresp_o}))
  `NVP_ASSERT(AheadWithinRing, finish |-> ahead <= (NVP_AXI_BEAT_W + 1)'(Beats))
  `NVP_ASSERT(QueueBounded, (queue_tail_q - queue_head_q) <= (NVP_AXI_BEAT_W + 1)'(Responses))
  `NVP_ASSERT(WaitingBehindBusy, next_valid_q |-> busy_q)
  `NVP_ASSERT(RingBounded, (tail_q - head_q) <= (NVP_AXI_BEAT_W + 1)'(Beats))
  `NVP_ASSERT(PlanWithinRing, plan_i |-> plan_count_i <= waiting)
  `NVP_ASSERT(NothingPlannedAtPlan, plan_i |-> plan_q == head_q)
  `NVP_ASSERT_KNOWN(AwValidKnown, awvalid_i)
  `NVP_ASSERT_KNOWN(WValidKnown, wvalid_i)
  `NVP_ASSERT_KNOWN(BReadyKnown, bready_i)
  `NVP_ASSERT_KNOWN(AwKnown, awvalid_i ? aw_i : '0)
  `NVP_ASSERT_KNOWN(WKnown, wvalid_i ? {wstrb_i, wlast_i} : '0)
`ifndef SYNTHESIS
  // B against its entries, counted apart from the countdown that drives
  // BVALID: entries in at the tail and out at the slot on wide counters, and
  // the count in at each burst's WLAST handshake
  int unsigned entries_in_q;
  int unsigned entries_out_q;
  int unsigned burst_end_q[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_in_q <= 0;
      entries_out_q <= 0;
      burst_end_q.delete();
    end else begin
      entries_in_q <= entries_in_q + 32'(store && !merge);
      entries_out_q <= entries_out_q + 32'(written);
      if (bvalid_o && bready_i && burst_end_q.size() != 0) begin
        void'(burst_end_q.pop_front());
      end
      if (wvalid_i && wready_o && wlast_i) begin
        burst_end_q.push_back(entries_in_q + 32'(store && !merge));
      end
    end
  end

  `NVP_ASSERT(BAfterItsEntries,
              bvalid_o |-> burst_end_q.size() != 0 && entries_out_q >= burst_end_q[0])
`endif
  `NVP_ASSERT(WReadyAhead, wready_o == (busy_q && (beat.error || merge || !ring_full) &&
                                        !(beat.last && queue_full)))
  `NVP_COVER(AwReadyWithoutValid, awready_o && !awvalid_i)
  `NVP_COVER(WBackpressure, wvalid_i && !wready_o && busy_q)
  `NVP_COVER(FixedMerge, store && merge)
  `NVP_COVER(BurstWaits, take && !start)
  `NVP_COVER(BurstsBackToBack, finish && start)
  `NVP_COVER(ResponseQueueFull, queue_full)

endmodule
