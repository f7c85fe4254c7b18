// Loop sequencer of nvp_loop: the run-ahead loop levels, fetch position and
// buffer fill. Every fetched entry is compared with the last entries of the
// active levels in the cycle it is taken, and the buffer read address for the
// next cycle is chosen from the result, so the branch back costs no cycle.
// The first pass of an outermost body comes from the command FIFO and is
// written into the buffer, later passes are read back from it, and a fill
// write that meets a read waits one cycle in a parking register.
`include "nvp_assert.svh"

module nvp_loop_seq
  import nvp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // instruction taken this cycle
    input logic                   advance_i,
    input logic                   loop_cmd_i,
    input logic [            6:0] loop_body_i,
    input logic [NVP_COUNT_W-1:0] loop_count_i,

    // restore from the committed copies
    input logic                                  squash_i,
    input nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] restore_loop_i,
    input logic            [  NVP_LOOPBUF_W-1:0] restore_pos_i,
    input logic            [    NVP_LOOPBUF_W:0] restore_fill_i,
    input logic                                  restore_filling_i,
    input logic            [    NVP_LOOPBUF_W:0] restore_skip_i,

    // fetch source and state of the entry at the head
    output logic active_o,
    output logic from_buffer_o,
    output logic data_valid_o,
    output logic skip_o,
    output logic opens_body_o,

    // state after the instruction taken this cycle
    output nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop_o,
    output logic            [  NVP_LOOPBUF_W-1:0] pos_o,
    output logic            [    NVP_LOOPBUF_W:0] fill_o,
    output logic                                  filling_o,
    output logic            [    NVP_LOOPBUF_W:0] skip_left_o,

    // loop buffer port, and the parked fill entry
    output logic                     ram_en_o,
    output logic                     ram_we_o,
    output logic [NVP_LOOPBUF_W-1:0] ram_addr_o,
    output logic                     park_o,
    output logic                     write_parked_o,
    output logic                     read_parked_o
);

  localparam int unsigned Levels = NVP_LOOP_LEVELS;
  localparam int unsigned LevelW = $clog2(Levels);

  nvp_loop_level_t [Levels-1:0] loop_q;
  nvp_loop_level_t [Levels-1:0] loop_d;
  logic [NVP_LOOPBUF_W-1:0] pos_q;
  logic [NVP_LOOPBUF_W-1:0] pos_d;
  logic [NVP_LOOPBUF_W:0] fill_q;
  logic [NVP_LOOPBUF_W:0] fill_d;
  logic filling_q;
  logic filling_d;
  logic [NVP_LOOPBUF_W:0] skip_q;
  logic [NVP_LOOPBUF_W:0] skip_d;
  logic data_valid_q;
  logic data_valid_d;

  logic in_loop;
  logic fifo_fill;
  logic is_loop;
  logic opens;
  logic [Levels-1:0] ends;
  logic [Levels-1:0] again;
  logic branch;
  logic [LevelW-1:0] branch_level;
  logic open_valid;
  logic [LevelW-1:0] open_level;
  logic [NVP_LOOPBUF_W-1:0] open_start;

  logic next_from_buffer;
  logic restore_from_buffer;
  logic write;
  logic read_next;
  logic read_restore;
  logic read;
  logic [NVP_LOOPBUF_W-1:0] read_addr;
  logic park;
  logic unpark;
  logic parked_q;
  logic [NVP_LOOPBUF_W-1:0] parked_pos_q;
  logic read_parked_q;
  logic read_parked_d;

  // Source of the head entry
  assign in_loop = loop_q[0].active;
  assign fifo_fill = filling_q && ({1'b0, pos_q} == fill_q);
  assign active_o = in_loop;
  assign from_buffer_o = in_loop && !fifo_fill;
  assign data_valid_o = data_valid_q;

  // Level ends at this entry
  always_comb begin
    for (int l = 0; l < Levels; l++) begin
      ends[l]  = loop_q[l].active && (loop_q[l].last == pos_q);
      again[l] = ends[l] && (loop_q[l].remaining[NVP_COUNT_W-1:1] != '0);
    end
  end

  // LOOP decode
  // A count of 0 opens no level. Its body is only counted down by skip_q,
  // with every entry going on as a NOP.
  assign skip_o = (skip_q != '0);
  assign is_loop = loop_cmd_i && !skip_o;
  assign opens = is_loop && (loop_count_i != '0);
  assign opens_body_o = opens && !in_loop;

  // Innermost level that branches back
  always_comb begin
    branch = 1'b0;
    branch_level = '0;
    for (int l = 0; l < Levels; l++) begin
      if (again[l]) begin
        branch = 1'b1;
        branch_level = LevelW'(l);
      end
    end
  end

  // First free level for a LOOP
  always_comb begin
    open_valid = 1'b0;
    open_level = '0;
    for (int l = Levels - 1; l >= 0; l--) begin
      if (!loop_q[l].active) begin
        open_valid = 1'b1;
        open_level = LevelW'(l);
      end
    end
  end

  assign open_start = in_loop ? pos_q + 1'b1 : '0;

  // Next loop state
  always_comb begin
    loop_d = loop_q;
    pos_d = pos_q + 1'b1;
    fill_d = fill_q;
    filling_d = filling_q;
    skip_d = skip_q;

    if (in_loop && fifo_fill) begin
      fill_d = fill_q + 1'b1;
    end

    if (skip_o) begin
      skip_d = skip_q - 1'b1;
    end

    if (is_loop && !opens) begin
      skip_d = (NVP_LOOPBUF_W + 1)'(loop_body_i);
    end else if (opens) begin
      loop_d[open_level].active = 1'b1;
      loop_d[open_level].start = open_start;
      loop_d[open_level].last = open_start + NVP_LOOPBUF_W'(loop_body_i - 1'b1);
      loop_d[open_level].remaining = loop_count_i;
      if (!in_loop) begin
        pos_d = '0;
        fill_d = '0;
        filling_d = 1'b1;
      end
    end else begin
      for (int l = 0; l < Levels; l++) begin
        if (ends[l]) begin
          if (branch && (LevelW'(l) == branch_level)) begin
            loop_d[l].remaining = loop_q[l].remaining - 1'b1;
            pos_d = loop_q[l].start;
          end else if (!branch || (LevelW'(l) > branch_level)) begin
            loop_d[l].active = 1'b0;
            loop_d[l].remaining = '0;
          end
        end
      end
      // The whole outermost body is in the buffer once its last entry is taken,
      // so FILLING clears here even when an inner level branches back
      if (ends[0]) begin
        filling_d = 1'b0;
      end
      if (ends[0] && !branch) begin
        fill_d = '0;
      end
    end
  end

  assign loop_o = loop_d;
  assign pos_o = pos_d;
  assign fill_o = fill_d;
  assign filling_o = filling_d;
  assign skip_left_o = skip_d;

  // Buffer port
  // The next buffer entry is read in the cycle the current one is taken, and
  // after a squash in the squash cycle itself, so the head never waits for
  // the buffer. When a fill write meets a read, at a branch back out of the
  // fill pass, the entry is parked and written in the next cycle without a
  // read. That cycle always comes before the next fill write, because fetch
  // has to leave the buffer first. A read of the parked position takes the
  // parked entry instead of the buffer's.
  assign next_from_buffer = loop_d[0].active && !(filling_d && ({1'b0, pos_d} == fill_d));
  assign restore_from_buffer = restore_loop_i[0].active &&
                               !(restore_filling_i && ({1'b0, restore_pos_i} == restore_fill_i));
  assign write = advance_i && in_loop && fifo_fill;
  assign read_next = advance_i && next_from_buffer;
  assign read_restore = squash_i && restore_from_buffer;
  assign read = read_next || read_restore;
  assign read_addr = read_restore ? restore_pos_i : pos_d;
  assign park = write && read;
  assign unpark = parked_q && !write && !read;

  assign ram_en_o = write || read || unpark;
  assign ram_we_o = (write && !read) || unpark;
  always_comb begin
    if (read) begin
      ram_addr_o = read_addr;
    end else if (unpark) begin
      ram_addr_o = parked_pos_q;
    end else begin
      ram_addr_o = pos_q;
    end
  end
  assign park_o = park;
  assign write_parked_o = unpark;
  assign read_parked_o = read_parked_q;

  assign read_parked_d = (park && read_addr == pos_q) || (parked_q && read_addr == parked_pos_q);

  always_comb begin
    data_valid_d = data_valid_q;
    if (squash_i) begin
      data_valid_d = read_restore;
    end else if (advance_i) begin
      data_valid_d = read_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= 1'b0;
      parked_pos_q <= '0;
      read_parked_q <= 1'b0;
    end else begin
      if (park) begin
        parked_q <= 1'b1;
        parked_pos_q <= pos_q;
      end else if (unpark) begin
        parked_q <= 1'b0;
      end
      if (read) begin
        read_parked_q <= read_parked_d;
      end
    end
  end

  // State registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_q <= '0;
      pos_q <= '0;
      fill_q <= '0;
      filling_q <= 1'b0;
      skip_q <= '0;
      data_valid_q <= 1'b0;
    end else if (squash_i) begin
      loop_q <= restore_loop_i;
      pos_q <= restore_pos_i;
      fill_q <= restore_fill_i;
      filling_q <= restore_filling_i;
      skip_q <= restore_skip_i;
      data_valid_q <= data_valid_d;
    end else begin
      if (advance_i) begin
        loop_q <= loop_d;
        pos_q <= pos_d;
        fill_q <= fill_d;
        filling_q <= filling_d;
        skip_q <= skip_d;
      end
      data_valid_q <= data_valid_d;
    end
  end

  // Assertions
  `NVP_ASSERT(AdvanceKnown, !$isunknown(advance_i))
  `NVP_ASSERT(NoAdvanceOnSquash, !(squash_i && advance_i))
  // A head from the buffer that is not ready would cost a fetch cycle
  `NVP_ASSERT(BufferDataReady, !from_buffer_o || data_valid_q)
  `NVP_ASSERT(LoopHasFreeLevel, !(advance_i && opens) || open_valid)
  `NVP_ASSERT(LoopNotLastEntry, !(advance_i && is_loop) || (ends == '0))
  `NVP_ASSERT(SkipInRange, skip_q <= (NVP_LOOPBUF_W + 1)'(NVP_LOOPBUF_DEPTH))
  `NVP_ASSERT(LevelsNested,
              (!loop_q[1].active || loop_q[0].active) && (!loop_q[2].active || loop_q[1].active))
  `NVP_ASSERT(FillInRange, fill_q <= (NVP_LOOPBUF_W + 1)'(NVP_LOOPBUF_DEPTH))
  `NVP_ASSERT(FillAheadOfFetch, !(in_loop && filling_q) || ({1'b0, pos_q} <= fill_q))
  `NVP_ASSERT(FillingShortOfBody, !(in_loop && filling_q) || (fill_q <= {1'b0, loop_q[0].last}))
  `NVP_ASSERT(FillAtBodyLength,
              !(in_loop && !filling_q) || (fill_q == {1'b0, loop_q[0].last} + 1'b1))
  `NVP_ASSERT(NoFillAfterFirstPass, !(advance_i && in_loop && !filling_q) || from_buffer_o)
  `NVP_ASSERT(ParkedBeforeNextFill, !(write && parked_q))
  `NVP_COVER(CoverPark, park)
  `NVP_COVER(CoverParkedRead, read && read_parked_d)
  `NVP_COVER(CoverRestoreRead, read_restore)
  `NVP_COVER(CoverBranchBack, advance_i && branch)
  `NVP_COVER(CoverThreeEndTogether, advance_i && (ends == '1) && !branch)
  `NVP_COVER(CoverTwoEndOneBranch,
             advance_i && ends[1] && ends[2] && branch && (branch_level == LevelW'(1)))
  `NVP_COVER(CoverSkippedBody, advance_i && skip_o)

endmodule
