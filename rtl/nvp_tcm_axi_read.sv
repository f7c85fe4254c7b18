// Read side of the AXI slave: bursts in order through an eight-beat ring
//
// The address generator holds one burst and writes one beat per cycle into a
// free entry, and one more accepted burst waits beside it, so the generator
// moves on to the next burst in the cycle after the last beat of the current
// one. At the slot plan (phase 3) the scheduler takes a prefix of the entries
// not yet planned, the banks read them in phase 0 and the data lands in the
// ring in phase 1. R returns the entries in order, each with its burst's ID.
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

  logic                                                 busy_q;
  logic                                                 next_valid_q;
  nvp_axi_addr_t                                        next_q;
  logic          [NVP_AXI_ID_W-1:0]                     id_q;
  nvp_axi_ptr_t                                         head_q;
  nvp_axi_ptr_t                                         plan_q;
  nvp_axi_ptr_t                                         tail_q;
  nvp_axi_beat_t [       Beats-1:0]                     beat_q;
  logic          [       Beats-1:0][  NVP_AXI_ID_W-1:0] beat_id_q;
  logic          [       Beats-1:0]                     inflight_q;
  logic          [       Beats-1:0]                     full_q;
  logic          [       Beats-1:0][NVP_AXI_DATA_W-1:0] data_q;

  // Beat generation
  nvp_axi_beat_t                                        beat;
  logic                                                 step;
  logic                                                 ring_full;
  logic                                                 free;

  assign ring_full = (tail_q - head_q) == (NVP_AXI_BEAT_W + 1)'(Beats);
  assign step = busy_q && !ring_full;
  assign free = !busy_q || (step && beat.last);

  // Address handshake. A burst goes straight to a free generator, otherwise
  // it waits in next_q. Ready has its own flop, equal to !next_valid_q except
  // in the first cycle after reset, so that it rises one edge after the reset
  // ends and no gate lies between ARVALID and ARREADY.
  logic          arready_q;
  logic          take;
  logic          start;
  logic          next_valid_d;
  nvp_axi_addr_t start_burst;
  nvp_axi_beat_t unused_next_beat;

  assign arready_o = arready_q;
  assign take = arvalid_i && arready_q;
  assign start = free && (next_valid_q || take);
  assign start_burst = next_valid_q ? next_q : ar_i;
  assign next_valid_d = (next_valid_q || take) && !start;

  nvp_tcm_axi_addr #(
      .NextBeat(1'b0)
  ) u_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start),
      .addr_i     (start_burst.addr),
      .len_i      (start_burst.len),
      .size_i     (start_burst.size),
      .burst_i    (start_burst.burst),
      .step_i     (step),
      .beat_o     (beat),
      .next_beat_o(unused_next_beat)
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
  logic [NVP_AXI_BEAT_W-1:0] after_head;
  logic                      transfer;
  logic                      head_error;
  logic                      head_last;

  assign head = head_q[NVP_AXI_BEAT_W-1:0];
  assign after_head = head + 1'b1;
  assign head_error = beat_q[head].error;
  assign head_last = beat_q[head].last;

  // After a pause, R starts again once four beats, or the rest of the burst,
  // are in the ring. The first plan may catch fewer than four beats, and
  // starting on them would leave a gap before the next plan's data. A burst
  // whose first beat is already in when the one before ends runs straight on.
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
  assign rid_o = beat_id_q[head];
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
      busy_q <= 1'b0;
      next_valid_q <= 1'b0;
      arready_q <= 1'b0;
      id_q <= '0;
      head_q <= '0;
      plan_q <= '0;
      tail_q <= '0;
      inflight_q <= '0;
      full_q <= '0;
      started_q <= 1'b0;
    end else begin
      if (start) begin
        busy_q <= 1'b1;
        id_q   <= start_burst.id;
      end else if (free) begin
        busy_q <= 1'b0;
      end
      next_valid_q <= next_valid_d;
      arready_q <= !next_valid_d;
      if (step) begin
        tail_q <= tail_q + 1'b1;
      end
      if (plan_i) begin
        plan_q <= plan_q + plan_count_i;
      end
      if (transfer) begin
        head_q <= head_q + 1'b1;
        started_q <= !head_last || full_q[after_head];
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

  // Waiting burst and ring payload
  always_ff @(posedge clk_i) begin
    if (take && !start) begin
      next_q <= ar_i;
    end
    if (step) begin
      beat_q[tail_q[NVP_AXI_BEAT_W-1:0]] <= beat;
      beat_id_q[tail_q[NVP_AXI_BEAT_W-1:0]] <= id_q;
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
  `NVP_ASSERT(ROnlyFromRing, rvalid_o |-> tail_q != head_q)
  `NVP_ASSERT(WaitingBehindBusy, next_valid_q |-> busy_q)
  `NVP_ASSERT(RingBounded, (tail_q - head_q) <= (NVP_AXI_BEAT_W + 1)'(Beats))
  `NVP_ASSERT(PlanWithinRing, plan_i |-> plan_count_i <= unplanned)
  `NVP_ASSERT(PlanBehindHead, (plan_q - head_q) <= (tail_q - head_q))
  `NVP_ASSERT(CaptureNotWithPlan, !(capture_i && plan_i))
  `NVP_ASSERT_KNOWN(ArValidKnown, arvalid_i)
  `NVP_ASSERT_KNOWN(RReadyKnown, rready_i)
  `NVP_ASSERT_KNOWN(ArKnown, arvalid_i ? ar_i : '0)
  `NVP_COVER(RBackpressure, rvalid_o && !rready_i)
  `NVP_COVER(RingFull, busy_q && ring_full)
  `NVP_COVER(BurstWaits, take && !start)
  `NVP_COVER(BurstsBackToBack, step && beat.last && start)
  `NVP_COVER(RunsAcrossBursts, transfer && head_last && full_q[after_head])

endmodule
