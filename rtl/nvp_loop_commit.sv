// Effect records and committed state of nvp_loop. Every dispatched
// instruction leaves a record of the loop, address and mode state it produced,
// in dispatch order, and each commit copies the oldest record into the
// committed state. A squash drops every record and hands the committed state
// back to fetch.
`include "nvp_assert.svh"

module nvp_loop_commit
  import nvp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // new record
    input logic                                  push_i,
    input nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] push_loop_i,
    input logic            [  NVP_LOOPBUF_W-1:0] push_pos_i,
    input logic            [    NVP_LOOPBUF_W:0] push_fill_i,
    input logic                                  push_filling_i,
    input logic            [    NVP_LOOPBUF_W:0] push_skip_i,
    input logic                                  push_ar_we_i,
    input logic            [     NVP_AREG_W-1:0] push_ar_idx_i,
    input nvp_areg_t                             push_ar_value_i,
    input nvp_mode_t                             push_mode_i,
    input logic                                  push_from_fifo_i,
    input logic                                  push_from_buffer_i,
    input logic                                  push_result_i,
    input logic            [               31:0] push_result_data_i,

    // occupancy
    output logic full_o,
    output logic empty_o,
    output logic buffer_busy_o,

    // commit, squash and APB mode write
    input nvp_commit_t commit_i,
    input logic        squash_i,
    input logic        abort_i,
    input logic        mode_wr_valid_i,
    input nvp_mode_t   mode_wr_i,

    output logic        release_o,
    output logic        result_push_o,
    output logic [31:0] result_data_o,

    // committed state
    output nvp_mode_t                             mode_o,
    output nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop_o,
    output logic            [    NVP_LOOPBUF_W:0] fill_o,
    output logic                                  filling_o,
    output nvp_areg_t       [      NVP_AREGS-1:0] areg_o,
    output logic            [  NVP_LOOPBUF_W-1:0] pos_o,

    // committed state including this cycle's commit, for a squash
    output nvp_mode_t                             restore_mode_o,
    output nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] restore_loop_o,
    output logic            [  NVP_LOOPBUF_W-1:0] restore_pos_o,
    output logic            [    NVP_LOOPBUF_W:0] restore_fill_o,
    output logic                                  restore_filling_o,
    output logic            [    NVP_LOOPBUF_W:0] restore_skip_o,
    output nvp_areg_t       [      NVP_AREGS-1:0] restore_areg_o
);

  // One record per window entry. Dispatch also waits for a free record, which
  // only matters if the window were ever made deeper than this queue.
  localparam int unsigned Depth = NVP_WINDOW;
  localparam int unsigned PtrW = $clog2(Depth);

  typedef struct packed {
    nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop;
    logic [NVP_LOOPBUF_W-1:0] pos;
    logic [NVP_LOOPBUF_W:0] fill;
    logic filling;
    logic [NVP_LOOPBUF_W:0] skip;
    logic ar_we;
    logic [NVP_AREG_W-1:0] ar_idx;
    nvp_areg_t ar_value;
    nvp_mode_t mode;
    logic from_fifo;
    logic from_buffer;
    logic result;
    logic [31:0] result_data;
  } record_t;

  record_t records_q[Depth];
  record_t head;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [PtrW:0] count_q;
  logic [PtrW:0] buffer_count_q;
  logic pop;

  nvp_mode_t mode_q;
  nvp_mode_t mode_d;
  nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop_q;
  nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop_d;
  logic [NVP_LOOPBUF_W-1:0] pos_q;
  logic [NVP_LOOPBUF_W-1:0] pos_d;
  logic [NVP_LOOPBUF_W:0] fill_q;
  logic [NVP_LOOPBUF_W:0] fill_d;
  logic filling_q;
  logic filling_d;
  logic [NVP_LOOPBUF_W:0] skip_q;
  logic [NVP_LOOPBUF_W:0] skip_d;
  nvp_areg_t [NVP_AREGS-1:0] areg_q;
  nvp_areg_t [NVP_AREGS-1:0] areg_d;

  assign head = records_q[head_q];
  assign pop = commit_i.valid;
  assign full_o = (count_q == (PtrW + 1)'(Depth));
  assign empty_o = (count_q == '0);
  assign buffer_busy_o = (buffer_count_q != '0);

  // Record storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      records_q[tail_q] <= '{
          loop: push_loop_i,
          pos: push_pos_i,
          fill: push_fill_i,
          filling: push_filling_i,
          skip: push_skip_i,
          ar_we: push_ar_we_i,
          ar_idx: push_ar_idx_i,
          ar_value: push_ar_value_i,
          mode: push_mode_i,
          from_fifo: push_from_fifo_i,
          from_buffer: push_from_buffer_i,
          result: push_result_i,
          result_data: push_result_data_i
      };
    end
  end

  // Queue pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      buffer_count_q <= '0;
    end else if (squash_i || abort_i) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      buffer_count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (PtrW + 1)'(push_i) - (PtrW + 1)'(pop);
      buffer_count_q <= buffer_count_q + (PtrW + 1)'(push_i && push_from_buffer_i) -
                        (PtrW + 1)'(pop && head.from_buffer);
    end
  end

  // Apply the oldest record
  always_comb begin
    mode_d = mode_q;
    loop_d = loop_q;
    pos_d = pos_q;
    fill_d = fill_q;
    filling_d = filling_q;
    skip_d = skip_q;
    areg_d = areg_q;
    if (pop) begin
      mode_d = head.mode;
      loop_d = head.loop;
      pos_d = head.pos;
      fill_d = head.fill;
      filling_d = head.filling;
      skip_d = head.skip;
      if (head.ar_we) begin
        areg_d[head.ar_idx] = head.ar_value;
      end
    end
    if (mode_wr_valid_i) begin
      mode_d = mode_wr_i;
    end
    if (abort_i) begin
      loop_d = '0;
      pos_d = '0;
      fill_d = '0;
      filling_d = 1'b0;
      skip_d = '0;
    end
  end

  assign release_o = pop && head.from_fifo;
  assign result_push_o = pop && head.result;
  assign result_data_o = head.result_data;

  // Committed copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= NVP_MODE_RESET;
      loop_q <= '0;
      pos_q <= '0;
      fill_q <= '0;
      filling_q <= 1'b0;
      skip_q <= '0;
      areg_q <= '0;
    end else begin
      mode_q <= mode_d;
      loop_q <= loop_d;
      pos_q <= pos_d;
      fill_q <= fill_d;
      filling_q <= filling_d;
      skip_q <= skip_d;
      areg_q <= areg_d;
    end
  end

  assign mode_o = mode_q;
  assign loop_o = loop_q;
  assign fill_o = fill_q;
  assign filling_o = filling_q;
  assign areg_o = areg_q;
  assign pos_o = pos_q;

  assign restore_mode_o = mode_d;
  assign restore_loop_o = loop_d;
  assign restore_pos_o = pos_d;
  assign restore_fill_o = fill_d;
  assign restore_filling_o = filling_d;
  assign restore_skip_o = skip_d;
  assign restore_areg_o = areg_d;

  // Assertions
  `NVP_ASSERT_KNOWN(ControlKnown, {push_i, commit_i.valid, squash_i, mode_wr_valid_i})
  `NVP_ASSERT(CommitTagKnown, !commit_i.valid || !$isunknown(commit_i.tag))
  `NVP_ASSERT(NoOverflow, !(push_i && full_o))
  `NVP_ASSERT(NoUnderflow, !(pop && empty_o))
  `NVP_ASSERT(NoPushOnSquash, !(push_i && squash_i))
  `NVP_ASSERT(BufferCountBounded, buffer_count_q <= count_q)
  `NVP_ASSERT(ModeWriteOnlyIdle, !mode_wr_valid_i || (empty_o && !push_i))
  `NVP_ASSERT(NoCommitOnAbort, abort_i |-> !pop && empty_o)
  `NVP_ASSERT(HeadKnown, !pop || !$isunknown(head))
  `NVP_COVER(CoverFull, full_o)
  `NVP_COVER(CoverCommitWithSquash, pop && squash_i)

endmodule
