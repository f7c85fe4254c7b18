// APB register file and host interrupt
//
// Every access completes in its access phase, so pready only waits for the
// first edge after reset. Writes to MODE, FLAGS and the checker registers are
// refused while the unit runs, and any write with a strobe low is refused too.
// Control requests and MODE writes leave as one-cycle pulses from flops.
`include "nvp_assert.svh"

module nvp_cmdq_regs
  import nvp_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic [NVP_APB_ADDR_W-1:0] paddr_i,
    input  logic [              31:0] pwdata_i,
    input  logic [               3:0] pstrb_i,
    output logic [              31:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,

    // ready after reset, for the command port too
    output logic ready_o,

    output logic irq_o,

    // decode and queue
    input logic       queue_empty_i,
    input logic [3:0] error_set_i,

    // committed state
    input  nvp_mode_t                             mode_i,
    output logic                                  mode_wr_valid_o,
    output nvp_mode_t                             mode_wr_o,
    input  nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop_i,
    input  logic            [    NVP_LOOPBUF_W:0] fill_i,
    input  logic                                  filling_i,
    input  nvp_areg_t       [      NVP_AREGS-1:0] areg_i,
    input  logic            [                4:0] flags_set_i,

    // status
    input  logic        busy_i,
    input  logic        quiescent_i,
    input  logic        result_wait_i,
    input  logic        trapped_i,
    input  logic        halted_i,
    input  logic        trap_event_i,
    input  logic        halt_event_i,
    input  logic [31:0] trap_cause_i,
    input  logic [31:0] trap_pos_i,
    input  logic [31:0] trap_scalar_i,
    output logic        halt_req_o,
    output logic        resume_req_o,
    output logic        abort_req_o,

    // checker configuration
    output nvp_prot_t  [NVP_PROT_REGIONS-1:0] prot_o,
    output nvp_watch_t [ NVP_WATCHPOINTS-1:0] watch_o,

    // utilization counters
    input  logic [NVP_COUNTERS-1:0][NVP_COUNTER_W-1:0] count_i,
    input  logic                                       count_frozen_i,
    output logic                                       count_write_o,
    output logic                                       count_clear_o,
    output logic                                       count_freeze_o
);

  localparam int unsigned LevelStride = 12;
  localparam int unsigned AregStride = 12;

  // IRQ_EN and IRQ_STATUS bits
  localparam int unsigned IrqTrap = 0;
  localparam int unsigned IrqHalt = 1;
  localparam int unsigned IrqIdle = 2;
  localparam int unsigned IrqError = 3;

  // Checker register words within a 16-byte block
  localparam logic [1:0] WordBase = 2'd0;
  localparam logic [1:0] WordLimit = 2'd1;

  localparam int unsigned ProtIndexW = $clog2(NVP_PROT_REGIONS);
  localparam int unsigned WatchIndexW = $clog2(NVP_WATCHPOINTS);

  logic       [                 3:0] error_q;
  logic       [                 4:0] flags_q;
  logic       [                 3:0] irq_en_q;
  logic       [                 3:0] irq_status_q;
  logic                              idle_q;
  logic                              halt_req_q;
  logic                              resume_req_q;
  logic                              abort_req_q;
  logic                              mode_wr_valid_q;
  nvp_mode_t                         mode_wr_q;
  nvp_prot_t  [NVP_PROT_REGIONS-1:0] prot_q;
  nvp_watch_t [ NVP_WATCHPOINTS-1:0] watch_q;

  // Status
  logic                              busy;
  logic                              idle;
  logic                              running;
  logic                              quiescent;

  assign busy = !queue_empty_i || busy_i;
  assign idle = !busy && !halted_i && !trapped_i;
  assign running = busy && !halted_i && !trapped_i;
  // Queued commands hold QUIESCENT low only while they can still run. After a
  // trap or halt the queue keeps the squashed commands for resume, and the
  // host must still see the committed work land.
  assign quiescent = quiescent_i && (queue_empty_i || halted_i || trapped_i);

  // Address decode
  logic [11:0] offset;
  logic [1:0] block_word;
  logic prot_hit;
  logic watch_hit;
  logic [ProtIndexW-1:0] prot_index;
  logic [WatchIndexW-1:0] watch_index;
  logic guarded;

  // Addresses are word aligned, and the byte offset is ignored
  logic unused_byte_offset;
  assign unused_byte_offset = ^paddr_i[1:0];
  assign offset = {paddr_i[11:2], 2'b00};
  assign block_word = offset[3:2];
  assign prot_index = offset[4+:ProtIndexW];
  assign watch_index = offset[4+:WatchIndexW];
  assign prot_hit = offset[11:6] == NVP_REG_PROT0[11:6] && block_word != 2'd3;
  assign watch_hit = offset[11:5] == NVP_REG_WATCH0[11:5] && block_word != 2'd3;
  assign guarded = offset == NVP_REG_MODE || offset == NVP_REG_FLAGS || prot_hit || watch_hit;

  // Ready after reset
  // PREADY is this flop alone, since a completer's PREADY only counts in the
  // access phase. Taking it from a flop keeps the reset net out of the logic.
  // The command port's ready uses the same flop.
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Access
  logic write_access;
  logic refused;
  logic write_ok;

  assign write_access = psel_i && penable_i && pwrite_i && ready_q;
  logic bad_vl;

  assign bad_vl = offset == NVP_REG_MODE &&
                  (pwdata_i[NVP_VL_W-1:0] == '0 || pwdata_i[NVP_VL_W-1:0] > NVP_VL_W'(NVP_ELEMS));
  assign refused = write_access && (pstrb_i != 4'hF || (guarded && running) || bad_vl);
  assign write_ok = write_access && !refused;

  assign pready_o = ready_q;
  assign ready_o = ready_q;
  assign pslverr_o = refused;

  // Read data
  // The offsets never overlap, so each group of registers selects its own
  // word, zero outside the group, and the groups are ORed. That keeps the
  // same-cycle read path a few selects deep without a select per bit and
  // source. PSEL and PWRITE gate each group's decode rather than PRDATA, so
  // their paths run through the OR as well. Gated at the output, those short
  // paths took hold delay cells on the last gates, which the long PADDR paths
  // share.
  logic read_enable;
  logic [31:0] read_base;
  logic [31:0] read_loop;
  logic [31:0] read_addr;
  logic [31:0] read_bound;
  logic [31:0] read_count;
  logic [31:0] read_check;
  logic [31:0] read_data;

  assign read_enable = psel_i && !pwrite_i;

  // Control, status, trap record and FILL
  always_comb begin
    read_base = '0;
    if (read_enable) begin
      unique case (offset)
        NVP_REG_ID: read_base = {NVP_ID_MAGIC, NVP_ID_VERSION, 4'b0, 8'(NVP_RESULT_SLOTS)};
        NVP_REG_STATUS: begin
          read_base[5:0] = {result_wait_i, quiescent, halted_i, trapped_i, idle, busy};
        end
        NVP_REG_ERROR: read_base[3:0] = error_q;
        NVP_REG_FLAGS: read_base[4:0] = flags_q;
        NVP_REG_IRQ_EN: read_base[3:0] = irq_en_q;
        NVP_REG_IRQ_STATUS: read_base[3:0] = irq_status_q;
        NVP_REG_MODE: read_base[$bits(nvp_mode_t)-1:0] = mode_i;
        NVP_REG_TRAP_CAUSE: read_base = trap_cause_i;
        NVP_REG_TRAP_POS: read_base = trap_pos_i;
        NVP_REG_TRAP_SCALAR: read_base = trap_scalar_i;
        NVP_REG_FILL: read_base[8:0] = {filling_i, 1'b0, fill_i};
        NVP_REG_COUNT_CTRL: read_base[0] = count_frozen_i;
        default: ;
      endcase
    end
  end

  // Loop levels
  always_comb begin
    read_loop = '0;
    for (int level = 0; level < NVP_LOOP_LEVELS; level++) begin
      if (read_enable && offset == NVP_REG_LOOP0 + 12'(LevelStride * level)) begin
        read_loop[NVP_COUNT_W:0] = {loop_i[level].active, loop_i[level].remaining};
      end
      if (read_enable && offset == NVP_REG_LOOP0 + 12'(LevelStride * level + 4)) begin
        read_loop[NVP_LOOPBUF_W-1:0] = loop_i[level].start;
      end
      if (read_enable && offset == NVP_REG_LOOP0 + 12'(LevelStride * level + 8)) begin
        read_loop[NVP_LOOPBUF_W-1:0] = loop_i[level].last;
      end
    end
  end

  // Address registers, addresses apart from base and length
  always_comb begin
    read_addr  = '0;
    read_bound = '0;
    for (int n = 0; n < NVP_AREGS; n++) begin
      if (read_enable && offset == NVP_REG_AREG0 + 12'(AregStride * n)) begin
        read_addr = areg_i[n].addr;
      end
      if (read_enable && offset == NVP_REG_AREG0 + 12'(AregStride * n + 4)) begin
        read_bound = areg_i[n].base;
      end
      if (read_enable && offset == NVP_REG_AREG0 + 12'(AregStride * n + 8)) begin
        read_bound = areg_i[n].length;
      end
    end
  end

  // Utilization counters
  always_comb begin
    read_count = '0;
    for (int n = 0; n < NVP_COUNTERS; n++) begin
      if (read_enable && offset == NVP_REG_COUNT0 + 12'(4 * n)) read_count = count_i[n];
    end
  end

  // Protection regions and watchpoints
  always_comb begin
    read_check = '0;
    if (read_enable && prot_hit) begin
      unique case (block_word)
        WordBase:  read_check = prot_q[prot_index].base;
        WordLimit: read_check = prot_q[prot_index].limit;
        default: begin
          read_check[2:0] = {
            prot_q[prot_index].deny_store, prot_q[prot_index].deny_load, prot_q[prot_index].enable
          };
        end
      endcase
    end

    if (read_enable && watch_hit) begin
      unique case (block_word)
        WordBase:  read_check = watch_q[watch_index].addr;
        WordLimit: read_check = watch_q[watch_index].mask;
        default: begin
          read_check[2:0] = {
            watch_q[watch_index].on_store, watch_q[watch_index].on_load, watch_q[watch_index].enable
          };
        end
      endcase
    end
  end

  assign read_data = read_base | read_loop | read_addr | read_bound | read_count | read_check;

  assign prdata_o  = read_data;

  // Write decode
  logic write_ctrl;
  logic write_error;
  logic write_flags;
  logic write_irq_en;
  logic write_irq_status;
  logic write_mode;
  logic write_prot;
  logic write_watch;

  assign write_ctrl = write_ok && offset == NVP_REG_CTRL;
  assign write_error = write_ok && offset == NVP_REG_ERROR;
  assign write_flags = write_ok && offset == NVP_REG_FLAGS;
  assign write_irq_en = write_ok && offset == NVP_REG_IRQ_EN;
  assign write_irq_status = write_ok && offset == NVP_REG_IRQ_STATUS;
  assign write_mode = write_ok && offset == NVP_REG_MODE;
  assign write_prot = write_ok && prot_hit;
  assign write_watch = write_ok && watch_hit;

  // Sticky bits and interrupt sources. A set in the same cycle as a
  // write-one-to-clear wins, so no event is lost.
  logic [3:0] error_clear;
  logic [4:0] flags_clear;
  logic [3:0] irq_clear;
  logic [3:0] irq_set;

  assign error_clear = write_error ? pwdata_i[3:0] : '0;
  assign flags_clear = write_flags ? pwdata_i[4:0] : '0;
  assign irq_clear   = write_irq_status ? pwdata_i[3:0] : '0;

  always_comb begin
    irq_set = '0;
    irq_set[IrqTrap] = trap_event_i;
    irq_set[IrqHalt] = halt_event_i;
    irq_set[IrqIdle] = idle && !idle_q;
    irq_set[IrqError] = error_set_i != '0;
  end

  // The unit comes out of reset idle, and idle_q starts at 1 so that leaving
  // reset does not raise the IDLE interrupt.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      flags_q <= '0;
      irq_en_q <= '0;
      irq_status_q <= '0;
      idle_q <= 1'b1;
    end else begin
      error_q <= (error_q & ~error_clear) | error_set_i;
      flags_q <= (flags_q & ~flags_clear) | flags_set_i;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      idle_q <= idle;
      if (write_irq_en) irq_en_q <= pwdata_i[3:0];
    end
  end

  // Request pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_req_q <= 1'b0;
      resume_req_q <= 1'b0;
      abort_req_q <= 1'b0;
      mode_wr_valid_q <= 1'b0;
      mode_wr_q <= NVP_MODE_RESET;
    end else begin
      halt_req_q <= write_ctrl && pwdata_i[0];
      resume_req_q <= write_ctrl && pwdata_i[1];
      abort_req_q <= write_ctrl && pwdata_i[2];
      mode_wr_valid_q <= write_mode;
      if (write_mode) mode_wr_q <= pwdata_i[$bits(nvp_mode_t)-1:0];
    end
  end

  // Counter control pulse
  logic count_write_q;
  logic count_clear_q;
  logic count_freeze_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_write_q  <= 1'b0;
      count_clear_q  <= 1'b0;
      count_freeze_q <= 1'b0;
    end else begin
      count_write_q <= write_ok && offset == NVP_REG_COUNT_CTRL;
      if (write_ok && offset == NVP_REG_COUNT_CTRL) begin
        count_clear_q  <= pwdata_i[1];
        count_freeze_q <= pwdata_i[0];
      end
    end
  end

  assign count_write_o  = count_write_q;
  assign count_clear_o  = count_clear_q;
  assign count_freeze_o = count_freeze_q;

  // Protection regions and watchpoints
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prot_q  <= '0;
      watch_q <= '0;
    end else begin
      if (write_prot) begin
        unique case (block_word)
          WordBase:  prot_q[prot_index].base <= pwdata_i;
          WordLimit: prot_q[prot_index].limit <= pwdata_i;
          default: begin
            prot_q[prot_index].enable <= pwdata_i[0];
            prot_q[prot_index].deny_load <= pwdata_i[1];
            prot_q[prot_index].deny_store <= pwdata_i[2];
          end
        endcase
      end
      if (write_watch) begin
        unique case (block_word)
          WordBase:  watch_q[watch_index].addr <= pwdata_i;
          WordLimit: watch_q[watch_index].mask <= pwdata_i;
          default: begin
            watch_q[watch_index].enable   <= pwdata_i[0];
            watch_q[watch_index].on_load  <= pwdata_i[1];
            watch_q[watch_index].on_store <= pwdata_i[2];
          end
        endcase
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_en_q);
  assign halt_req_o = halt_req_q;
  assign resume_req_o = resume_req_q;
  assign abort_req_o = abort_req_q;
  assign mode_wr_valid_o = mode_wr_valid_q;
  assign mode_wr_o = mode_wr_q;
  assign prot_o = prot_q;
  assign watch_o = watch_q;

  // Assertions
  `NVP_ASSERT(RegsRefusedKeepsChecker, refused |=> $stable(prot_q) && $stable(watch_q))
  `NVP_ASSERT(RegsRefusedNoModeWrite, refused |=> !mode_wr_valid_q)
  `NVP_ASSERT(RegsErrorOnlyOnWrite, !pslverr_o || write_access)
  `NVP_ASSERT(RegsModeWriteIdle, !write_mode || !running)
  `NVP_ASSERT(RegsIdleOrRunning, !(idle && running))
  `NVP_ASSERT_KNOWN(RegsApbKnown, {psel_i, psel_i ? {penable_i, pwrite_i} : 2'b00})
  `NVP_ASSERT_KNOWN(RegsAddrKnown, psel_i ? paddr_i : '0)
  `NVP_ASSERT_KNOWN(RegsIrqKnown, irq_o)
  `NVP_ASSERT_KNOWN(RegsStatusKnown, {busy_i, halted_i, trapped_i, trap_event_i, halt_event_i})
  `NVP_COVER(RegsRefusedRunning, refused && guarded && running)
  `NVP_COVER(RegsRefusedStrobe, write_access && pstrb_i != 4'hF)
  `NVP_COVER(RegsIdleRise, idle && !idle_q)

endmodule
