// Command FIFO with separate fetch and commit pointers
//
// Entries are written at the tail and stay until release_i frees the oldest
// one, so a squash can set the fetch pointer back to the oldest uncommitted
// command and fetch it again.
`include "nvp_assert.svh"

module nvp_cmdq_fifo
  import nvp_pkg::*;
#(
    parameter  int unsigned Depth = NVP_CMDQ_DEPTH,
    localparam int unsigned PtrW  = $clog2(Depth)
) (
    input logic clk_i,
    // The assertions' disable iff reads rst_ni, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic     push_i,
    input  nvp_uop_t push_uop_i,
    output logic     full_o,
    output logic     empty_o,

    output logic                fetch_valid_o,
    output nvp_uop_t            fetch_uop_o,
    output logic     [PtrW-1:0] fetch_slot_o,
    input  logic                fetch_ready_i,
    input  logic                release_i,
    input  logic                squash_i,
    input  logic                abort_i,
    output logic     [PtrW-1:0] commit_slot_o
);

  nvp_uop_t [Depth-1:0] entry_q;

  // Pointers carry one wrap bit
  logic [PtrW:0] tail_q;
  logic [PtrW:0] fetch_q;
  logic [PtrW:0] commit_q;
  logic [PtrW:0] commit_d;
  logic [PtrW:0] fetch_d;
  logic [PtrW:0] used;
  logic fetch_fire;

  assign used = tail_q - commit_q;
  assign full_o = used == (PtrW + 1)'(Depth);
  assign empty_o = tail_q == commit_q;

  assign fetch_valid_o = fetch_q != tail_q;
  assign fetch_uop_o = entry_q[fetch_q[PtrW-1:0]];
  assign fetch_slot_o = fetch_q[PtrW-1:0];
  assign fetch_fire = fetch_valid_o && fetch_ready_i;

  // A release in the squash cycle belongs to a command that has committed, so
  // the fetch pointer goes back to the commit pointer after that release.
  assign commit_d = abort_i ? tail_q : commit_q + (PtrW + 1)'(release_i);
  assign commit_slot_o = commit_q[PtrW-1:0];

  always_comb begin
    fetch_d = fetch_q;
    if (squash_i || abort_i) begin
      fetch_d = commit_d;
    end else if (fetch_fire) begin
      fetch_d = fetch_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q   <= '0;
      fetch_q  <= '0;
      commit_q <= '0;
    end else begin
      if (push_i) tail_q <= tail_q + 1'b1;
      fetch_q  <= fetch_d;
      commit_q <= commit_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) entry_q[tail_q[PtrW-1:0]] <= push_uop_i;
  end

  // Assertions
`ifndef SYNTHESIS
  logic [PtrW:0] fetched;
  logic fetch_stalled;
  assign fetched = fetch_q - commit_q;
  assign fetch_stalled = fetch_valid_o && !fetch_ready_i && !squash_i && !abort_i;
`endif

  `NVP_ASSERT(FifoNoOverflow, !(push_i && full_o))
  `NVP_ASSERT(FifoReleaseFetched, !release_i || fetched != '0)
  `NVP_ASSERT(FifoNoPushOnAbort, !(abort_i && push_i))
  `NVP_ASSERT(FifoFetchInRange, fetched <= used)
  `NVP_ASSERT(FifoUsedInRange, used <= (PtrW + 1)'(Depth))
  `NVP_ASSERT(FifoFetchHeld, fetch_stalled |=> fetch_valid_o && $stable(fetch_uop_o))
  `NVP_ASSERT_KNOWN(FifoFetchValidKnown, fetch_valid_o)
  `NVP_ASSERT_KNOWN(FifoControlKnown, {fetch_ready_i, release_i, squash_i})
  `NVP_COVER(FifoFull, full_o)
  `NVP_COVER(FifoSquashRelease, squash_i && release_i)
  `NVP_COVER(FifoSquashRefetch, squash_i && fetched > 1)

endmodule
