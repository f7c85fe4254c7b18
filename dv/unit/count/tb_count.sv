// Utilization counters behind the APB registers, against a cycle model

module tb_count;
  import nvp_pkg::*;

  localparam int unsigned Counters = NVP_COUNTERS;
  localparam int unsigned SmallW = 7;
  localparam int unsigned Cycles = 40_000;
  localparam int unsigned History = Cycles + 64;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  // Random numbers
  longint unsigned rng_q = 64'h9E3779B97F4A7C15;

  function automatic int unsigned rnd();
    rng_q = rng_q ^ (rng_q >> 12);
    rng_q = rng_q ^ (rng_q << 25);
    rng_q = rng_q ^ (rng_q >> 27);
    return 32'((rng_q * 64'h2545F4914F6CDD1D) >> 32);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd() % 100 < percent;
  endfunction

  int errors = 0;

  function automatic void fail(string msg);
    $display("ERROR at %0t: %s", $time, msg);
    errors++;
    if (errors >= 10) $fatal(1, "too many errors");
  endfunction

  // Event sources
  logic       [NVP_FUS-1:0] opnd_valid = '0;
  logic       [NVP_FUS-1:0] opnd_ready = '0;
  nvp_group_t [NVP_FUS-1:0] opnd_grp = '0;
  logic                     disp_valid = 1'b0;
  logic                     disp_ready = 1'b0;
  nvp_uop_t                 disp_uop = '0;
  logic                     result_wait = 1'b0;

  // APB
  logic                      psel = 1'b0;
  logic                      penable = 1'b0;
  logic                      pwrite = 1'b0;
  logic [NVP_APB_ADDR_W-1:0] paddr = '0;
  logic [              31:0] pwdata = '0;
  logic [              31:0] prdata;
  logic                      pready;
  logic                      pslverr;

  logic [Counters-1:0][NVP_COUNTER_W-1:0] count;
  logic [Counters-1:0][SmallW-1:0] small_count;
  logic frozen;
  logic small_frozen;
  logic count_write;
  logic count_clear;
  logic count_freeze;

  nvp_cmdq_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hF),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (),
      .queue_empty_i  (1'b1),
      .error_set_i    ('0),
      .mode_i         (NVP_MODE_RESET),
      .mode_wr_valid_o(),
      .mode_wr_o      (),
      .loop_i         ('0),
      .fill_i         ('0),
      .filling_i      (1'b0),
      .areg_i         ('0),
      .flags_set_i    ('0),
      .busy_i         (1'b0),
      .quiescent_i    (1'b1),
      .result_wait_i  (1'b0),
      .trapped_i      (1'b0),
      .halted_i       (1'b0),
      .trap_event_i   (1'b0),
      .halt_event_i   (1'b0),
      .trap_cause_i   ('0),
      .trap_pos_i     ('0),
      .trap_scalar_i  ('0),
      .halt_req_o     (),
      .resume_req_o   (),
      .abort_req_o    (),
      .prot_o         (),
      .watch_o        (),
      .count_i        (count),
      .count_frozen_i (frozen),
      .count_write_o  (count_write),
      .count_clear_o  (count_clear),
      .count_freeze_o (count_freeze)
  );

  nvp_count u_count (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .opnd_valid_i (opnd_valid),
      .opnd_ready_i (opnd_ready),
      .opnd_grp_i   (opnd_grp),
      .disp_valid_i (disp_valid),
      .disp_ready_i (disp_ready),
      .disp_uop_i   (disp_uop),
      .result_wait_i(result_wait),
      .ctrl_write_i (count_write),
      .ctrl_clear_i (count_clear),
      .ctrl_freeze_i(count_freeze),
      .frozen_o     (frozen),
      .count_o      (count)
  );

  // A narrow copy reaches all ones within the run
  nvp_count #(
      .Width(SmallW)
  ) u_small (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .opnd_valid_i (opnd_valid),
      .opnd_ready_i (opnd_ready),
      .opnd_grp_i   (opnd_grp),
      .disp_valid_i (disp_valid),
      .disp_ready_i (disp_ready),
      .disp_uop_i   (disp_uop),
      .result_wait_i(result_wait),
      .ctrl_write_i (count_write),
      .ctrl_clear_i (count_clear),
      .ctrl_freeze_i(count_freeze),
      .frozen_o     (small_frozen),
      .count_o      (small_count)
  );

  // Model. Cycle c counts its events when FREEZE is clear in c. A control
  // write whose access phase is cycle a takes effect from cycle a + 1, a
  // clear discarding the events of every cycle up to a. A read in cycle r
  // returns the events of cycles up to r - 2, stopped at all ones.
  int cycle = 0;
  longint prefix[History][Counters];
  int first_counted = 0;

  initial for (int n = 0; n < Counters; n++) prefix[0][n] = 0;
  bit model_frozen = 1'b0;
  bit pending_write = 1'b0;
  bit pending_clear = 1'b0;
  bit pending_freeze = 1'b0;

  function automatic longint expected(int n, int r, int width);
    longint top = (longint'(1) << width) - 1;
    longint sum = r - 2 < first_counted ? 0 : prefix[r-1][n] - prefix[first_counted][n];
    return sum > top ? top : sum;
  endfunction

  // Adds the events of cycle c, so that prefix[c + 1] holds cycles 0 to c
  function automatic void cycle_events(int c, bit freeze);
    logic [NVP_FUS-1:0] taken;
    bit sync;
    bit stall;
    int unsigned events[Counters];
    taken = opnd_valid & opnd_ready;
    sync = disp_uop.unit == NVP_UNIT_CTRL && disp_uop.func == NVP_CTRL_SYNC && !disp_uop.rejected;
    stall = disp_valid && !disp_ready;
    for (int n = 0; n < Counters; n++) events[n] = 0;
    if (!freeze) begin
      events[0] = 1;
      events[1] = taken[NVP_FU_MAC] && !opnd_grp[NVP_FU_MAC].disp.uop.q15;
      events[2] = taken[NVP_FU_MAC] && opnd_grp[NVP_FU_MAC].disp.uop.q15;
      events[3] = taken[NVP_FU_FMA];
      events[4] = taken[NVP_FU_ROT];
      events[5] = taken[NVP_FU_PERM];
      events[6] = taken[NVP_FU_LSU] && opnd_grp[NVP_FU_LSU].disp.uop.func == 5'd0;
      events[7] = taken[NVP_FU_LSU] && opnd_grp[NVP_FU_LSU].disp.uop.func == 5'd1;
      events[8] = stall && !sync;
      events[9] = stall && sync;
      events[10] = result_wait;
    end
    for (int n = 0; n < Counters; n++) prefix[c+1][n] = prefix[c][n] + events[n];
  endfunction

  // Checks in the middle of every cycle, where nothing changes
  longint saturated_seen = 0;
  longint reads_checked = 0;

  always @(negedge clk_i) begin
    if (rst_ni) begin
      bit freeze;
      freeze = pending_write ? pending_freeze : model_frozen;
      cycle_events(cycle, freeze);

      for (int n = 0; n < Counters; n++) begin
        longint want;
        longint want_small;
        want = expected(n, cycle, NVP_COUNTER_W);
        want_small = expected(n, cycle, SmallW);
        if (count[n] != want) fail($sformatf("COUNT%0d %0d, expected %0d", n, count[n], want));
        if (small_count[n] != want_small) begin
          fail($sformatf("narrow COUNT%0d %0d, expected %0d", n, small_count[n], want_small));
        end
        if (want_small == (1 << SmallW) - 1) saturated_seen++;
      end
      if (frozen != model_frozen) fail("FREEZE readback differs");

      // APB reads
      if (psel && penable && !pwrite) begin
        if (paddr >= NVP_REG_COUNT0 && paddr < NVP_REG_COUNT0 + 4 * Counters) begin
          int n;
          longint want;
          n = (int'(paddr) - int'(NVP_REG_COUNT0)) / 4;
          want = expected(n, cycle, NVP_COUNTER_W);
          reads_checked++;
          if (prdata != want) fail($sformatf("APB read of COUNT%0d %0d, expected %0d", n, prdata, want));
        end
        if (paddr == NVP_REG_COUNT_CTRL && prdata != {31'b0, model_frozen}) begin
          fail($sformatf("APB read of COUNT_CTRL %h", prdata));
        end
      end
      if (psel && penable && pslverr) fail("PSLVERR on a counter access");

      // A write whose access phase was the last cycle acts from this one
      if (pending_write && pending_clear) first_counted = cycle;
      model_frozen = freeze;
      pending_write = psel && penable && pwrite && paddr == NVP_REG_COUNT_CTRL;
      pending_clear = pwdata[1];
      pending_freeze = pwdata[0];
      cycle++;
    end
  end

  // Stimulus, changed just after each rising edge
  int control_percent = 1;

  always @(posedge clk_i) begin
    #1;
    for (int f = 0; f < NVP_FUS; f++) begin
      opnd_valid[f] = chance(60);
      opnd_ready[f] = chance(70);
      opnd_grp[f] = '0;
      opnd_grp[f].tag = NVP_TAG_W'(rnd());
      opnd_grp[f].disp.uop.unit = nvp_unit_e'(rnd() % 6);
      opnd_grp[f].disp.uop.q15 = chance(50);
      opnd_grp[f].disp.uop.func = 5'(rnd() % 3);
    end
    disp_valid = chance(60);
    disp_ready = chance(50);
    disp_uop = '0;
    disp_uop.unit = nvp_unit_e'(rnd() % 6);
    disp_uop.func = 5'(rnd() % 10);
    disp_uop.rejected = chance(10);
    if (chance(40)) begin
      disp_uop.unit = NVP_UNIT_CTRL;
      disp_uop.func = NVP_CTRL_SYNC;
    end
    // nvp_loop offers no instruction while it waits for a result slot
    result_wait = !disp_valid && chance(40);
  end

  // APB master: one access every few cycles
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data);
    psel = 1'b1;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(posedge clk_i);
    #2;
    penable = 1'b1;
    @(posedge clk_i);
    #2;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  initial begin
    int control_writes = 0;
    repeat (3) @(posedge clk_i);
    #2;
    rst_ni = 1'b1;
    while (cycle < Cycles - 100) begin
      int gap;
      gap = int'(rnd() % 6);
      repeat (gap) @(posedge clk_i);
      #2;
      if (chance(control_percent * 5)) begin
        // mostly counting, now and then frozen, cleared or both
        logic [31:0] value;
        value = {30'b0, chance(40), chance(30)};
        apb(1'b1, NVP_REG_COUNT_CTRL, value);
        control_writes++;
      end else if (chance(10)) begin
        apb(1'b0, NVP_REG_COUNT_CTRL, '0);
      end else begin
        apb(1'b0, NVP_REG_COUNT0 + 12'(4 * (rnd() % Counters)), '0);
      end
    end
    repeat (4) @(posedge clk_i);
    $display("%0d cycles, %0d control writes, %0d counter reads checked, %0d saturated samples",
             cycle, control_writes, reads_checked, saturated_seen);
    if (reads_checked < 1000 || control_writes < 50 || saturated_seen == 0) begin
      fail("too little exercised");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
