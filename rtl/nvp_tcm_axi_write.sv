// Write side of the AXI slave: one burst at a time through an eight-beat ring
//
// Each accepted W beat takes the next entry with its address, its strobes
// cut to the beat's byte lanes, and its data. The scheduler plans a prefix of
// the waiting entries at phase 3 and the banks write them in phase 0. Beats of
// the same 64-bit word merge into the newest entry while their words are
// within its own and the banks are not writing it in this cycle, so narrow and
// FIXED bursts fill entries as wide as full-width ones. B follows once every
// beat has been accepted and written.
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
    output logic          [NVP_AXI_BEATS-1:0] candidate_valid_o,
    output nvp_axi_beat_t [NVP_AXI_BEATS-1:0] candidate_o,
    input  logic                              plan_i,
    input  logic          [ NVP_AXI_BEAT_W:0] plan_count_i,

    // planned entries in phase 0, oldest first
    input  logic                                         slot_i,
    output logic [NVP_AXI_BEATS-1:0][NVP_AXI_DATA_W-1:0] slot_data_o,
    output logic [NVP_AXI_BEATS-1:0][NVP_AXI_STRB_W-1:0] slot_strb_o
);

  localparam int unsigned Beats = NVP_AXI_BEATS;

  logic                                                 active_q;
  logic                                                 received_q;
  logic                                                 error_q;
  logic                                                 bvalid_q;
  logic          [NVP_AXI_ID_W-1:0]                     id_q;
  nvp_axi_ptr_t                                         head_q;
  nvp_axi_ptr_t                                         plan_q;
  nvp_axi_ptr_t                                         tail_q;
  nvp_axi_beat_t [       Beats-1:0]                     beat_q;
  logic          [       Beats-1:0][NVP_AXI_STRB_W-1:0] strb_q;
  logic          [       Beats-1:0][NVP_AXI_DATA_W-1:0] data_q;

  // Address handshake
  logic                                                 start;

  assign awready_o = rst_ni && awvalid_i && !active_q;
  assign start = awvalid_i && awready_o;

  // Data handshake
  nvp_axi_beat_t beat;
  logic ring_empty;
  logic ring_full;
  logic newest_planned;
  logic merge;
  logic accept;
  logic store;
  logic [NVP_AXI_BEAT_W-1:0] tail;
  logic [NVP_AXI_BEAT_W-1:0] newest;
  logic [NVP_AXI_STRB_W-1:0] strobes;

  assign tail = tail_q[NVP_AXI_BEAT_W-1:0];
  assign newest = tail - 1'b1;
  assign ring_empty = tail_q == head_q;
  assign ring_full = (tail_q - head_q) == (NVP_AXI_BEAT_W + 1)'(Beats);
  assign newest_planned = !ring_empty && plan_q == tail_q;
  // The plan enables banks from the entry's words, so a merge may not widen them
  assign merge = !ring_empty && !(slot_i && newest_planned) && beat_q[newest].dword == beat.dword &&
                 (beat.words & ~beat_q[newest].words) == '0;
  assign wready_o = rst_ni && active_q && !received_q && (beat.error || merge || !ring_full);
  assign accept = wvalid_i && wready_o;
  assign store = accept && !beat.error;
  assign strobes = wstrb_i & beat.lanes;

  nvp_tcm_axi_addr u_addr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start),
      .addr_i (aw_i.addr),
      .len_i  (aw_i.len),
      .size_i (aw_i.size),
      .burst_i(aw_i.burst),
      .step_i (accept),
      .beat_o (beat)
  );

  // Candidates and planned entries
  nvp_axi_ptr_t waiting;

  assign waiting = tail_q - plan_q;

  for (genvar i = 0; i < Beats; i++) begin : g_candidate
    logic [NVP_AXI_BEAT_W-1:0] position;
    logic [NVP_AXI_BEAT_W-1:0] slot_position;

    assign position = plan_q[NVP_AXI_BEAT_W-1:0] + NVP_AXI_BEAT_W'(i);
    assign slot_position = head_q[NVP_AXI_BEAT_W-1:0] + NVP_AXI_BEAT_W'(i);
    assign candidate_valid_o[i] = nvp_axi_ptr_t'(i) < waiting;
    assign candidate_o[i] = beat_q[position];
    assign slot_data_o[i] = data_q[slot_position];
    assign slot_strb_o[i] = strb_q[slot_position];
  end

  // Response
  logic respond;

  assign respond = active_q && received_q && ring_empty && !bvalid_q;
  assign bvalid_o = bvalid_q;
  assign bid_o = id_q;
  assign bresp_o = error_q ? NVP_AXI_SLVERR : NVP_AXI_OKAY;

  // Burst and ring control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      received_q <= 1'b0;
      error_q <= 1'b0;
      bvalid_q <= 1'b0;
      id_q <= '0;
      head_q <= '0;
      plan_q <= '0;
      tail_q <= '0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        id_q <= aw_i.id;
      end
      if (accept) begin
        received_q <= beat.last;
        error_q <= error_q || beat.error;
      end
      if (store && !merge) begin
        tail_q <= tail_q + 1'b1;
      end
      if (plan_i) begin
        plan_q <= plan_q + plan_count_i;
      end
      if (slot_i) begin
        head_q <= plan_q;
      end
      if (respond) begin
        bvalid_q <= 1'b1;
      end
      if (bvalid_q && bready_i) begin
        bvalid_q <= 1'b0;
        active_q <= 1'b0;
        received_q <= 1'b0;
        error_q <= 1'b0;
      end
    end
  end

  // Ring payload. A merged beat replaces the bytes it strobes.
  always_ff @(posedge clk_i) begin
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
  `NVP_ASSERT(AwValidHeld, awvalid_i && !awready_o |=> awvalid_i)
  `NVP_ASSERT(AwStable, awvalid_i && !awready_o |=> $stable(aw_i))
  `NVP_ASSERT(WValidHeld, wvalid_i && !wready_o |=> wvalid_i)
  `NVP_ASSERT(WStable, wvalid_i && !wready_o |=> $stable({wdata_i, wstrb_i, wlast_i}))
  `NVP_ASSERT(WLastOnLastBeat, accept |-> wlast_i == beat.last)
  `NVP_ASSERT(BValidHeld, bvalid_o && !bready_i |=> bvalid_o)
  `NVP_ASSERT(BStable, bvalid_o && !bready_i |=> $stable({bid_o, bresp_o}))
  `NVP_ASSERT(BAfterLastBeat, bvalid_o |-> active_q && received_q && ring_empty)
  `NVP_ASSERT(OneResponsePerBurst, bvalid_o && bready_i |=> !bvalid_o)
  `NVP_ASSERT(RingBounded, (tail_q - head_q) <= (NVP_AXI_BEAT_W + 1)'(Beats))
  `NVP_ASSERT(PlanWithinRing, plan_i |-> plan_count_i <= waiting)
  `NVP_ASSERT(NothingPlannedAtPlan, plan_i |-> plan_q == head_q)
  `NVP_ASSERT_KNOWN(AwValidKnown, awvalid_i)
  `NVP_ASSERT_KNOWN(WValidKnown, wvalid_i)
  `NVP_ASSERT_KNOWN(BReadyKnown, bready_i)
  `NVP_ASSERT_KNOWN(AwKnown, awvalid_i ? aw_i : '0)
  `NVP_ASSERT_KNOWN(WKnown, wvalid_i ? {wstrb_i, wlast_i} : '0)
  `NVP_COVER(WBackpressure, wvalid_i && !wready_o && active_q)
  `NVP_COVER(FixedMerge, store && merge)

endmodule
