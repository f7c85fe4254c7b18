// Per-bank word queues between the load-store unit and the TCM
//
// A whole group enters in one cycle, with its words written in lane order
// behind whatever each bank already holds, so that a bank sees the words of
// older groups first. Each bank offers its oldest word to the TCM every cycle
// and drops it when granted. For a granted read we keep the return tag one
// cycle, until the data comes back.
`include "nvp_assert.svh"

module nvp_lsu_bankq
  import nvp_pkg::*;
  import nvp_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                             enq_valid_i,
    input logic         [NVP_LANES-1:0]                     enq_active_i,
    input logic         [NVP_LANES-1:0][NVP_TCM_BANK_W-1:0] enq_bank_i,
    input nvp_lsu_req_t [NVP_LANES-1:0]                     enq_req_i,

    output logic [NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] free_o,
    output logic [NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] count_next_o,
    output logic [NVP_TCM_BANKS-1:0]                      grant_o,
    output logic                                          empty_o,

    output logic [NVP_TCM_BANKS-1:0]                    tcm_req_o,
    output logic [NVP_TCM_BANKS-1:0]                    tcm_we_o,
    output logic [NVP_TCM_BANKS-1:0][NVP_TCM_ROW_W-1:0] tcm_row_o,
    output logic [NVP_TCM_BANKS-1:0][             31:0] tcm_wdata_o,
    input  logic [NVP_TCM_BANKS-1:0]                    tcm_gnt_i,
    input  logic [NVP_TCM_BANKS-1:0]                    tcm_rvalid_i,

    output nvp_lsu_rtag_t [NVP_TCM_BANKS-1:0] ret_tag_o
);

  localparam int unsigned Depth = NVP_LSU_QUEUE_DEPTH;
  localparam int unsigned PtrW = NVP_LSU_QUEUE_W;

  // Position of each word behind the earlier lanes of the same bank
  logic [NVP_LANES-1:0][PtrW-1:0] rank;
  logic [NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] need;

  always_comb begin
    for (int lane = 0; lane < NVP_LANES; lane++) begin
      rank[lane] = '0;
      for (int other = 0; other < lane; other++) begin
        if (enq_active_i[other] && (enq_bank_i[other] == enq_bank_i[lane])) begin
          rank[lane] = rank[lane] + 1'b1;
        end
      end
    end
    for (int b = 0; b < NVP_TCM_BANKS; b++) begin
      need[b] = '0;
      for (int lane = 0; lane < NVP_LANES; lane++) begin
        if (enq_valid_i && enq_active_i[lane] && (enq_bank_i[lane] == NVP_TCM_BANK_W'(b))) begin
          need[b] = need[b] + 1'b1;
        end
      end
    end
  end

  // Queue storage
  nvp_lsu_req_t queue_q[NVP_TCM_BANKS][Depth];
  logic [NVP_TCM_BANKS-1:0][PtrW-1:0] head_q;
  logic [NVP_TCM_BANKS-1:0][PtrW-1:0] tail_q;
  logic [NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] count_q;
  nvp_lsu_req_t [NVP_TCM_BANKS-1:0] head_req;

  always_ff @(posedge clk_i) begin
    if (enq_valid_i) begin
      for (int lane = 0; lane < NVP_LANES; lane++) begin
        if (enq_active_i[lane]) begin
          queue_q[enq_bank_i[lane]][tail_q[enq_bank_i[lane]]+rank[lane]] <= enq_req_i[lane];
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NVP_TCM_BANKS; b++) begin
      head_req[b] = queue_q[b][head_q[b]];
      tcm_req_o[b] = count_q[b] != '0;
      tcm_we_o[b] = tcm_req_o[b] && head_req[b].we;
      tcm_row_o[b] = head_req[b].row;
      tcm_wdata_o[b] = head_req[b].payload;
    end
  end

  always_comb begin
    for (int b = 0; b < NVP_TCM_BANKS; b++) begin
      grant_o[b] = tcm_req_o[b] && tcm_gnt_i[b];
      count_next_o[b] = count_q[b] + need[b] - NVP_LSU_COUNT_W'(grant_o[b]);
      free_o[b] = NVP_LSU_COUNT_W'(Depth) - count_q[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      for (int b = 0; b < NVP_TCM_BANKS; b++) begin
        if (grant_o[b]) begin
          head_q[b] <= head_q[b] + 1'b1;
        end
        tail_q[b]  <= tail_q[b] + PtrW'(need[b]);
        count_q[b] <= count_next_o[b];
      end
    end
  end

  assign empty_o = count_q == '0;

  // Return tags of reads in flight
  logic [NVP_TCM_BANKS-1:0] read_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= '0;
    end else begin
      read_pending_q <= grant_o & ~tcm_we_o;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NVP_TCM_BANKS; b++) begin
      if (grant_o[b] && !tcm_we_o[b]) begin
        ret_tag_o[b] <= head_req[b].payload[$bits(nvp_lsu_rtag_t)-1:0];
      end
    end
  end

  // The checks sample rst_ni through disable iff, beside the asynchronous
  // resets of the flops, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar b = 0; b < NVP_TCM_BANKS; b++) begin : g_check
    `NVP_ASSERT(NoOverflow, enq_valid_i |-> need[b] <= free_o[b])
    `NVP_ASSERT(CountInRange, count_q[b] <= NVP_LSU_COUNT_W'(Depth))
  end
  `NVP_ASSERT(GrantOnRequest, (tcm_gnt_i & ~tcm_req_o) == '0)
  `NVP_ASSERT(ReadReturns, tcm_rvalid_i == read_pending_q)
  `NVP_ASSERT_KNOWN(RequestKnown, {tcm_req_o, tcm_we_o})
  `NVP_COVER(FullGroupOneBank, enq_valid_i && (need[0] == NVP_LSU_COUNT_W'(NVP_LANES)))
  /* verilator lint_on SYNCASYNCNET */

endmodule
