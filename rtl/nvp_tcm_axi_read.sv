// Read side of the AXI slave: one burst at a time through an eight-beat ring
//
// The address generator writes one beat per cycle into a free entry. At the
// slot plan (phase 3) the scheduler takes a prefix of the entries not yet
// planned, the banks read them in phase 0 and the data lands in the ring in
// phase 1. R returns the entries in order. A beat with an error takes part in
// the plan without a bank and returns zero data with SLVERR.
`include "nvp_assert.svh"

module nvp_tcm_axi_read
  import nvp_pkg::*;
  import nvp_tcm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // read address
    input  nvp_axi_addr_t ar_i,
    input  logic          arvalid_i,
    output logic          arready_o,

    // read data
    output logic [  NVP_AXI_ID_W-1:0] rid_o,
    output logic [NVP_AXI_DATA_W-1:0] rdata_o,
    output logic [               1:0] rresp_o,
    output logic                      rlast_o,
    output logic                      rvalid_o,
    input  logic                      rready_i,

    // slot plan, oldest unplanned beat first
    output logic          [NVP_AXI_BEATS-1:0] candidate_valid_o,
    output nvp_axi_beat_t [NVP_AXI_BEATS-1:0] candidate_o,
    input  logic                              plan_i,
    input  logic          [ NVP_AXI_BEAT_W:0] plan_count_i,

    // bank data in phase 1
    input logic                           capture_i,
    input logic [NVP_TCM_BANKS-1:0][31:0] bank_rdata_i
);

  localparam int unsigned Beats = NVP_AXI_BEATS;

  logic                                                 active_q;
  logic                                                 generated_q;
  logic          [NVP_AXI_ID_W-1:0]                     id_q;
  nvp_axi_ptr_t                                         head_q;
  nvp_axi_ptr_t                                         plan_q;
  nvp_axi_ptr_t                                         tail_q;
  nvp_axi_beat_t [       Beats-1:0]                     beat_q;
  logic          [       Beats-1:0]                     inflight_q;
  logic          [       Beats-1:0]                     full_q;
  logic          [       Beats-1:0][NVP_AXI_DATA_W-1:0] data_q;

  // Address handshake. Ready waits for valid, so that an idle slave shows no
  // ready, and it follows the internal reset directly.
  logic                                                 start;

  assign arready_o = rst_ni && arvalid_i && !active_q;
  assign start = arvalid_i && arready_o;

  // Beat generation
  nvp_axi_beat_t beat;
  logic          step;
  logic          ring_full;

  assign ring_full = (tail_q - head_q) == (NVP_AXI_BEAT_W + 1)'(Beats);
  assign step = active_q && !generated_q && !ring_full;

  nvp_tcm_axi_addr u_addr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(start),
      .addr_i (ar_i.addr),
      .len_i  (ar_i.len),
      .size_i (ar_i.size),
      .burst_i(ar_i.burst),
      .step_i (step),
      .beat_o (beat)
  );

  // Candidates for the slot
  nvp_axi_ptr_t unplanned;

  assign unplanned = tail_q - plan_q;

  for (genvar i = 0; i < Beats; i++) begin : g_candidate
    logic [NVP_AXI_BEAT_W-1:0] position;

    assign position = plan_q[NVP_AXI_BEAT_W-1:0] + NVP_AXI_BEAT_W'(i);
    assign candidate_valid_o[i] = nvp_axi_ptr_t'(i) < unplanned;
    assign candidate_o[i] = beat_q[position];
  end

  // Read data
  logic [NVP_AXI_BEAT_W-1:0] head;
  logic                      transfer;
  logic                      head_error;
  logic                      head_last;

  assign head = head_q[NVP_AXI_BEAT_W-1:0];
  assign head_error = beat_q[head].error;
  assign head_last = beat_q[head].last;
  // The first beat of a burst waits until four beats, or the whole burst, are
  // in the ring. The first plan may catch fewer than four beats, and starting
  // on them would leave a gap before the next plan's data.
  logic run_ready;
  logic started_q;

  always_comb begin
    logic open;
    open = 1'b1;
    run_ready = 1'b0;
    for (int j = 0; j < 4; j++) begin
      logic [NVP_AXI_BEAT_W-1:0] entry;
      entry = head + NVP_AXI_BEAT_W'(j);
      open  = open && full_q[entry];
      if (open && (j == 3 || beat_q[entry].last)) run_ready = 1'b1;
      open = open && !beat_q[entry].last;
    end
  end

  assign rvalid_o = full_q[head] && (started_q || run_ready);
  assign rid_o = id_q;
  assign rdata_o = head_error ? '0 : data_q[head];
  assign rresp_o = head_error ? NVP_AXI_SLVERR : NVP_AXI_OKAY;
  assign rlast_o = head_last;
  assign transfer = rvalid_o && rready_i;

  // Burst and ring control
  logic [Beats-1:0] planned;

  for (genvar e = 0; e < Beats; e++) begin : g_planned
    logic [NVP_AXI_BEAT_W-1:0] offset;

    assign offset = NVP_AXI_BEAT_W'(e) - plan_q[NVP_AXI_BEAT_W-1:0];
    assign planned[e] = plan_i && {1'b0, offset} < plan_count_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      generated_q <= 1'b0;
      id_q <= '0;
      head_q <= '0;
      plan_q <= '0;
      tail_q <= '0;
      inflight_q <= '0;
      full_q <= '0;
      started_q <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        id_q <= ar_i.id;
      end
      if (step) begin
        tail_q <= tail_q + 1'b1;
        generated_q <= beat.last;
      end
      if (plan_i) begin
        plan_q <= plan_q + plan_count_i;
      end
      if (transfer) begin
        head_q <= head_q + 1'b1;
        started_q <= !head_last;
        if (head_last) begin
          active_q <= 1'b0;
          generated_q <= 1'b0;
        end
      end
      for (int e = 0; e < Beats; e++) begin
        if (planned[e]) begin
          inflight_q[e] <= 1'b1;
        end else if (capture_i) begin
          inflight_q[e] <= 1'b0;
        end
        if (capture_i && inflight_q[e]) begin
          full_q[e] <= 1'b1;
        end else if (transfer && head == NVP_AXI_BEAT_W'(e)) begin
          full_q[e] <= 1'b0;
        end
      end
    end
  end

  // Ring payload
  always_ff @(posedge clk_i) begin
    if (step) begin
      beat_q[tail_q[NVP_AXI_BEAT_W-1:0]] <= beat;
    end
    for (int e = 0; e < Beats; e++) begin
      if (capture_i && inflight_q[e]) begin
        data_q[e] <= {
          bank_rdata_i[{beat_q[e].dword[NVP_TCM_BANK_W-2:0], 1'b1}],
          bank_rdata_i[{beat_q[e].dword[NVP_TCM_BANK_W-2:0], 1'b0}]
        };
      end
    end
  end

  // Channel checks
  `NVP_ASSERT(ArValidHeld, arvalid_i && !arready_o |=> arvalid_i)
  `NVP_ASSERT(ArStable, arvalid_i && !arready_o |=> $stable(ar_i))
  `NVP_ASSERT(RValidHeld, rvalid_o && !rready_i |=> rvalid_o)
  `NVP_ASSERT(RStable, rvalid_o && !rready_i |=> $stable({rid_o, rdata_o, rresp_o, rlast_o}))
  `NVP_ASSERT(ROnlyInBurst, rvalid_o |-> active_q)
  `NVP_ASSERT(RingBounded, (tail_q - head_q) <= (NVP_AXI_BEAT_W + 1)'(Beats))
  `NVP_ASSERT(PlanWithinRing, plan_i |-> plan_count_i <= unplanned)
  `NVP_ASSERT(PlanBehindHead, (plan_q - head_q) <= (tail_q - head_q))
  `NVP_ASSERT(CaptureNotWithPlan, !(capture_i && plan_i))
  `NVP_ASSERT_KNOWN(ArValidKnown, arvalid_i)
  `NVP_ASSERT_KNOWN(RReadyKnown, rready_i)
  `NVP_ASSERT_KNOWN(ArKnown, arvalid_i ? ar_i : '0)
  `NVP_COVER(RBackpressure, rvalid_o && !rready_i)
  `NVP_COVER(RingFull, active_q && ring_full)

endmodule
