// Store completion tracking of the load-store unit
//
// When the last group of a store enters the bank queues we note, per bank, how
// many words are queued up to and including it. Each grant of a bank counts
// one of them down, and at zero in every bank all words of the store, and of
// everything queued before it, have been taken by the TCM. Stores report done
// in the order their last groups drained.
//
// The TCM writes a word at the end of the cycle after its grant, which is the
// first cycle in which the count can read zero. Done is registered, so it
// comes in the cycle after the last word has landed and needs no extra delay.
`include "nvp_assert.svh"

module nvp_lsu_store_done
  import nvp_pkg::*;
  import nvp_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                                               push_i,
    input  nvp_tag_t                                           push_tag_i,
    input  logic      [NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] push_count_i,
    output logic                                               space_o,
    input  logic      [NVP_TCM_BANKS-1:0]                      grant_i,
    output nvp_done_t                                          store_done_o,
    output logic                                               empty_o
);

  localparam int unsigned Depth = NVP_LSU_DONE_DEPTH;
  localparam int unsigned PtrW = $clog2(Depth);

  logic     [Depth-1:0]                                         valid_q;
  nvp_tag_t                                                     tag_q     [Depth];
  logic     [Depth-1:0][NVP_TCM_BANKS-1:0][NVP_LSU_COUNT_W-1:0] count_q;
  logic     [ PtrW-1:0]                                         head_q;
  logic     [ PtrW-1:0]                                         tail_q;
  logic                                                         head_done;

  assign space_o   = !valid_q[tail_q];
  assign head_done = valid_q[head_q] && (count_q[head_q] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      for (int entry = 0; entry < Depth; entry++) begin
        for (int b = 0; b < NVP_TCM_BANKS; b++) begin
          if (grant_i[b] && (count_q[entry][b] != '0)) begin
            count_q[entry][b] <= count_q[entry][b] - 1'b1;
          end
        end
      end
      if (push_i) begin
        valid_q[tail_q] <= 1'b1;
        count_q[tail_q] <= push_count_i;
        tail_q <= tail_q + 1'b1;
      end
      if (head_done) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      tag_q[tail_q] <= push_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_done_o <= '0;
    end else begin
      store_done_o.valid <= head_done;
      store_done_o.tag   <= tag_q[head_q];
    end
  end

  assign empty_o = valid_q == '0;

  // The checks sample rst_ni through disable iff, beside the asynchronous
  // resets of the flops, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  `NVP_ASSERT(NoOverflow, push_i |-> space_o)
  `NVP_ASSERT(PushHasWords, push_i |-> push_count_i != '0)
  `NVP_ASSERT_KNOWN(DoneKnown, store_done_o.valid)
  `NVP_COVER(TwoStoresPending, valid_q[head_q] && valid_q[head_q+1'b1])
  /* verilator lint_on SYNCASYNCNET */

endmodule
