// Unit testbench of nvp_cmdq
module tb_cmdq;
  import nvp_pkg::*;
  import cmdq_model_pkg::*;

  localparam int MaxCycles = 300000;
  localparam int MaxErrors = 10;

  // Named register offsets, taken from the register map
  localparam int RegId = 'h000;
  localparam int RegCtrl = 'h004;
  localparam int RegStatus = 'h008;
  localparam int RegError = 'h00C;
  localparam int RegFlags = 'h010;
  localparam int RegIrqEn = 'h014;
  localparam int RegIrqStatus = 'h018;
  localparam int RegMode = 'h020;
  localparam int RegTrapCause = 'h030;
  localparam int RegTrapPos = 'h034;
  localparam int RegTrapScalar = 'h038;
  localparam int RegLoop0 = 'h040;
  localparam int RegFill = 'h064;
  localparam int RegAreg0 = 'h100;
  localparam int RegProt0 = 'h200;
  localparam int RegWatch0 = 'h240;
  localparam int RegCount0 = 'h280;

  localparam logic [31:0] IdValue = 32'h4E56_1008;

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni;

  always #5 clk_i = !clk_i;

  // Command port
  logic        cmd_valid_i;
  logic        cmd_ready_o;
  logic [63:0] cmd_instr_i;
  logic [31:0] cmd_scalar0_i;
  logic [31:0] cmd_scalar1_i;

  // Result port
  logic        res_valid_o;
  logic        res_ready_i;
  logic [31:0] res_data_o;

  // APB
  logic        psel_i;
  logic        penable_i;
  logic        pwrite_i;
  logic [11:0] paddr_i;
  logic [31:0] pwdata_i;
  logic [3:0]  pstrb_i;
  logic [2:0]  pprot_i;
  logic [31:0] prdata_o;
  logic        pready_o;
  logic        pslverr_o;
  logic        irq_o;

  // Fetch side
  logic                  fetch_valid_o;
  nvp_uop_t              fetch_uop_o;
  logic [NVP_CMDQ_W-1:0] fetch_slot_o;
  logic                  fetch_ready_i;
  logic                  release_i;
  logic                  squash_i;
  logic                  abort_i;
  logic                  cmd_hold_i;

  // Result slots
  logic        result_slot_free_o;
  logic        result_alloc_i;
  logic        result_push_i;
  logic [31:0] result_data_i;

  // Committed state and status
  nvp_mode_t                             mode_i;
  logic                                  mode_wr_valid_o;
  nvp_mode_t                             mode_wr_o;
  nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop_i;
  logic [NVP_LOOPBUF_W:0]                fill_i;
  logic                                  filling_i;
  nvp_areg_t [NVP_AREGS-1:0]             areg_i;
  logic [4:0]                            flags_set_i;
  logic                                  busy_i;
  logic                                  quiescent_i;
  logic                                  result_wait_i;
  logic                                  trapped_i;
  logic                                  halted_i;
  logic                                  trap_event_i;
  logic                                  halt_event_i;
  logic [31:0]                           trap_cause_i;
  logic [31:0]                           trap_pos_i;
  logic [31:0]                           trap_scalar_i;
  logic                                  halt_req_o;
  logic                                  resume_req_o;
  logic                                  abort_req_o;
  nvp_prot_t [NVP_PROT_REGIONS-1:0]      prot_o;
  nvp_watch_t [NVP_WATCHPOINTS-1:0]      watch_o;

  nvp_cmdq dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cmd_valid_i        (cmd_valid_i),
    .cmd_ready_o        (cmd_ready_o),
    .cmd_instr_i        (cmd_instr_i),
    .cmd_scalar0_i      (cmd_scalar0_i),
    .cmd_scalar1_i      (cmd_scalar1_i),
    .res_valid_o        (res_valid_o),
    .res_ready_i        (res_ready_i),
    .res_data_o         (res_data_o),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pstrb_i            (pstrb_i),
    .pprot_i            (pprot_i),
    .prdata_o           (prdata_o),
    .pready_o           (pready_o),
    .pslverr_o          (pslverr_o),
    .irq_o              (irq_o),
    .fetch_valid_o      (fetch_valid_o),
    .fetch_uop_o        (fetch_uop_o),
    .fetch_slot_o       (fetch_slot_o),
    .fetch_ready_i      (fetch_ready_i),
    .release_i          (release_i),
    .squash_i           (squash_i),
    .abort_i            (abort_i),
    .cmd_hold_i         (cmd_hold_i),
    .commit_slot_o      (),
    .result_slot_free_o (result_slot_free_o),
    .result_alloc_i     (result_alloc_i),
    .result_push_i      (result_push_i),
    .result_data_i      (result_data_i),
    .mode_i             (mode_i),
    .mode_wr_valid_o    (mode_wr_valid_o),
    .mode_wr_o          (mode_wr_o),
    .loop_i             (loop_i),
    .fill_i             (fill_i),
    .filling_i          (filling_i),
    .areg_i             (areg_i),
    .flags_set_i        (flags_set_i),
    .busy_i             (busy_i),
    .quiescent_i        (quiescent_i),
    .result_wait_i      (result_wait_i),
    .trapped_i          (trapped_i),
    .halted_i           (halted_i),
    .trap_event_i       (trap_event_i),
    .halt_event_i       (halt_event_i),
    .trap_cause_i       (trap_cause_i),
    .trap_pos_i         (trap_pos_i),
    .trap_scalar_i      (trap_scalar_i),
    .halt_req_o         (halt_req_o),
    .resume_req_o       (resume_req_o),
    .abort_req_o        (abort_req_o),
    .prot_o             (prot_o),
    .watch_o            (watch_o),
    // counters read as 0 here, unit-count checks them
    .count_i            ('0),
    .count_frozen_i     (1'b0),
    .count_write_o      (),
    .count_clear_o      (),
    .count_freeze_o     ()
  );

  // Random numbers from a fixed seed
  int unsigned rng_state = 32'h2545_F491;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // Error reporting
  int errors = 0;
  int cycle = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
      if (errors >= MaxErrors) $fatal(1, "too many mismatches");
    end
  endfunction

  // Watchdog
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
  end

  // Model state
  nest_model nest = new();
  nvp_uop_t  queue_model[$];
  int        fetched_model;
  int        commit_slot_model;
  int        results_model[$];
  int        pending_model;
  logic [3:0] error_model;
  logic [4:0] flags_model;
  logic [3:0] irq_en_model;
  logic [3:0] irq_status_model;
  bit         idle_before;
  bit         ready_model;
  bit         halt_expected;
  bit         resume_expected;
  bit         abort_expected;
  bit         mode_wr_expected;
  nvp_mode_t  mode_wr_value;
  nvp_prot_t [NVP_PROT_REGIONS-1:0] prot_model;
  nvp_watch_t [NVP_WATCHPOINTS-1:0] watch_model;

  // Events seen, for the end-of-test coverage checks
  int seen_error[4];
  int seen_full;
  int seen_squash_release;
  int seen_squash_refetch;
  int seen_result_backpressure;
  int seen_results_full;
  int seen_refused_running;
  int seen_refused_strobe;
  int seen_resets;
  int seen_irq_idle;

  function automatic void model_reset();
    nest.reset();
    queue_model.delete();
    fetched_model = 0;
    commit_slot_model = 0;
    results_model.delete();
    pending_model = 0;
    error_model = '0;
    flags_model = '0;
    irq_en_model = '0;
    irq_status_model = '0;
    idle_before = 1'b1;
    ready_model = 1'b0;
    halt_expected = 1'b0;
    resume_expected = 1'b0;
    abort_expected = 1'b0;
    mode_wr_expected = 1'b0;
    prot_model = '0;
    watch_model = '0;
  endfunction

  // Register map rules
  function automatic bit busy_model();
    return queue_model.size() != 0 || busy_i;
  endfunction

  function automatic bit idle_model();
    return !busy_model() && !halted_i && !trapped_i;
  endfunction

  function automatic bit running_model();
    return busy_model() && !halted_i && !trapped_i;
  endfunction

  function automatic bit is_prot_word(int offset);
    return offset >= RegProt0 && offset < RegProt0 + 16 * NVP_PROT_REGIONS && offset % 16 != 12;
  endfunction

  function automatic bit is_watch_word(int offset);
    return offset >= RegWatch0 && offset < RegWatch0 + 16 * NVP_WATCHPOINTS && offset % 16 != 12;
  endfunction

  function automatic bit is_guarded(int offset);
    return offset == RegMode || offset == RegFlags || is_prot_word(offset) || is_watch_word(offset);
  endfunction

  function automatic logic [31:0] expected_read(int offset);
    logic [31:0] value = '0;
    int n;
    int word;
    case (offset)
      RegId: value = IdValue;
      RegStatus: begin
        value[0] = busy_model();
        value[1] = idle_model();
        value[2] = trapped_i;
        value[3] = halted_i;
        value[4] = quiescent_i && (queue_model.size() == 0 || halted_i || trapped_i);
        value[5] = result_wait_i;
      end
      RegError: value[3:0] = error_model;
      RegFlags: value[4:0] = flags_model;
      RegIrqEn: value[3:0] = irq_en_model;
      RegIrqStatus: value[3:0] = irq_status_model;
      RegMode: value[14:0] = mode_i;
      RegTrapCause: value = trap_cause_i;
      RegTrapPos: value = trap_pos_i;
      RegTrapScalar: value = trap_scalar_i;
      RegFill: begin
        value[6:0] = fill_i;
        value[8] = filling_i;
      end
      default: ;
    endcase
    if (offset >= RegLoop0 && offset < RegLoop0 + 12 * NVP_LOOP_LEVELS) begin
      n = (offset - RegLoop0) / 12;
      word = (offset - RegLoop0) % 12;
      if (word == 0) value = {15'b0, loop_i[n].active, loop_i[n].remaining};
      if (word == 4) value = 32'(loop_i[n].start);
      if (word == 8) value = 32'(loop_i[n].last);
    end
    if (offset >= RegAreg0 && offset < RegAreg0 + 12 * NVP_AREGS) begin
      n = (offset - RegAreg0) / 12;
      word = (offset - RegAreg0) % 12;
      if (word == 0) value = areg_i[n].addr;
      if (word == 4) value = areg_i[n].base;
      if (word == 8) value = areg_i[n].length;
    end
    if (is_prot_word(offset)) begin
      n = (offset - RegProt0) / 16;
      word = (offset - RegProt0) % 16;
      if (word == 0) value = prot_model[n].base;
      if (word == 4) value = prot_model[n].limit;
      if (word == 8) begin
        value = {
          29'b0, prot_model[n].deny_store, prot_model[n].deny_load, prot_model[n].enable
        };
      end
    end
    if (is_watch_word(offset)) begin
      n = (offset - RegWatch0) / 16;
      word = (offset - RegWatch0) % 16;
      if (word == 0) value = watch_model[n].addr;
      if (word == 4) value = watch_model[n].mask;
      if (word == 8) begin
        value = {
          29'b0, watch_model[n].on_store, watch_model[n].on_load, watch_model[n].enable
        };
      end
    end
    return value;
  endfunction

  // APB agent
  typedef struct {
    bit          write;
    int          offset;
    logic [31:0] data;
    logic [3:0]  strobe;
  } apb_request_t;

  apb_request_t apb_requests[$];
  int           apb_phase;  // 0 idle, 1 setup, 2 access
  bit           apb_done;
  logic [31:0]  apb_rdata;
  bit           apb_error;
  bit           apb_random;

  int random_offsets[$] = '{
    RegId, RegCtrl, RegStatus, RegError, RegFlags, RegIrqEn, RegIrqStatus, RegMode,
    RegTrapCause, RegTrapPos, RegTrapScalar, RegLoop0, RegLoop0 + 4, RegLoop0 + 8,
    RegLoop0 + 12, RegLoop0 + 20, RegLoop0 + 24, RegLoop0 + 28, RegLoop0 + 32, RegFill,
    RegAreg0, RegAreg0 + 4, RegAreg0 + 8, RegAreg0 + 88, RegAreg0 + 92, RegProt0,
    RegProt0 + 4, RegProt0 + 8, RegProt0 + 12, RegProt0 + 56, RegWatch0, RegWatch0 + 4,
    RegWatch0 + 8, RegWatch0 + 12, RegWatch0 + 24, RegCount0, 'h01C, 'h024, 'h3FC, 'hFFC
  };

  function automatic apb_request_t random_request();
    apb_request_t request;
    request.offset = random_offsets[pick(0, random_offsets.size() - 1)];
    request.write = chance(50);
    request.data = rnd();
    request.strobe = chance(85) ? 4'hF : 4'(rnd());
    // Keep the IDLE interrupt enabled most of the time, so that it is seen
    if (request.offset == RegIrqEn) request.data[3:0] = 4'(rnd()) | 4'b0100;
    return request;
  endfunction

  function automatic void apb_start(apb_request_t request);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = request.write;
    paddr_i = 12'(request.offset);
    pwdata_i = request.write ? request.data : 32'(rnd());
    pstrb_i = request.write ? request.strobe : 4'h0;
    apb_phase = 1;
  endfunction

  function automatic void apb_drive();
    bit next;
    if (apb_phase == 1) begin
      penable_i = 1'b1;
      apb_phase = 2;
      return;
    end
    if (apb_phase == 2 && !apb_done) return;
    next = apb_requests.size() != 0 || (apb_random && chance(40));
    if (next) begin
      apb_start(apb_requests.size() != 0 ? apb_requests.pop_front() : random_request());
    end else begin
      psel_i = 1'b0;
      penable_i = 1'b0;
      pwrite_i = chance(50);
      paddr_i = 12'(rnd());
      apb_phase = 0;
    end
    apb_done = 1'b0;
  endfunction

  // Other random agents
  bit cmd_random;
  int cmd_rate;
  bit fetch_random;
  int fetch_rate;
  int release_rate;
  int squash_rate;
  bit result_random;
  int res_ready_rate;
  bit status_random;
  bit cmd_fire;
  nvp_uop_t last_expected;

  // Command mix: plenty of loops and both legal and illegal fields
  function automatic void random_command(output logic [63:0] word, output logic [31:0] s0,
                                         output logic [31:0] s1);
    int kind = pick(0, 99);
    word = {rnd(), rnd()};
    s0 = rnd();
    s1 = rnd();
    if (kind < 70) begin
      word[63:61] = 3'(pick(0, 5));
      word[60:56] = 5'(pick(0, 12));
      if (chance(90)) word[29:28] = 2'(pick(0, 2));
      if (chance(90)) word[13:12] = 2'(pick(0, 2));
      if (chance(50)) word[6:0] = 7'(pick(0, 66));
      if (chance(70)) s0[6:0] = 7'(pick(0, 66));
    end else if (kind < 95) begin
      word[63:56] = 8'h01;
      word[29:28] = 2'(pick(0, 1));
      word[13:12] = 2'(pick(0, 2));
      word[6:0] = chance(10) ? 7'(rnd()) : 7'(chance(50) ? pick(1, 6) : pick(1, 64));
    end
  endfunction

  function automatic void agents_drive();
    if (cmd_random) begin
      if (!cmd_valid_i || cmd_fire || chance(5)) begin
        cmd_valid_i = chance(cmd_rate);
        random_command(cmd_instr_i, cmd_scalar0_i, cmd_scalar1_i);
      end
    end

    if (fetch_random) begin
      fetch_ready_i = chance(fetch_rate);
      release_i = fetched_model > 0 && chance(release_rate);
      squash_i = chance(squash_rate);
    end

    if (result_random) begin
      result_alloc_i = results_model.size() + pending_model < NVP_RESULT_SLOTS && chance(40);
      result_push_i = pending_model > 0 && chance(40);
      result_data_i = rnd();
      res_ready_i = chance(res_ready_rate);
    end

    if (status_random) begin
      if (chance(10)) busy_i = chance(40);
      if (chance(3)) halted_i = chance(30);
      if (chance(3)) trapped_i = chance(20);
      if (chance(10)) quiescent_i = chance(50);
      if (chance(10)) result_wait_i = chance(50);
      trap_event_i = chance(2);
      halt_event_i = chance(2);
      flags_set_i = chance(5) ? 5'(rnd()) : '0;
      if (chance(5)) begin
        mode_i = nvp_mode_t'(rnd());
        loop_i = {rnd(), rnd(), rnd()};
        fill_i = 7'(rnd());
        filling_i = chance(50);
        for (int n = 0; n < NVP_AREGS; n++) areg_i[n] = {rnd(), rnd(), rnd()};
        trap_cause_i = rnd();
        trap_pos_i = rnd();
        trap_scalar_i = rnd();
      end
    end
    pprot_i = 3'(rnd());

    apb_drive();
  endfunction

  // Output checks and model update, once per cycle before the rising edge
  function automatic void check_and_update();
    bit cmd_take;
    bit fetch_take;
    bit pop;
    bit apb_complete;
    bit expected_error;
    bit idle_now;
    int offset;
    int error_bit;
    nvp_uop_t expected;
    logic [3:0] error_set;
    logic [3:0] irq_set;
    logic [3:0] irq_clear;
    logic [4:0] flags_clear;
    logic [3:0] error_clear;

    cmd_fire = 1'b0;
    if (!rst_ni) begin
      check(!cmd_ready_o, "cmd_ready_o high in reset");
      check(!pready_o, "pready_o high in reset");
      check(!res_valid_o, "res_valid_o high in reset");
      check(!irq_o, "irq_o high in reset");
      check(!fetch_valid_o, "fetch_valid_o high in reset");
      check(!halt_req_o && !resume_req_o && !abort_req_o && !mode_wr_valid_o,
            "request pulse in reset");
      if (psel_i && penable_i) apb_done = 1'b0;
      model_reset();
      return;
    end

    // Command FIFO
    check(cmd_ready_o == (ready_model && queue_model.size() < NVP_CMDQ_DEPTH && !cmd_hold_i),
          "cmd_ready_o");
    check(fetch_valid_o == (fetched_model < queue_model.size()), "fetch_valid_o");
    if (fetch_valid_o && fetched_model < queue_model.size()) begin
      check(fetch_uop_o == queue_model[fetched_model],
            $sformatf("fetch_uop_o %h, expected %h", fetch_uop_o, queue_model[fetched_model]));
      check(int'(fetch_slot_o) == (commit_slot_model + fetched_model) % NVP_CMDQ_DEPTH,
            "fetch_slot_o");
    end

    // Results
    check(result_slot_free_o == (results_model.size() + pending_model < NVP_RESULT_SLOTS),
          "result_slot_free_o");
    check(res_valid_o == (results_model.size() != 0), "res_valid_o");
    if (res_valid_o && results_model.size() != 0) begin
      check(res_data_o == 32'(results_model[0]), "res_data_o");
    end

    // Register outputs
    check(irq_o == |(irq_status_model & irq_en_model),
          $sformatf("irq_o, IRQ_STATUS %b and IRQ_EN %b expected", irq_status_model,
                    irq_en_model));
    check(prot_o == prot_model, "prot_o");
    check(watch_o == watch_model, "watch_o");
    check(halt_req_o == halt_expected, "halt_req_o");
    check(resume_req_o == resume_expected, "resume_req_o");
    check(abort_req_o == abort_expected, "abort_req_o");
    check(mode_wr_valid_o == mode_wr_expected, "mode_wr_valid_o");
    if (mode_wr_expected) check(mode_wr_o == mode_wr_value, "mode_wr_o");

    // APB access
    check(pready_o == ready_model, "pready_o");
    apb_complete = psel_i && penable_i && ready_model;
    offset = int'({paddr_i[11:2], 2'b00});
    expected_error = pwrite_i && (pstrb_i != 4'hF || (is_guarded(offset) && running_model()) ||
                                  (offset == RegMode && (pwdata_i[6:0] == 0 || pwdata_i[6:0] > 64)));
    if (apb_complete) begin
      check(pslverr_o == expected_error, $sformatf("pslverr_o at %h", offset));
      if (!pwrite_i) begin
        check(prdata_o == expected_read(offset),
              $sformatf("prdata_o at %h: %h, expected %h", offset, prdata_o, expected_read(offset)));
      end
      apb_done = 1'b1;
      apb_rdata = prdata_o;
      apb_error = pslverr_o;
      if (expected_error && pwrite_i && pstrb_i != 4'hF) seen_refused_strobe++;
      else if (expected_error) seen_refused_running++;
    end

    // Edge: command FIFO. STATUS.IDLE is taken before the queue moves.
    idle_now = idle_model();
    cmd_take = cmd_valid_i && ready_model && queue_model.size() < NVP_CMDQ_DEPTH && !cmd_hold_i;
    fetch_take = fetched_model < queue_model.size() && fetch_ready_i;
    error_set = '0;
    if (queue_model.size() == NVP_CMDQ_DEPTH) seen_full++;
    if (squash_i && release_i) seen_squash_release++;
    if (squash_i && fetched_model > 1) seen_squash_refetch++;
    if (cmd_take) begin
      expected = model_decode(cmd_instr_i, cmd_scalar0_i, cmd_scalar1_i, nest, error_bit);
      if (error_bit != ErrNone) begin
        error_set[error_bit] = 1'b1;
        seen_error[error_bit]++;
      end
      cmd_fire = 1'b1;
      last_expected = expected;
    end
    if (release_i) begin
      check(fetched_model > 0, "testbench released an entry that was not fetched");
      void'(queue_model.pop_front());
      fetched_model--;
      commit_slot_model = (commit_slot_model + 1) % NVP_CMDQ_DEPTH;
    end
    if (squash_i) fetched_model = 0;
    else if (fetch_take) fetched_model++;
    if (abort_i) begin
      commit_slot_model = (commit_slot_model + queue_model.size()) % NVP_CMDQ_DEPTH;
      queue_model.delete();
      fetched_model = 0;
      nest.discard();
    end
    if (cmd_take) queue_model.push_back(expected);

    // Edge: results
    pop = results_model.size() != 0 && res_ready_i;
    if (results_model.size() != 0 && !res_ready_i && result_push_i) seen_result_backpressure++;
    if (results_model.size() + pending_model == NVP_RESULT_SLOTS) seen_results_full++;
    if (pop) void'(results_model.pop_front());
    if (result_push_i) begin
      results_model.push_back(int'(result_data_i));
      pending_model--;
    end
    if (squash_i) pending_model = 0;
    else if (result_alloc_i) pending_model++;
    if (abort_i) begin
      results_model.delete();
      pending_model = 0;
    end

    // Edge: registers
    error_clear = '0;
    flags_clear = '0;
    irq_clear = '0;
    halt_expected = 1'b0;
    resume_expected = 1'b0;
    abort_expected = 1'b0;
    mode_wr_expected = 1'b0;
    if (apb_complete && pwrite_i && !expected_error) begin
      int n = 0;
      int word = 0;
      if (offset == RegCtrl) begin
        halt_expected = pwdata_i[0];
        resume_expected = pwdata_i[1];
        abort_expected = pwdata_i[2];
      end
      if (offset == RegError) error_clear = pwdata_i[3:0];
      if (offset == RegFlags) flags_clear = pwdata_i[4:0];
      if (offset == RegIrqStatus) irq_clear = pwdata_i[3:0];
      if (offset == RegIrqEn) irq_en_model = pwdata_i[3:0];
      if (offset == RegMode) begin
        mode_wr_expected = 1'b1;
        mode_wr_value = nvp_mode_t'(pwdata_i[14:0]);
      end
      if (is_prot_word(offset)) begin
        n = (offset - RegProt0) / 16;
        word = (offset - RegProt0) % 16;
        if (word == 0) prot_model[n].base = pwdata_i;
        if (word == 4) prot_model[n].limit = pwdata_i;
        if (word == 8) {prot_model[n].deny_store, prot_model[n].deny_load, prot_model[n].enable} =
            pwdata_i[2:0];
      end
      if (is_watch_word(offset)) begin
        n = (offset - RegWatch0) / 16;
        word = (offset - RegWatch0) % 16;
        if (word == 0) watch_model[n].addr = pwdata_i;
        if (word == 4) watch_model[n].mask = pwdata_i;
        if (word == 8) {watch_model[n].on_store, watch_model[n].on_load, watch_model[n].enable} =
            pwdata_i[2:0];
      end
    end
    irq_set = {error_set != '0, idle_now && !idle_before, halt_event_i, trap_event_i};
    if (idle_now && !idle_before && irq_en_model[2]) seen_irq_idle++;
    error_model = (error_model & ~error_clear) | error_set;
    flags_model = (flags_model & ~flags_clear) | flags_set_i;
    irq_status_model = (irq_status_model & ~irq_clear) | irq_set;
    idle_before = idle_now;

    // Edge: the ready flops set at the first edge after reset
    ready_model = 1'b1;
  endfunction

  // Directed code changes inputs one time unit after the rising edge, and the
  // random agents at the falling edge. Outputs are checked two units later.
  bit reset_request = 1'b0;

  always @(negedge clk_i) begin
    agents_drive();
    #2;
    check_and_update();
    if (reset_request) begin
      #1;
      rst_ni = 1'b0;
      model_reset();
      apb_done = 1'b0;
      seen_resets++;
      reset_request = 1'b0;
    end
  end

  // One clock cycle, optionally with reset asserted in its second half
  task automatic step(bit reset_mid_cycle = 1'b0);
    reset_request = reset_mid_cycle;
    @(posedge clk_i);
    #1;
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  // Called right after a step, so reset ends one time unit after a rising
  // edge, as it does behind the synchronizer
  task automatic release_reset();
    rst_ni = 1'b1;
  endtask

  task automatic idle_inputs();
    cmd_valid_i = 1'b0;
    cmd_instr_i = '0;
    cmd_scalar0_i = '0;
    cmd_scalar1_i = '0;
    res_ready_i = 1'b0;
    fetch_ready_i = 1'b0;
    release_i = 1'b0;
    squash_i = 1'b0;
    abort_i = 1'b0;
    cmd_hold_i = 1'b0;
    result_alloc_i = 1'b0;
    result_push_i = 1'b0;
    result_data_i = '0;
    busy_i = 1'b0;
    quiescent_i = 1'b1;
    result_wait_i = 1'b0;
    trapped_i = 1'b0;
    halted_i = 1'b0;
    trap_event_i = 1'b0;
    halt_event_i = 1'b0;
    flags_set_i = '0;
  endtask

  task automatic agents_off();
    cmd_random = 1'b0;
    fetch_random = 1'b0;
    result_random = 1'b0;
    status_random = 1'b0;
    apb_random = 1'b0;
  endtask

  // Directed helpers
  task automatic send(logic [63:0] word, logic [31:0] s0 = '0, logic [31:0] s1 = '0);
    cmd_valid_i = 1'b1;
    cmd_instr_i = word;
    cmd_scalar0_i = s0;
    cmd_scalar1_i = s1;
    do step(); while (!cmd_fire);
    cmd_valid_i = 1'b0;
  endtask

  task automatic apb(bit write, int offset, logic [31:0] data = '0, logic [3:0] strobe = 4'hF);
    apb_request_t request;
    request.write = write;
    request.offset = offset;
    request.data = data;
    request.strobe = strobe;
    apb_requests.push_back(request);
    step();
    while (!(apb_done && apb_phase == 2)) step();
  endtask

  task automatic apb_read(int offset, output logic [31:0] data);
    apb(1'b0, offset);
    data = apb_rdata;
  endtask

  task automatic apb_write(int offset, logic [31:0] data, logic [3:0] strobe = 4'hF,
                           bit refused = 1'b0);
    apb(1'b1, offset, data, strobe);
    check(apb_error == refused, $sformatf("PSLVERR of write to %h", offset));
  endtask

  task automatic expect_read(int offset, logic [31:0] value);
    logic [31:0] data;
    apb_read(offset, data);
    check(data == value, $sformatf("read %h: %h, expected %h", offset, data, value));
  endtask

  // Fetch and release every queued entry
  task automatic drain();
    fetch_random = 1'b0;
    fetch_ready_i = 1'b1;
    while (queue_model.size() != 0) begin
      release_i = fetched_model > 0;
      step();
    end
    fetch_ready_i = 1'b0;
    release_i = 1'b0;
    step();
  endtask

  // Resource flags in the order rd_vs1, rd_vs2, rd_vs3, rd_elem, wr_vd, wr_vd1,
  // vector, result, rejected
  function automatic logic [8:0] flags_of(nvp_uop_t uop);
    return {
      uop.rd_vs1, uop.rd_vs2, uop.rd_vs3, uop.rd_elem, uop.wr_vd, uop.wr_vd1, uop.vector,
      uop.result, uop.rejected
    };
  endfunction

  task automatic decode_case(string name, logic [63:0] word, logic [31:0] s0,
                             logic [8:0] expected_flags);
    drain();
    send(word, s0, 32'h1234_5678);
    check(fetch_valid_o, {name, ": entry not visible"});
    check(flags_of(fetch_uop_o) == expected_flags,
          $sformatf("%s: flags %b, expected %b", name, flags_of(fetch_uop_o), expected_flags));
    if (!expected_flags[0]) begin
      check(fetch_uop_o.scalar1 == 32'h1234_5678 && fetch_uop_o.func == word[60:56],
            {name, ": fields"});
    end
  endtask

  // Sends one command and checks the ERROR bit it sets, and that it is a NOP
  task automatic reject_case(string name, logic [63:0] word, logic [31:0] s0,
                             logic [3:0] error_bits);
    logic [31:0] data;
    apb_write(RegError, 32'hF);
    apb_write(RegIrqStatus, 32'hF);
    send(word, s0);
    step();
    apb_read(RegError, data);
    check(data[3:0] == error_bits, $sformatf("%s: ERROR %b, expected %b", name, data[3:0],
                                             error_bits));
    apb_read(RegIrqStatus, data);
    check(data[3] == (error_bits != 0), {name, ": IRQ_STATUS.ERROR"});
    check(last_expected.rejected == (error_bits != 0), {name, ": rejected entry"});
  endtask

  // Directed decode checks, written by hand from the operand table
  task automatic test_decode_directed();
    $display("decode: directed cases");
    //                                                             v1 v2 v3 el vd v1 vec res rej
    decode_case("VMUL vv", encode(1, NVP_MAC_VMUL, 0), 0, 9'b1_1_0_0_1_0_1_0_0);
    decode_case("VADD vs", encode(1, NVP_MAC_VADD, 1), 0, 9'b1_0_0_0_1_0_1_0_0);
    decode_case("VSUB ve", encode(1, NVP_MAC_VSUB, 2), 0, 9'b1_0_0_1_1_0_1_0_0);
    decode_case("VABS", encode(1, NVP_MAC_VABS, 0), 0, 9'b1_0_0_0_1_0_1_0_0);
    decode_case("VMAC no WB", encode(1, NVP_MAC_VMAC, 0), 0, 9'b1_1_0_0_0_0_1_0_0);
    decode_case("VMAC WB elem", encode(1, NVP_MAC_VMAC, 2, 0, 0, 1), 0, 9'b1_0_0_1_1_0_1_0_0);
    decode_case("VMACR WB", encode(1, NVP_MAC_VMACR, 0, 0, 0, 1), 0, 9'b1_1_1_0_1_0_1_0_0);
    decode_case("VMSUR scalar", encode(1, NVP_MAC_VMSUR, 1), 0, 9'b1_0_1_0_0_0_1_0_0);
    decode_case("VRDACC", encode(1, NVP_MAC_VRDACC, 1), 0, 9'b0_0_0_0_1_0_1_0_0);
    decode_case("VFMA", encode(2, NVP_FMA_VFMA, 0), 0, 9'b1_1_1_0_1_0_1_0_0);
    decode_case("VFMUL elem", encode(2, NVP_FMA_VFMUL, 2), 0, 9'b1_0_0_1_1_0_1_0_0);
    decode_case("VQCVTF", encode(2, NVP_FMA_VQCVTF, 1), 0, 9'b1_0_0_0_1_0_1_0_0);
    decode_case("VROTK vs3", encode(3, NVP_ROT_VROTK, 0, 0, 0, 0, 0, 12), 0,
                9'b1_1_1_0_1_1_1_0_0);
    decode_case("VROTK s0", encode(3, NVP_ROT_VROTK, 1, 0, 0, 0, 0, 1), 0, 9'b1_1_0_0_1_1_1_0_0);
    decode_case("VROTA s0", encode(3, NVP_ROT_VROTA, 1), 0, 9'b1_1_0_0_1_1_1_0_0);
    decode_case("VMAGPH", encode(3, NVP_ROT_VMAGPH, 0), 0, 9'b1_1_0_0_1_1_1_0_0);
    decode_case("VEXP", encode(3, NVP_ROT_VEXP, 0), 0, 9'b1_0_0_0_1_0_1_0_0);
    decode_case("VHVEC", encode(3, NVP_ROT_VHVEC, 1), 0, 9'b1_1_1_0_1_1_1_0_0);
    decode_case("VSLDN s0", encode(4, NVP_PERM_VSLDN, 1), 0, 9'b1_1_0_0_1_0_1_0_0);
    decode_case("VREDMAX", encode(4, NVP_PERM_VREDMAX, 0), 0, 9'b1_0_0_0_1_0_1_0_0);
    decode_case("VBFLY", encode(4, NVP_PERM_VBFLY, 0, 0, 5), 0, 9'b1_1_0_0_1_1_1_0_0);
    decode_case("VSPLAT", encode(4, NVP_PERM_VSPLAT, 1), 0, 9'b0_0_0_0_1_0_1_0_0);
    decode_case("VMVS", encode(4, NVP_PERM_VMVS, 0), 0, 9'b1_0_0_0_0_0_1_1_0);
    decode_case("VINS", encode(4, NVP_PERM_VINS, 1), 0, 9'b1_0_0_0_1_0_1_0_0);
    decode_case("VLD unit", encode(5, NVP_LSU_VLD, 0, 0), 0, 9'b0_0_0_0_1_0_1_0_0);
    decode_case("VLD indexed", encode(5, NVP_LSU_VLD, 0, 2), 0, 9'b0_1_0_0_1_0_1_0_0);
    decode_case("VST strided circ", encode(5, NVP_LSU_VST, 1, 1, 0, 0, 1), 0,
                9'b1_0_0_0_0_0_1_0_0);
    decode_case("VST indexed", encode(5, NVP_LSU_VST, 0, 2), 0, 9'b1_1_0_0_0_0_1_0_0);
    decode_case("NOP", encode(0, NVP_CTRL_NOP), 0, 9'b0_0_0_0_0_0_0_0_0);
    decode_case("GETA", encode(0, NVP_CTRL_GETA, 0, 0, 0, 0, 1), 0, 9'b0_0_0_0_0_0_0_1_0);
    decode_case("RET", encode(0, NVP_CTRL_RET), 0, 9'b0_0_0_0_0_0_0_1_0);
    decode_case("SETVL 64", encode(0, NVP_CTRL_SETVL), 32'hFFFF_FF40, 9'b0_0_0_0_0_0_0_0_0);
    decode_case("SETVL 1", encode(0, NVP_CTRL_SETVL), 32'h1, 9'b0_0_0_0_0_0_0_0_0);
    decode_case("ADDA", encode(0, NVP_CTRL_ADDA, 1), 0, 9'b0_0_0_0_0_0_0_0_0);
    drain();
  endtask

  // Every encoding of UNIT, FUNC, SRC, AMODE, WB and CIRC against the model, with
  // SHIFT often at the edges of the readout range
  task automatic test_decode_sweep();
    logic [63:0] word;
    logic [31:0] s0;
    int edges[6] = '{-32, -31, -16, -15, 0, 31};
    int shift_rejected = 0;
    int negative_accepted = 0;
    $display("decode: sweep of unit, func, src, amode, wb and circ");
    fetch_random = 1'b1;
    fetch_rate = 100;
    release_rate = 100;
    squash_rate = 0;
    for (int unit_code = 0; unit_code < 8; unit_code++) begin
      for (int func = 0; func < 32; func++) begin
        for (int fields = 0; fields < 64; fields++) begin
          word = {rnd(), rnd()};
          word[63:61] = 3'(unit_code);
          word[60:56] = 5'(func);
          word[29:28] = 2'(fields[1:0]);
          word[13:12] = 2'(fields[3:2]);
          word[21] = fields[4];
          word[11] = fields[5];
          word[6:0] = 7'(pick(0, 70));
          if (chance(50)) word[20:15] = 6'(edges[pick(0, 5)]);
          s0 = rnd();
          s0[6:0] = 7'(fields % 2 == 0 ? pick(0, 66) : rnd());
          if (readout_shift_undefined(word)) shift_rejected++;
          else if (unit_code == 1 && word[20] && (func inside {0, 6} || (func <= 5 && word[21])) &&
                   fields[1:0] != 3 && fields[3:2] != 3 && !(func == 6 && fields[1:0] == 2))
            negative_accepted++;
          send(word, s0, rnd());
        end
      end
    end
    fetch_random = 1'b0;
    drain();
    $display("decode: %0d readouts with F + SHIFT below 0, %0d accepted with a negative SHIFT",
             shift_rejected, negative_accepted);
    check(shift_rejected >= 20, $sformatf("sweep: %0d readouts with F + SHIFT below 0",
                                          shift_rejected));
    check(negative_accepted >= 20, $sformatf("sweep: %0d readouts accepted with a negative SHIFT",
                                             negative_accepted));
  endtask

  // Fetch and release at full rate in the background
  task automatic auto_drain();
    fetch_random = 1'b1;
    fetch_rate = 100;
    release_rate = 100;
    squash_rate = 0;
  endtask

  task automatic test_rejections();
    $display("decode: rejections");
    drain();
    auto_drain();
    reject_case("UNIT 6", encode(6, 0), 0, 4'b0001);
    reject_case("UNIT 7", encode(7, 3), 0, 4'b0001);
    reject_case("CTRL FUNC 10", encode(0, 10), 0, 4'b0001);
    reject_case("MAC FUNC 7", encode(1, 7), 0, 4'b0001);
    reject_case("MAC FUNC 21", encode(1, 21), 0, 4'b0001);
    reject_case("FMA FUNC 15", encode(2, 15), 0, 4'b0001);
    reject_case("ROT FUNC 11", encode(3, 11), 0, 4'b0001);
    reject_case("PERM FUNC 12", encode(4, 12), 0, 4'b0001);
    reject_case("LSU FUNC 2", encode(5, 2), 0, 4'b0001);
    reject_case("SRC 3", encode(1, NVP_MAC_VADD, 3), 0, 4'b0001);
    reject_case("AMODE 3", encode(5, NVP_LSU_VLD, 0, 3), 0, 4'b0001);
    reject_case("AMODE 3 on MAC", encode(1, NVP_MAC_VADD, 0, 3), 0, 4'b0001);
    reject_case("SRC 2 on VABS", encode(1, NVP_MAC_VABS, 2), 0, 4'b0001);
    reject_case("SRC 2 on VRDACC", encode(1, NVP_MAC_VRDACC, 2), 0, 4'b0001);
    reject_case("SRC 2 on VFNEG", encode(2, NVP_FMA_VFNEG, 2), 0, 4'b0001);
    reject_case("SRC 2 on ROT", encode(3, NVP_ROT_VROTK, 2, 0, 0, 0, 0, 4), 0, 4'b0001);
    reject_case("SRC 2 on PERM", encode(4, NVP_PERM_VSLUP, 2), 0, 4'b0001);
    reject_case("SRC 2 on LSU", encode(5, NVP_LSU_VST, 2), 0, 4'b0001);
    reject_case("SRC 2 on CTRL", encode(0, NVP_CTRL_NOP, 2), 0, 4'b0001);
    reject_case("CIRC indexed", encode(5, NVP_LSU_VLD, 0, 2, 0, 0, 1), 0, 4'b0001);
    reject_case("VROTK LOG2N 0", encode(3, NVP_ROT_VROTK, 0, 0, 0, 0, 0, 0), 0, 4'b0001);
    reject_case("VROTK LOG2N 13", encode(3, NVP_ROT_VROTK, 1, 0, 0, 0, 0, 13), 0, 4'b0001);
    reject_case("VROTA LOG2N 0", encode(3, NVP_ROT_VROTA, 1, 0, 0, 0, 0, 0), 0, 4'b0000);
    reject_case("VBFLY IMM 6", encode(4, NVP_PERM_VBFLY, 0, 0, 6), 0, 4'b0001);
    reject_case("VBFLY IMM 127", encode(4, NVP_PERM_VBFLY, 0, 0, 127), 0, 4'b0001);
    reject_case("LOOP 0", encode(0, NVP_CTRL_LOOP, 0, 0, 0), 5, 4'b0001);
    reject_case("LOOP 65", encode(0, NVP_CTRL_LOOP, 0, 0, 65), 5, 4'b0001);
    reject_case("LOOP 127", encode(0, NVP_CTRL_LOOP, 0, 0, 127), 5, 4'b0001);
    reject_case("SETVL 0", encode(0, NVP_CTRL_SETVL), 32'h0000_0100, 4'b0001);
    reject_case("SETVL 65", encode(0, NVP_CTRL_SETVL), 65, 4'b0001);
    reject_case("SETVL 127", encode(0, NVP_CTRL_SETVL), 127, 4'b0001);
    reject_case("SETVL 64", encode(0, NVP_CTRL_SETVL), 64, 4'b0000);
    reject_case("SETVL 5 high bits", encode(0, NVP_CTRL_SETVL), 32'hFFFF_FF05, 4'b0000);

    // Readout shift F + SHIFT at and below 0
    reject_case("VMUL Q31 SHIFT -31", encode(1, NVP_MAC_VMUL, .shift(-31)), 0, 4'b0000);
    reject_case("VMUL Q31 SHIFT -32", encode(1, NVP_MAC_VMUL, .shift(-32)), 0, 4'b0001);
    reject_case("VMUL Q15 SHIFT -15", encode(1, NVP_MAC_VMUL, .shift(-15), .q15(1)), 0, 4'b0000);
    reject_case("VMUL Q15 SHIFT -16", encode(1, NVP_MAC_VMUL, .shift(-16), .q15(1)), 0, 4'b0001);
    reject_case("VMUL Q15 SHIFT -32", encode(1, NVP_MAC_VMUL, .shift(-32), .q15(1)), 0, 4'b0001);
    reject_case("VMUL Q31 SHIFT 31", encode(1, NVP_MAC_VMUL, .shift(31)), 0, 4'b0000);
    reject_case("VMUL Q15 SHIFT 31", encode(1, NVP_MAC_VMUL, .shift(31), .q15(1)), 0, 4'b0000);
    reject_case("VRDACC Q31 SHIFT -31", encode(1, NVP_MAC_VRDACC, 1, .shift(-31)), 0, 4'b0000);
    reject_case("VRDACC Q31 SHIFT -32", encode(1, NVP_MAC_VRDACC, 1, .shift(-32)), 0, 4'b0001);
    reject_case("VRDACC Q15 SHIFT -15", encode(1, NVP_MAC_VRDACC, 1, .shift(-15), .q15(1)), 0,
                4'b0000);
    reject_case("VRDACC Q15 SHIFT -16", encode(1, NVP_MAC_VRDACC, 1, .shift(-16), .q15(1)), 0,
                4'b0001);
    reject_case("VMAC WB Q31 SHIFT -31", encode(1, NVP_MAC_VMAC, .wb(1), .shift(-31)), 0,
                4'b0000);
    reject_case("VMAC WB Q31 SHIFT -32", encode(1, NVP_MAC_VMAC, .wb(1), .shift(-32)), 0,
                4'b0001);
    reject_case("VMSU WB Q15 SHIFT -16", encode(1, NVP_MAC_VMSU, .wb(1), .shift(-16), .q15(1)),
                0, 4'b0001);
    reject_case("VMACS WB Q15 SHIFT -15", encode(1, NVP_MAC_VMACS, .wb(1), .shift(-15), .q15(1)),
                0, 4'b0000);
    reject_case("VMACR WB Q31 SHIFT -32", encode(1, NVP_MAC_VMACR, .wb(1), .shift(-32)), 0,
                4'b0001);
    reject_case("VMSUR WB Q15 SHIFT -16", encode(1, NVP_MAC_VMSUR, .wb(1), .shift(-16), .q15(1)),
                0, 4'b0001);
    // SHIFT is not checked where nothing is read out
    reject_case("VMAC Q31 SHIFT -32", encode(1, NVP_MAC_VMAC, .shift(-32)), 0, 4'b0000);
    reject_case("VMACR Q15 SHIFT -32", encode(1, NVP_MAC_VMACR, .shift(-32), .q15(1)), 0,
                4'b0000);
    reject_case("VADD Q31 SHIFT -32", encode(1, NVP_MAC_VADD, .shift(-32)), 0, 4'b0000);
    reject_case("VSHR Q15 SHIFT -32", encode(1, NVP_MAC_VSHR, .shift(-32), .q15(1)), 0, 4'b0000);
    reject_case("VFMUL SHIFT -32", encode(2, NVP_FMA_VFMUL, .shift(-32)), 0, 4'b0000);
    reject_case("VLD SHIFT -32", encode(5, NVP_LSU_VLD, .shift(-32), .q15(1)), 0, 4'b0000);

    // Fourth level: LOOP 10 { LOOP 8 { LOOP 6 { LOOP 2 {...} } } }
    reject_case("level 1", encode(0, NVP_CTRL_LOOP, 0, 0, 10), 1, 4'b0000);
    reject_case("level 2", encode(0, NVP_CTRL_LOOP, 0, 0, 8), 1, 4'b0000);
    reject_case("level 3", encode(0, NVP_CTRL_LOOP, 0, 0, 6), 1, 4'b0000);
    reject_case("level 4", encode(0, NVP_CTRL_LOOP, 0, 0, 2), 1, 4'b0010);
    // Three levels are still open, so a short LOOP is refused as well
    reject_case("still level 4", encode(0, NVP_CTRL_LOOP, 0, 0, 1), 1, 4'b0010);
    // Four more entries close level 3, and level 2 then has one entry left
    repeat (4) send(encode(1, NVP_MAC_VADD));
    reject_case("last entry of level 2", encode(0, NVP_CTRL_LOOP, 0, 0, 1), 1, 4'b1000);
    // Level 1 has one entry left
    reject_case("last entry of level 1", encode(0, NVP_CTRL_NOP), 1, 4'b0000);
    reject_case("outside", encode(0, NVP_CTRL_LOOP, 0, 0, 64), 1, 4'b0000);

    // Outermost body past 64: LOOP 64 { 60 x NOP, LOOP 10 }
    repeat (60) send(encode(0, NVP_CTRL_NOP));
    reject_case("body", encode(0, NVP_CTRL_LOOP, 0, 0, 10), 1, 4'b0100);
    reject_case("last three", encode(0, NVP_CTRL_LOOP, 0, 0, 2), 1, 4'b0000);
    repeat (2) send(encode(0, NVP_CTRL_NOP));

    // Overlap: LOOP 4 { NOP, LOOP 5 }
    reject_case("outer 4", encode(0, NVP_CTRL_LOOP, 0, 0, 4), 1, 4'b0000);
    send(encode(0, NVP_CTRL_NOP));
    reject_case("overlap", encode(0, NVP_CTRL_LOOP, 0, 0, 5), 1, 4'b1000);
    repeat (2) send(encode(0, NVP_CTRL_NOP));
    drain();

    // Sticky bits gather, and a write of one clears only its own bit
    apb_write(RegError, 32'hF);
    send(encode(7, 0));
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 2));
    send(encode(0, NVP_CTRL_NOP));
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 2));
    step();
    expect_read(RegError, 32'h9);
    apb_write(RegError, 32'h1);
    expect_read(RegError, 32'h8);
    apb_write(RegError, 32'h8, 4'h7, 1'b1);
    expect_read(RegError, 32'h8);
    drain();
  endtask

  // A rejected command keeps its place in the loop body
  task automatic test_rejected_in_body();
    int first;
    logic [31:0] data;
    $display("decode: rejected command inside a loop body");
    drain();
    apb_write(RegError, 32'hF);
    first = queue_model.size();
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 3), 32'd4);
    send(encode(1, NVP_MAC_VADD));
    send(encode(6, 1));
    send(encode(1, NVP_MAC_VSUB));
    step();
    check(queue_model.size() == first + 4, "LOOP and three body entries queued");
    check(fetch_valid_o && fetch_uop_o.func == NVP_CTRL_LOOP && !fetch_uop_o.rejected,
          "LOOP entry");
    fetch_ready_i = 1'b1;
    step();
    check(fetch_uop_o.unit == NVP_UNIT_MAC && fetch_uop_o.func == NVP_MAC_VADD, "first entry");
    step();
    check(fetch_uop_o.rejected && fetch_uop_o.unit == NVP_UNIT_CTRL &&
          fetch_uop_o.func == NVP_CTRL_NOP, "second entry is a rejected NOP");
    step();
    check(fetch_uop_o.unit == NVP_UNIT_MAC && fetch_uop_o.func == NVP_MAC_VSUB &&
          !fetch_uop_o.rejected, "third entry");
    fetch_ready_i = 1'b0;
    expect_read(RegError, 32'h1);
    // The body has ended, so a LOOP 64 opens a new outermost body
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 64));
    step();
    expect_read(RegError, 32'h1);
    auto_drain();
    repeat (64) send(encode(0, NVP_CTRL_NOP));
    drain();

    // LOOP 3 { A, undefined, LOOP 1 { B } }: the inner LOOP is the last entry
    // of the body, so its own body overlaps
    apb_write(RegError, 32'hF);
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 3));
    send(encode(1, NVP_MAC_VADD));
    send(encode(1, 31));
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 1));
    send(encode(1, NVP_MAC_VSUB));
    step();
    apb_read(RegError, data);
    check(data == 32'h9, "ERROR after overlap behind a rejected entry");
    check(queue_model.size() == 5 && queue_model[2].rejected && queue_model[3].rejected &&
          !queue_model[4].rejected, "five entries, two of them rejected");
    drain();
  endtask

  // CTRL.ABORT as nvp_trap answers it: the command port held from the request
  // on, and the FIFO emptied in the last cycle of the hold. The command waiting
  // on the port is taken in the first cycle after that.
  task automatic abort_then_send(logic [63:0] word, logic [31:0] s0 = '0);
    cmd_hold_i = 1'b1;
    cmd_valid_i = 1'b1;
    cmd_instr_i = word;
    cmd_scalar0_i = s0;
    steps(3);
    abort_i = 1'b1;
    step();
    check(!cmd_fire, "command taken during the abort");
    abort_i = 1'b0;
    cmd_hold_i = 1'b0;
    step();
    check(cmd_fire, "command not taken in the first cycle after the abort");
    cmd_valid_i = 1'b0;
  endtask

  // The bodies of discarded commands are closed, so the first LOOP after an
  // abort opens an outermost body
  task automatic test_abort_bodies();
    apb_request_t request;
    logic [31:0] data;
    $display("decode: loop bodies discarded by an abort");
    drain();
    apb_write(RegError, 32'hF);
    apb_write(RegIrqStatus, 32'hF);

    // One entry of LOOP 6 has arrived, and it comes in the cycle of the write
    send(encode(0, NVP_CTRL_SETVL), 8);
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 6), 2);
    request = '{write: 1'b1, offset: RegCtrl, data: 32'h4, strobe: 4'hF};
    apb_requests.push_back(request);
    step();
    cmd_valid_i = 1'b1;
    cmd_instr_i = encode(1, NVP_MAC_VADD);
    step();
    check(apb_done && !apb_error && cmd_fire, "VADD and the ABORT write in one cycle");
    abort_then_send(encode(0, NVP_CTRL_LOOP, 0, 0, 6), 1);
    for (int n = 1; n <= 7; n++) send(encode(0, NVP_CTRL_RET), n);
    step();
    check(queue_model.size() == 8 && fetch_valid_o && fetch_uop_o.func == NVP_CTRL_LOOP &&
          !fetch_uop_o.rejected, "LOOP after the abort is queued as a LOOP");
    expect_read(RegError, 32'h0);
    apb_read(RegIrqStatus, data);
    check(!data[3], "IRQ_STATUS.ERROR after the abort");
    drain();

    // 60 entries of LOOP 64 have arrived, so a nested LOOP 64 would break BODY
    auto_drain();
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 64), 3);
    repeat (60) send(encode(0, NVP_CTRL_NOP));
    apb_write(RegCtrl, 32'h4);
    abort_then_send(encode(0, NVP_CTRL_LOOP, 0, 0, 64), 3);
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 10), 2);
    repeat (63) send(encode(0, NVP_CTRL_NOP));
    step();
    expect_read(RegError, 32'h0);
    drain();

    // Three levels open, so a LOOP would break NESTING
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 10), 2);
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 8), 2);
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 6), 2);
    apb_write(RegCtrl, 32'h4);
    abort_then_send(encode(0, NVP_CTRL_LOOP, 0, 0, 4), 2);
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 3), 2);
    send(encode(0, NVP_CTRL_LOOP, 0, 0, 2), 2);
    repeat (2) send(encode(1, NVP_MAC_VADD));
    step();
    expect_read(RegError, 32'h0);
    drain();
    apb_write(RegIrqStatus, 32'hF);
  endtask

  // Command FIFO pointers, directed
  task automatic test_fifo_directed();
    $display("fifo: fill, fetch, squash and release");
    drain();
    cmd_valid_i = 1'b1;
    for (int n = 0; n < NVP_CMDQ_DEPTH; n++) begin
      cmd_instr_i = encode(0, NVP_CTRL_RET);
      cmd_scalar0_i = n;
      step();
      check(cmd_fire, "command taken while FIFO not full");
    end
    step();
    check(!cmd_fire && !cmd_ready_o, "full FIFO takes no command");
    cmd_valid_i = 1'b0;

    // Fetching everything frees nothing
    fetch_ready_i = 1'b1;
    repeat (NVP_CMDQ_DEPTH) step();
    fetch_ready_i = 1'b0;
    step();
    check(!fetch_valid_o && !cmd_ready_o, "all fetched, none released");

    // Squash goes back to the oldest entry
    squash_i = 1'b1;
    step();
    squash_i = 1'b0;
    check(fetch_valid_o && fetch_uop_o.scalar0 == 0, "squash refetches the oldest entry");

    // Release and squash in one cycle
    fetch_ready_i = 1'b1;
    repeat (5) step();
    fetch_ready_i = 1'b0;
    release_i = 1'b1;
    step();
    release_i = 1'b0;
    check(fetch_uop_o.scalar0 == 5, "fetch pointer after five fetches");
    release_i = 1'b1;
    squash_i = 1'b1;
    step();
    release_i = 1'b0;
    squash_i = 1'b0;
    check(fetch_uop_o.scalar0 == 2, "squash with release lands after the released entry");
    check(cmd_ready_o, "releases free entries");
    drain();
  endtask

  // Random traffic on every port, with the model checking every cycle
  task automatic test_random(string name, int cycles, int fetch_pct, int release_pct,
                             int squash_pct, int ready_pct, int resets);
    int reset_at[$];
    $display("random: %s", name);
    for (int n = 0; n < resets; n++) reset_at.push_back(pick(100, cycles - 100));
    cmd_random = 1'b1;
    cmd_rate = 70;
    fetch_random = 1'b1;
    fetch_rate = fetch_pct;
    release_rate = release_pct;
    squash_rate = squash_pct;
    result_random = 1'b1;
    res_ready_rate = ready_pct;
    status_random = 1'b1;
    apb_random = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      bit do_reset = 1'b0;
      foreach (reset_at[k]) if (reset_at[k] == n) do_reset = 1'b1;
      if (do_reset) begin
        step(1'b1);
        repeat (pick(1, 4)) step();
        release_reset();
      end else begin
        step();
      end
    end
    agents_off();
    idle_inputs();
    apb_requests.delete();
    while (apb_phase != 0) step();
    drain();
    while (results_model.size() != 0 || pending_model != 0) begin
      result_push_i = pending_model > 0;
      result_data_i = rnd();
      res_ready_i = 1'b1;
      step();
    end
    result_push_i = 1'b0;
    res_ready_i = 1'b0;
    step();
  endtask

  // Results in order with host backpressure, directed
  task automatic test_results_directed();
    $display("results: allocation and in-order return");
    result_alloc_i = 1'b1;
    repeat (NVP_RESULT_SLOTS) step();
    result_alloc_i = 1'b0;
    check(!result_slot_free_o, "all slots taken");
    for (int n = 0; n < 3; n++) begin
      result_push_i = 1'b1;
      result_data_i = 32'hA000_0000 + n;
      step();
    end
    result_push_i = 1'b0;
    repeat (3) step();
    check(res_valid_o && res_data_o == 32'hA000_0000, "first result held under backpressure");
    res_ready_i = 1'b1;
    step();
    res_ready_i = 1'b0;
    check(result_slot_free_o, "host read frees a slot");
    check(res_valid_o && res_data_o == 32'hA000_0001, "second result next");
    // A squash drops the slots that were taken and not yet filled
    squash_i = 1'b1;
    step();
    squash_i = 1'b0;
    res_ready_i = 1'b1;
    repeat (3) step();
    res_ready_i = 1'b0;
    check(!res_valid_o, "results drained");
    check(result_slot_free_o, "slots free after squash and reads");
  endtask

  // Register map, directed
  task automatic test_registers();
    $display("registers: map, refused writes, strobes and interrupts");
    drain();
    expect_read(RegId, IdValue);
    expect_read(RegCtrl, 32'h0);
    expect_read(RegCount0, 32'h0);
    expect_read(RegCount0 + 8, 32'h0);
    expect_read('h3FC, 32'h0);
    apb_write(RegId, 32'hFFFF_FFFF);
    expect_read(RegId, IdValue);
    quiescent_i = 1'b1;
    expect_read(RegStatus, 32'h12);

    // IRQ_EN and a strobe refusal
    apb_write(RegIrqEn, 32'h5);
    expect_read(RegIrqEn, 32'h5);
    apb_write(RegIrqEn, 32'hF, 4'hE, 1'b1);
    expect_read(RegIrqEn, 32'h5);
    apb_write(RegIrqEn, 32'hF, 4'h0, 1'b1);
    expect_read(RegIrqEn, 32'h5);

    // MODE while idle, then refused while running
    apb_write(RegMode, 32'h0000_2ABC);
    // VL outside 1 to 64 is refused even while idle
    apb_write(RegMode, 32'h0000_2A80, 4'hF, 1'b1);
    apb_write(RegMode, 32'h0000_2AC1, 4'hF, 1'b1);
    busy_i = 1'b1;
    expect_read(RegStatus, 32'h11);
    apb_write(RegMode, 32'h0000_0040, 4'hF, 1'b1);
    apb_write(RegFlags, 32'h1F, 4'hF, 1'b1);
    apb_write(RegProt0 + 4, 32'h1000, 4'hF, 1'b1);
    apb_write(RegWatch0 + 16, 32'h1000, 4'hF, 1'b1);
    apb_write(RegIrqEn, 32'hF);
    apb_write(RegCtrl, 32'h1);
    // Halted and trapped count as stopped, so the writes go through
    halted_i = 1'b1;
    expect_read(RegStatus, 32'h19);
    apb_write(RegProt0 + 20, 32'h2000);
    apb_write(RegProt0 + 24, 32'h7);
    halted_i = 1'b0;
    trapped_i = 1'b1;
    apb_write(RegWatch0 + 24, 32'h5);
    apb_write(RegMode, 32'h0000_0001);
    trapped_i = 1'b0;
    busy_i = 1'b0;
    expect_read(RegProt0 + 20, 32'h2000);
    expect_read(RegProt0 + 24, 32'h7);
    expect_read(RegWatch0 + 24, 32'h5);
    check(prot_o[1].limit == 32'h2000 && prot_o[1].enable && prot_o[1].deny_store,
          "prot_o follows PROT1");
    check(watch_o[1].enable && watch_o[1].on_store && !watch_o[1].on_load, "watch_o follows WATCH1");
    apb_write(RegProt0 + 28, 32'hFFFF_FFFF);
    expect_read(RegProt0 + 28, 32'h0);

    // A queued command makes the unit busy
    send(encode(0, NVP_CTRL_NOP));
    expect_read(RegStatus, 32'h1);
    apb_write(RegMode, 32'h0000_0040, 4'hF, 1'b1);
    // Once trapped, the queued command no longer holds QUIESCENT low
    trapped_i = 1'b1;
    expect_read(RegStatus, 32'h15);
    trapped_i = 1'b0;
    drain();

    // Flags: sticky, W1C, set wins over clear
    flags_set_i = 5'b10010;
    step();
    flags_set_i = '0;
    expect_read(RegFlags, 32'h12);
    apb_write(RegFlags, 32'h02);
    expect_read(RegFlags, 32'h10);
    apb_write(RegFlags, 32'h10);
    expect_read(RegFlags, 32'h0);

    // Interrupt sources
    apb_write(RegIrqStatus, 32'hF);
    apb_write(RegIrqEn, 32'h0);
    trap_event_i = 1'b1;
    step();
    trap_event_i = 1'b0;
    halt_event_i = 1'b1;
    step();
    halt_event_i = 1'b0;
    step();
    check(!irq_o, "irq_o masked");
    expect_read(RegIrqStatus, 32'h3);
    apb_write(RegIrqEn, 32'h2);
    check(irq_o, "irq_o from HALT");
    apb_write(RegIrqStatus, 32'h2);
    check(!irq_o, "irq_o cleared");
    busy_i = 1'b1;
    steps(2);
    busy_i = 1'b0;
    steps(2);
    expect_read(RegIrqStatus, 32'h5);
    apb_write(RegIrqEn, 32'h4);
    check(irq_o, "irq_o from IDLE");
    apb_write(RegIrqStatus, 32'hF);
    apb_write(RegIrqEn, 32'h8);
    send(encode(6, 0));
    step();
    check(irq_o, "irq_o from ERROR");
    apb_write(RegError, 32'hF);
    apb_write(RegIrqStatus, 32'h8);
    check(!irq_o, "irq_o after ERROR cleared");
    apb_write(RegIrqEn, 32'h0);
    drain();

    // Committed state views
    loop_i[1] = '{active: 1'b1, start: 6'd5, last: 6'd9, remaining: 16'hBEEF};
    fill_i = 7'd64;
    filling_i = 1'b1;
    areg_i[7] = '{addr: 32'h1111_2222, base: 32'h3333_4444, length: 32'h5555_6666};
    expect_read(RegLoop0 + 12, 32'h0001_BEEF);
    expect_read(RegLoop0 + 16, 32'h5);
    expect_read(RegLoop0 + 20, 32'h9);
    expect_read(RegFill, 32'h140);
    expect_read(RegAreg0 + 84, 32'h1111_2222);
    expect_read(RegAreg0 + 88, 32'h3333_4444);
    expect_read(RegAreg0 + 92, 32'h5555_6666);
    trap_cause_i = 32'h0000_2A13;
    expect_read(RegTrapCause, 32'h0000_2A13);
    mode_i = NVP_MODE_RESET;
    expect_read(RegMode, 32'h0000_0340);
  endtask

  // A sticky bit set in the cycle of a write-one-to-clear stays set
  task automatic test_set_beats_clear();
    apb_request_t request;
    $display("registers: set and clear in one cycle");
    drain();
    apb_write(RegError, 32'hF);
    apb_write(RegFlags, 32'h1F);
    apb_write(RegIrqStatus, 32'hF);
    for (int reg_index = 0; reg_index < 3; reg_index++) begin
      request = '{write: 1'b1, offset: RegError, data: 32'hF, strobe: 4'hF};
      if (reg_index == 1) request.offset = RegFlags;
      if (reg_index == 2) request.offset = RegIrqStatus;
      apb_requests.push_back(request);
      step();
      cmd_valid_i = reg_index == 0;
      cmd_instr_i = encode(7, 0);
      flags_set_i = reg_index == 1 ? 5'h04 : 5'h00;
      trap_event_i = reg_index == 2;
      step();
      check(apb_done && !apb_error, "clear in the access cycle");
      check(cmd_fire == (reg_index == 0), "command in the access cycle");
      cmd_valid_i = 1'b0;
      flags_set_i = '0;
      trap_event_i = 1'b0;
      drain();
    end
    expect_read(RegError, 32'h1);
    expect_read(RegFlags, 32'h4);
    expect_read(RegIrqStatus, 32'h1);
    drain();
    apb_write(RegError, 32'hF);
    apb_write(RegFlags, 32'h1F);
    apb_write(RegIrqStatus, 32'hF);
  endtask

  // Reset in mid-traffic, and the first transfers after it. Release here is
  // edge 2 of the synchronizer count, so the readies rise after edge 3 and
  // the first command and APB access complete at edge 4.
  task automatic test_reset_edges();
    apb_request_t request;
    $display("reset: first transfers at edge 4");
    idle_inputs();

    // An APB read whose access phase waits through reset
    step(1'b1);
    request = '{write: 1'b0, offset: RegId, data: '0, strobe: 4'h0};
    apb_requests.push_back(request);
    cmd_valid_i = 1'b1;
    cmd_instr_i = encode(0, NVP_CTRL_RET);
    steps(3);
    check(apb_phase == 2 && !apb_done, "APB access held in reset");
    release_reset();
    #1;
    check(!cmd_ready_o && !pready_o, "ready before edge 3");
    step();
    check(!cmd_fire, "command taken at edge 3");
    check(!apb_done, "APB access completed at edge 3");
    check(cmd_ready_o && pready_o, "ready low after edge 3");
    step();
    check(cmd_fire, "command not taken at edge 4");
    check(apb_done && apb_rdata == IdValue, "APB read not completed at edge 4");
    cmd_valid_i = 1'b0;
    step();

    // A CTRL write whose access phase starts before edge 3 pulses halt_req_o
    // once, after edge 4
    step(1'b1);
    step();
    request = '{write: 1'b1, offset: RegCtrl, data: 32'h1, strobe: 4'hF};
    apb_requests.push_back(request);
    step();
    release_reset();
    step();
    check(apb_phase == 2 && !apb_done, "APB write completed at edge 3");
    check(!halt_req_o, "halt request from a write at edge 3");
    step();
    check(apb_done && !apb_error, "APB write not completed at edge 4");
    check(halt_req_o, "no halt request after edge 4");
    step();
    check(!halt_req_o, "halt request longer than one cycle");

    // An IRQ_EN write in the same position lands once
    step(1'b1);
    step();
    request = '{write: 1'b1, offset: RegIrqEn, data: 32'h9, strobe: 4'hF};
    apb_requests.push_back(request);
    step();
    release_reset();
    steps(2);
    check(apb_done && !apb_error, "IRQ_EN write not completed at edge 4");
    step();
    expect_read(RegIrqEn, 32'h9);
    drain();
    apb_write(RegIrqEn, 32'h0);
  endtask

  initial begin
    rst_ni = 1'b0;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;
    pprot_i = '0;
    mode_i = NVP_MODE_RESET;
    loop_i = '0;
    fill_i = '0;
    filling_i = 1'b0;
    areg_i = '0;
    trap_cause_i = '0;
    trap_pos_i = '0;
    trap_scalar_i = '0;
    apb_phase = 0;
    apb_done = 1'b0;
    void'($value$plusargs("seed=%d", rng_state));
    idle_inputs();
    agents_off();
    model_reset();
    @(posedge clk_i);
    #1;
    steps(3);
    release_reset();
    step();

    test_registers();
    test_set_beats_clear();
    test_decode_directed();
    test_rejections();
    test_rejected_in_body();
    test_abort_bodies();
    test_fifo_directed();
    test_results_directed();
    test_reset_edges();
    test_decode_sweep();
    test_random("busy host, fast fetch", 20000, 80, 60, 1, 70, 4);
    test_random("slow fetch, host backpressure", 20000, 25, 40, 2, 15, 4);
    test_random("bursty release and squash", 20000, 60, 15, 6, 50, 6);

    // Events that the random tests must have reached
    check(seen_error[ErrUndefined] > 0, "no UNDEFINED rejection seen");
    check(seen_error[ErrNesting] > 0, "no NESTING rejection seen");
    check(seen_error[ErrBody] > 0, "no BODY rejection seen");
    check(seen_error[ErrOverlap] > 0, "no OVERLAP rejection seen");
    check(seen_full > 0, "FIFO never full");
    check(seen_squash_release > 0, "no squash with release");
    check(seen_squash_refetch > 0, "no squash of several fetched entries");
    check(seen_result_backpressure > 0, "no result backpressure");
    check(seen_results_full > 0, "result slots never all taken");
    check(seen_refused_running > 0, "no write refused while running");
    check(seen_refused_strobe > 0, "no write refused for strobes");
    check(seen_resets >= 10, "fewer resets than planned");
    check(seen_irq_idle > 0, "no IDLE interrupt");
    $display("seen: undefined %0d nesting %0d body %0d overlap %0d full %0d squash+release %0d",
             seen_error[0], seen_error[1], seen_error[2], seen_error[3], seen_full,
             seen_squash_release);
    $display("seen: refused running %0d strobe %0d resets %0d idle irq %0d results full %0d",
             seen_refused_running, seen_refused_strobe, seen_resets, seen_irq_idle,
             seen_results_full);

    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
