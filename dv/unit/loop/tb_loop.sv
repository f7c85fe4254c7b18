// Unit testbench of nvp_loop
`timescale 1ns / 1ps

module tb_loop;
  import nvp_pkg::*;
  import loop_model_pkg::*;

  localparam int unsigned FifoDepth = NVP_CMDQ_DEPTH;
  localparam int unsigned Slots = NVP_RESULT_SLOTS;
  localparam int unsigned Seed = 32'h4e56_1007;

  typedef struct {
    int unsigned index;
    longint unsigned cycle;
  } flight_t;

  // Traffic knobs of one test, in percent per cycle (squash in tenths of a
  // percent, resume in percent of the squashes)
  typedef struct {
    int unsigned ready;
    int unsigned commit;
    int unsigned host_push;
    int unsigned host_read;
    int unsigned slot_block;
    int unsigned squash;
    int unsigned resume;
  } knobs_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  logic                                  fetch_valid_i;
  nvp_uop_t                              fetch_uop_i;
  logic [NVP_CMDQ_W-1:0]                 fetch_slot_i;
  logic                                  fetch_ready_o;
  logic                                  release_o;
  logic                                  result_slot_free_i;
  logic                                  result_alloc_o;
  logic                                  result_wait_o;
  logic                                  result_push_o;
  logic [31:0]                           result_data_o;
  logic                                  disp_valid_o;
  nvp_dispatch_t                         disp_o;
  logic                                  disp_ready_i;
  nvp_commit_t                           commit_i;
  logic                                  squash_i;
  logic                                  resume_i;
  nvp_resume_t                           resume_ctx_i;
  logic                                  mode_wr_valid_i;
  nvp_mode_t                             mode_wr_i;
  nvp_mode_t                             mode_o;
  nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop_o;
  logic [NVP_LOOPBUF_W:0]                fill_o;
  logic                                  filling_o;
  nvp_areg_t [NVP_AREGS-1:0]             areg_o;
  logic                                  busy_o;

  always #5 clk_i = ~clk_i;

  // The loop unit restarts from the committed state on any squash
  nvp_squash_t squash;
  logic trap_from_buffer;
  logic [NVP_LOOPBUF_W-1:0] trap_pos;
  assign squash = '{valid: squash_i, tag: '0, group: '0, keep: '0};

  nvp_loop dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .fetch_valid_i      (fetch_valid_i),
    .fetch_uop_i        (fetch_uop_i),
    .fetch_slot_i       (fetch_slot_i),
    .fetch_ready_o      (fetch_ready_o),
    .release_o          (release_o),
    .result_slot_free_i (result_slot_free_i),
    .result_alloc_o     (result_alloc_o),
    .result_wait_o      (result_wait_o),
    .result_push_o      (result_push_o),
    .result_data_o      (result_data_o),
    .disp_valid_o       (disp_valid_o),
    .disp_o             (disp_o),
    .disp_ready_i       (disp_ready_i),
    .commit_i           (commit_i),
    .squash_i           (squash),
    .freeze_i           (1'b0),
    .resume_i           (resume_i),
    .resume_ctx_i       (resume_ctx_i),
    .resume_scalar_valid_i(1'b0),
    .resume_scalar_i    ('0),
    .abort_i            (1'b0),
    .mode_wr_valid_i    (mode_wr_valid_i),
    .mode_wr_i          (mode_wr_i),
    .mode_o             (mode_o),
    .loop_o             (loop_o),
    .fill_o             (fill_o),
    .filling_o          (filling_o),
    .areg_o             (areg_o),
    .trap_from_buffer_o (trap_from_buffer),
    .trap_pos_o         (trap_pos),
    .busy_o             (busy_o)
  );

  loop_model model;
  knobs_t knobs;
  state_t committed;
  longint unsigned cycle;
  int unsigned errors;

  // Command FIFO model
  int unsigned host_limit;
  int unsigned pushed;
  int unsigned fetch_ptr;
  int unsigned commit_ptr;

  // Dispatch, commit and result slots
  int unsigned disp_index;
  int unsigned commit_index;
  flight_t in_flight[$];
  logic [NVP_TAG_W-1:0] tag_count;
  int unsigned slots_used;
  int unsigned slots_pending;
  logic [31:0] host_results[$];
  logic [31:0] expected_results[$];
  longint unsigned disp_cycle[int unsigned];
  logic mode_write_pending;
  nvp_mode_t mode_write_value;
  logic resume_request;
  nvp_resume_t resume_request_ctx;
  logic resume_next;

  // One squash forced in the first cycle that commit_index reaches a given value
  logic forced_squash;
  int unsigned forced_squash_at;

  // Coverage of the squash cases
  int unsigned squash_fill;
  int unsigned squash_inner_fill;
  int unsigned squash_replay;
  int unsigned squash_with_commit;
  int unsigned result_waits;
  int unsigned holds;
  int unsigned resumes_in_vl;
  int unsigned resumes_past_vl;

  // Program under construction
  nvp_uop_t prog[$];
  int unsigned next_id;
  logic [63:0] gen_state;
  nvp_areg_t shadow[NVP_AREGS];

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 10) $fatal(1, "too many mismatches");
  endfunction

  // Program generator, on its own stream so that the programs do not depend on bench timing
  function automatic logic [31:0] gen_word();
    gen_state ^= gen_state << 13;
    gen_state ^= gen_state >> 7;
    gen_state ^= gen_state << 17;
    return gen_state[31:0];
  endfunction

  function automatic int unsigned gen(int unsigned low, int unsigned high);
    return low + (gen_word() % (high - low + 1));
  endfunction

  function automatic bit gen_chance(int unsigned percent);
    return gen(0, 99) < percent;
  endfunction

  // Instruction builders
  function automatic nvp_uop_t ctrl(nvp_ctrl_e func);
    next_id++;
    return make_uop(NVP_UNIT_CTRL, func, next_id);
  endfunction

  function automatic void put(nvp_uop_t uop);
    prog.push_back(uop);
  endfunction

  function automatic void op_loop(int unsigned count, int unsigned body);
    nvp_uop_t uop;
    uop = ctrl(NVP_CTRL_LOOP);
    uop.imm = 7'(body);
    uop.scalar0 = {gen(0, 65535) << 16} | 32'(count);
    put(uop);
  endfunction

  function automatic void op_setvl(int unsigned vl);
    nvp_uop_t uop;
    uop = ctrl(NVP_CTRL_SETVL);
    uop.scalar0 = 32'(vl);
    put(uop);
  endfunction

  function automatic void op_setmode(logic [31:0] bits);
    nvp_uop_t uop;
    uop = ctrl(NVP_CTRL_SETMODE);
    uop.scalar0 = bits;
    put(uop);
  endfunction

  function automatic void op_seta(int unsigned ar, logic [31:0] addr, logic postmod,
                                  logic [31:0] step, logic circ);
    nvp_uop_t uop;
    uop = ctrl(NVP_CTRL_SETA);
    uop.ar = NVP_AREG_W'(ar);
    uop.scalar0 = addr;
    uop.scalar1 = step;
    uop.postmod = postmod;
    uop.circ = circ;
    put(uop);
  endfunction

  function automatic void op_setab(int unsigned ar, logic [31:0] base, logic [31:0] length);
    nvp_uop_t uop;
    uop = ctrl(NVP_CTRL_SETAB);
    uop.ar = NVP_AREG_W'(ar);
    uop.scalar0 = base;
    uop.scalar1 = length;
    uop.postmod = 1'(gen(0, 1));
    shadow[ar].base = base;
    shadow[ar].length = length;
    put(uop);
  endfunction

  function automatic void op_geta(int unsigned ar, logic postmod, logic [31:0] step, logic circ);
    nvp_uop_t uop;
    uop = ctrl(NVP_CTRL_GETA);
    uop.ar = NVP_AREG_W'(ar);
    uop.scalar1 = step;
    uop.postmod = postmod;
    uop.circ = circ;
    uop.result = 1'b1;
    put(uop);
  endfunction

  function automatic void op_ret(logic [31:0] value);
    nvp_uop_t uop;
    uop = ctrl(NVP_CTRL_RET);
    uop.scalar0 = value;
    uop.result = 1'b1;
    put(uop);
  endfunction

  function automatic void op_adda(int unsigned ar, logic [31:0] step, logic circ);
    nvp_uop_t uop;
    uop = ctrl(NVP_CTRL_ADDA);
    uop.ar = NVP_AREG_W'(ar);
    uop.scalar1 = step;
    uop.circ = circ;
    uop.postmod = 1'(gen(0, 1));
    put(uop);
  endfunction

  function automatic void op_mem(logic store, int unsigned ar, logic postmod, logic [31:0] step,
                                 logic circ);
    nvp_uop_t uop;
    next_id++;
    uop = make_uop(NVP_UNIT_LSU, store ? 5'(NVP_LSU_VST) : 5'(NVP_LSU_VLD), next_id);
    uop.ar = NVP_AREG_W'(ar);
    uop.scalar1 = step;
    uop.postmod = postmod;
    uop.circ = circ;
    uop.rd_vs1 = store;
    uop.wr_vd = !store;
    put(uop);
  endfunction

  function automatic void op_mac();
    nvp_uop_t uop;
    next_id++;
    uop = make_uop(NVP_UNIT_MAC, 5'(NVP_MAC_VMAC), next_id);
    uop.src = NVP_SRC_SCAL;
    uop.scalar0 = gen_word();
    uop.scalar1 = gen_word();
    uop.ar = NVP_AREG_W'(gen(0, 7));
    uop.postmod = 1'(gen(0, 1));
    uop.rd_vs1 = 1'b1;
    put(uop);
  endfunction

  function automatic void op_vmvs();
    nvp_uop_t uop;
    next_id++;
    uop = make_uop(NVP_UNIT_PERM, 5'(NVP_PERM_VMVS), next_id);
    uop.imm = 7'(gen(0, 63));
    uop.rd_vs1 = 1'b1;
    uop.result = 1'b1;
    put(uop);
  endfunction

  // A rejected command keeps its fields, LOOP included, and must act as a NOP
  function automatic void op_rejected();
    nvp_uop_t uop;
    next_id++;
    uop = make_uop(nvp_unit_e'(gen(0, 5)), 5'(gen(0, 9)), next_id);
    uop.ar = NVP_AREG_W'(gen(0, 7));
    uop.imm = 7'(gen(1, 4));
    uop.scalar0 = gen(0, 4);
    uop.scalar1 = gen_word();
    uop.postmod = 1'b1;
    uop.result = 1'b1;
    uop.rejected = 1'b1;
    put(uop);
  endfunction

  function automatic logic [31:0] random_step(int unsigned ar);
    int unsigned length;
    int unsigned magnitude;
    length = (shadow[ar].length == 0) ? 4 : int'(shadow[ar].length);
    magnitude = gen(0, length / 4) * 4;
    return gen_chance(50) ? 32'(magnitude) : -32'(magnitude);
  endfunction

  function automatic void op_random();
    int unsigned ar;
    int unsigned pick;
    ar = gen(0, 7);
    pick = gen(0, 99);
    if (pick < 22) begin
      op_mac();
    end else if (pick < 40) begin
      op_mem(1'(gen(0, 1)), ar, gen_chance(80), random_step(ar), gen_chance(70));
    end else if (pick < 46) begin
      op_seta(ar, shadow[ar].base + 32'(gen(0, int'(shadow[ar].length / 4)) * 4), gen_chance(30),
              random_step(ar), gen_chance(50));
    end else if (pick < 50) begin
      op_setab(ar, 32'(gen(0, 4095)) * 4, 32'(gen(1, 64)) * 4);
    end else if (pick < 58) begin
      op_adda(ar, random_step(ar), gen_chance(80));
    end else if (pick < 64) begin
      op_geta(ar, gen_chance(60), random_step(ar), gen_chance(80));
    end else if (pick < 68) begin
      op_ret(gen_word());
    end else if (pick < 74) begin
      op_setvl(gen(1, 64));
    end else if (pick < 78) begin
      op_setmode(gen_word());
    end else if (pick < 84) begin
      op_rejected();
    end else if (pick < 87) begin
      put(ctrl(NVP_CTRL_SYNC));
    end else begin
      put(ctrl(NVP_CTRL_NOP));
    end
  endfunction

  // Random body of exactly size entries at nesting depth
  function automatic void random_body(int unsigned depth, int unsigned size);
    int unsigned left;
    int unsigned inner;
    left = size;
    while (left > 0) begin
      if ((depth < NVP_LOOP_LEVELS) && (left >= 2) && gen_chance(20)) begin
        inner = gen(1, (left - 1 > 12) ? 12 : left - 1);
        op_loop(random_count(), inner);
        random_body(depth + 1, inner);
        left -= inner + 1;
      end else begin
        op_random();
        left--;
      end
    end
  endfunction

  function automatic int unsigned random_count();
    int unsigned pick;
    pick = gen(0, 99);
    if (pick < 10) return 0;
    if (pick < 25) return 1;
    return gen(2, 5);
  endfunction

  function automatic void random_program(int unsigned items);
    int unsigned size;
    for (int unsigned i = 0; i < items; i++) begin
      if (gen_chance(35)) begin
        size = gen(1, 40);
        op_loop(random_count(), size);
        random_body(1, size);
      end else begin
        op_random();
      end
    end
  endfunction

  // Resume context of a random resume. Half of the elements lie within three
  // of the committed VL, so that many land in VL's last group.
  function automatic nvp_resume_t random_context();
    nvp_resume_t ctx;
    int elem;
    elem = int'($urandom_range(NVP_ELEMS - 1));
    if (chance(50)) begin
      elem = int'(committed.mode.vl) + int'($urandom_range(6)) - 3;
      if (elem < 0) elem = 0;
      if (elem > NVP_ELEMS - 1) elem = NVP_ELEMS - 1;
    end
    ctx.resumed = 1'b1;
    ctx.elem = NVP_ELEM_W'(elem);
    ctx.suppress_fp = 1'($urandom);
    ctx.suppress_watch = 1'($urandom);
    return ctx;
  endfunction

  // Clock-by-clock drivers and checks
  task automatic reset_dut();
    rst_ni = 1'b0;
    fetch_valid_i = 1'b0;
    fetch_uop_i = '0;
    fetch_slot_i = '0;
    disp_ready_i = 1'b0;
    commit_i = '0;
    squash_i = 1'b0;
    resume_i = 1'b0;
    resume_ctx_i = '0;
    result_slot_free_i = 1'b1;
    mode_wr_valid_i = 1'b0;
    mode_wr_i = NVP_MODE_RESET;
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;
  endtask

  function automatic void check_committed();
    if (mode_o !== committed.mode) begin
      fail($sformatf("committed mode %h, expected %h", mode_o, committed.mode));
    end
    if (loop_o !== committed.loop) begin
      fail($sformatf("committed loop state %h, expected %h", loop_o, committed.loop));
    end
    if ((fill_o !== committed.fill) || (filling_o !== committed.filling)) begin
      fail($sformatf(
           "committed fill %0d/%0d, expected %0d/%0d",
           fill_o,
           filling_o,
           committed.fill,
           committed.filling
           ));
    end
    if (areg_o !== committed.areg) begin
      fail($sformatf("committed address registers %h, expected %h", areg_o, committed.areg));
    end
  endfunction

  // The resumed instruction must run elements e to VL-1, none when e is at or
  // above VL, and every group it leaves to issue must carry a lane. Groups run
  // from e's group to groups-1, with the lanes below e masked in the first one
  // and last_mask applied to the last one.
  function automatic void check_elements(logic [NVP_VL_W-1:0] vl);
    int unsigned first;
    int unsigned start;
    logic [NVP_LANES-1:0] lanes;
    logic [NVP_ELEMS-1:0] covered;
    logic [NVP_ELEMS-1:0] expected;

    first = resume_ctx_i.elem;
    start = first / NVP_LANES;
    covered = '0;
    for (int unsigned g = start; g < int'(disp_o.groups); g++) begin
      lanes = (g + 1 == int'(disp_o.groups)) ? disp_o.last_mask : '1;
      if (g == start) lanes &= NVP_LANES'({NVP_LANES{1'b1}} << (first % NVP_LANES));
      if (lanes == '0) begin
        fail($sformatf("dispatch %0d: resumed at element %0d with VL %0d, group %0d has no lane",
                       disp_index, first, vl, g));
      end
      covered |= NVP_ELEMS'(lanes) << (g * NVP_LANES);
    end

    expected = '0;
    for (int unsigned i = first; i < int'(vl); i++) expected[i] = 1'b1;
    if (covered !== expected) begin
      fail($sformatf("dispatch %0d: resumed at element %0d with VL %0d, elements %h, expected %h",
                     disp_index, first, vl, covered, expected));
    end

    if (first >= int'(vl) && start < (int'(vl) + NVP_LANES - 1) / NVP_LANES) resumes_past_vl++;
    if (first < int'(vl)) resumes_in_vl++;
  endfunction

  function automatic void check_dispatch(expect_t e);
    if (disp_o.uop !== e.disp.uop) begin
      fail(
        $sformatf(
        "dispatch %0d (command %0d): uop %h, expected %h", disp_index, e.cmd, disp_o.uop, e.disp.uop
        ));
    end
    if (disp_o.mode !== e.disp.mode) begin
      fail($sformatf("dispatch %0d: mode %h, expected %h", disp_index, disp_o.mode, e.disp.mode));
    end
    if ({disp_o.addr, disp_o.base, disp_o.length} !==
        {e.disp.addr, e.disp.base, e.disp.length}) begin
      fail($sformatf(
           "dispatch %0d: address register %h %h %h, expected %h %h %h",
           disp_index,
           disp_o.addr,
           disp_o.base,
           disp_o.length,
           e.disp.addr,
           e.disp.base,
           e.disp.length
           ));
    end
    if (disp_o.resume !== (resume_next ? resume_ctx_i : nvp_resume_t'('0))) begin
      fail($sformatf("dispatch %0d: resume context %h, expected %h", disp_index, disp_o.resume,
                     resume_next ? resume_ctx_i : nvp_resume_t'('0)));
    end
    // A resumed vector instruction is checked by the elements it covers instead
    if (resume_next && e.disp.uop.vector) begin
      check_elements(e.disp.mode.vl);
    end else if ((disp_o.groups !== e.disp.groups) || (disp_o.last_mask !== e.disp.last_mask)) begin
      fail($sformatf(
           "dispatch %0d: groups %0d mask %b, expected %0d %b",
           disp_index,
           disp_o.groups,
           disp_o.last_mask,
           e.disp.groups,
           e.disp.last_mask
           ));
    end
    if (result_alloc_o !== e.disp.uop.result) begin
      fail($sformatf(
           "dispatch %0d: result_alloc_o %b, expected %b",
           disp_index,
           result_alloc_o,
           e.disp.uop.result
           ));
    end
  endfunction

  always @(negedge clk_i) begin
    expect_t e;
    logic commit_now;
    if (rst_ni) begin
      cycle++;

      // Host pushes commands into the FIFO
      if ((pushed < host_limit) && (pushed - commit_ptr < FifoDepth) && chance(
          knobs.host_push
        )) begin
        pushed++;
      end

      // Inputs of this cycle
      fetch_valid_i = (fetch_ptr < pushed);
      fetch_uop_i = fetch_valid_i ? model.cmds[fetch_ptr] : nvp_uop_t'({6{$urandom()}});
      fetch_slot_i = NVP_CMDQ_W'(fetch_ptr);
      disp_ready_i = chance(knobs.ready);
      result_slot_free_i = (slots_used < Slots) && !chance(knobs.slot_block);
      commit_now = (in_flight.size() > 0) && (in_flight[0].cycle < cycle) &&
                   chance(knobs.commit);
      commit_i.valid = commit_now;
      commit_i.tag = tag_count;
      squash_i = (knobs.squash != 0) && ($urandom_range(999) < knobs.squash) &&
                 ((in_flight.size() > 0) || (fetch_ptr < pushed));
      if (forced_squash && (commit_index == forced_squash_at)) begin
        squash_i = 1'b1;
        forced_squash = 1'b0;
      end
      resume_i = resume_request || (squash_i && (knobs.resume != 0) && chance(knobs.resume));
      // The trap record cannot change while a context is pending, so a
      // second resume before the dispatch keeps it
      if (resume_i) begin
        squash_i = 1'b0;
        if (!resume_next) resume_ctx_i = resume_request ? resume_request_ctx : random_context();
        resume_request = 1'b0;
      end
      mode_wr_valid_i = mode_write_pending;
      mode_wr_i = mode_write_value;
      #1;

      // Committed state as of the last edge
      check_committed();

      if (busy_o !== 1'b1 && in_flight.size() > 0) fail("busy_o low with instructions in flight");
      if ((squash_i || resume_i) && disp_valid_o) fail("dispatch offered during a squash");
      if (result_wait_o && disp_valid_o) fail("result_wait_o while dispatch is offered");
      if (result_wait_o) result_waits++;
      if (dut.hold) holds++;

      // Dispatch
      if (disp_valid_o && disp_ready_i) begin
        if (disp_index >= model.expected.size()) begin
          fail("dispatch beyond the end of the program");
        end else begin
          e = model.expected[disp_index];
          check_dispatch(e);
          in_flight.push_back('{index: disp_index, cycle: cycle});
          disp_cycle[disp_index] = cycle;
          if (result_alloc_o) begin
            slots_used++;
            slots_pending++;
          end
          disp_index++;
          resume_next = 1'b0;
        end
      end else if (result_alloc_o) begin
        fail("result_alloc_o without a dispatch");
      end

      // Fetch from the command FIFO
      if (fetch_valid_i && fetch_ready_o) begin
        if (squash_i || resume_i) fail("fetch taken during a squash");
        fetch_ptr++;
      end

      // Commit
      if (commit_now) begin
        e = model.expected[in_flight[0].index];
        if (in_flight[0].index != commit_index) fail("commit model out of order");
        if (release_o !== e.from_fifo) begin
          fail($sformatf(
               "commit %0d: release_o %b, expected %b", commit_index, release_o, e.from_fifo));
        end
        if (result_push_o !== e.push) begin
          fail($sformatf(
               "commit %0d: result_push_o %b, expected %b", commit_index, result_push_o, e.push));
        end else if (e.push && (result_data_o !== e.push_data)) begin
          fail($sformatf(
               "commit %0d: result %h, expected %h", commit_index, result_data_o, e.push_data));
        end
        if (e.disp.uop.result) begin
          slots_pending--;
          if (e.push) begin
            host_results.push_back(result_data_o);
          end else begin
            slots_used--;
          end
        end
        if (release_o) commit_ptr++;
        if (commit_ptr > fetch_ptr) fail("release of a command that was never fetched");
        committed = e.after;
        void'(in_flight.pop_front());
        commit_index++;
        tag_count++;
      end else if (release_o || result_push_o) begin
        fail("release_o or result_push_o without a commit");
      end

      if (mode_write_pending) begin
        committed.mode = mode_write_value;
        mode_write_pending = 1'b0;
      end

      // Squash or resume, both restart from the committed state
      if (squash_i) begin
        if (filling_o) squash_fill++;
        if (filling_o && loop_o[1].active) squash_inner_fill++;
        if (loop_o[0].active && !filling_o) squash_replay++;
        if (commit_now) squash_with_commit++;
        resume_next = 1'b0;
      end
      if (resume_i) resume_next = 1'b1;
      if (squash_i || resume_i) begin
        in_flight.delete();
        disp_index = commit_index;
        fetch_ptr = commit_ptr;
        slots_used -= slots_pending;
        slots_pending = 0;
      end

      // Host reads results
      if ((host_results.size() > 0) && chance(knobs.host_read)) begin
        if (expected_results.size() == 0) begin
          fail("result with none expected");
        end else if (host_results[0] !== expected_results[0]) begin
          fail($sformatf("result %h, expected %h", host_results[0], expected_results[0]));
        end
        void'(host_results.pop_front());
        if (expected_results.size() > 0) void'(expected_results.pop_front());
        slots_used--;
      end
    end
  end

  // Runs the program in prog and waits until every instruction has committed
  function automatic void load(knobs_t test_knobs);
    int unsigned first;
    first = model.expected.size();
    foreach (prog[i]) model.add(prog[i]);
    prog.delete();
    model.run();
    for (int unsigned i = first; i < model.expected.size(); i++) begin
      if (model.expected[i].push) expected_results.push_back(model.expected[i].push_data);
    end
    knobs = test_knobs;
    host_limit = model.cmds.size();
  endfunction

  task automatic run(string name, knobs_t test_knobs);
    int unsigned first;
    longint unsigned limit;
    longint unsigned start;
    first = model.expected.size();
    load(test_knobs);
    start = cycle;
    limit = cycle + 40 * longint'(model.expected.size() - first) + 2000;
    while ((commit_index < model.expected.size()) || (commit_ptr < model.cmds.size()) ||
           (host_results.size() > 0)) begin
      @(posedge clk_i);
      if (cycle > limit) begin
        $fatal(1, "%s: watchdog, %0d of %0d committed", name, commit_index, model.expected.size());
      end
    end
    repeat (2) @(posedge clk_i);
    #2;
    if (busy_o !== 1'b0) fail($sformatf("%s: busy_o high after the last commit", name));
    if (disp_index != model.expected.size()) fail($sformatf("%s: extra dispatches", name));
    $display("%s: %0d instructions in %0d cycles", name, model.expected.size() - first,
             cycle - start);
  endtask

  // Writes MODE from APB while idle
  task automatic write_mode(nvp_mode_t value);
    mode_write_value = value;
    mode_write_pending = 1'b1;
    while (mode_write_pending) @(posedge clk_i);
    model.state.mode = value;
  endtask

  // MODE.VL written while trapped, then a resume at element elem of a store
  // with post-modify and a RET behind it
  task automatic resume_store(int unsigned vl, int unsigned elem);
    nvp_mode_t mode;
    mode = model.state.mode;
    mode.vl = NVP_VL_W'(vl);
    write_mode(mode);
    resume_request_ctx = '{resumed: 1'b1, elem: NVP_ELEM_W'(elem), suppress_fp: 1'b0,
                           suppress_watch: 1'b1};
    resume_request = 1'b1;
    while (resume_request) @(posedge clk_i);
    op_mem(1'b1, 2, 1'b1, 32'h100, 1'b0);
    op_ret(32'(elem));
    run($sformatf("resume at element %0d with VL %0d", elem, vl), Fast);
  endtask

  // No cycle lost between dispatches first to last
  function automatic void check_no_bubble(string name, int unsigned first, int unsigned last);
    for (int unsigned i = first + 1; i <= last; i++) begin
      if (!disp_cycle.exists(
          i
        ) || !disp_cycle.exists(
          i - 1
        ) || (disp_cycle[i] != disp_cycle[i-1] + 1)) begin
        fail($sformatf("%s: bubble before dispatch %0d", name, i));
        return;
      end
    end
  endfunction

  localparam knobs_t Fast = '{
    ready: 100,
    commit: 100,
    host_push: 100,
    host_read: 100,
    slot_block: 0,
    squash: 0,
    resume: 0
  };
  localparam knobs_t Busy = '{
    ready: 70,
    commit: 40,
    host_push: 60,
    host_read: 50,
    slot_block: 10,
    squash: 0,
    resume: 0
  };
  localparam knobs_t Squash = '{
    ready: 75,
    commit: 35,
    host_push: 70,
    host_read: 60,
    slot_block: 5,
    squash: 15,
    resume: 0
  };
  localparam knobs_t Resume = '{
    ready: 75,
    commit: 35,
    host_push: 70,
    host_read: 60,
    slot_block: 5,
    squash: 15,
    resume: 50
  };

  // Bench state after a reset, as the command FIFO and result FIFO are emptied too
  function automatic void clear_bench();
    model = new();
    committed = StateReset;
    host_limit = 0;
    pushed = 0;
    fetch_ptr = 0;
    commit_ptr = 0;
    disp_index = 0;
    commit_index = 0;
    in_flight.delete();
    disp_cycle.delete();
    host_results.delete();
    expected_results.delete();
    tag_count = '0;
    slots_used = 0;
    slots_pending = 0;
    mode_write_pending = 1'b0;
    mode_write_value = NVP_MODE_RESET;
    forced_squash = 1'b0;
    forced_squash_at = 0;
    resume_request = 1'b0;
    resume_next = 1'b0;
    knobs = Fast;
    foreach (shadow[i]) shadow[i] = '{addr: 0, base: 0, length: 0};
    fetch_valid_i = 1'b0;
    disp_ready_i = 1'b0;
    commit_i = '0;
    squash_i = 1'b0;
    resume_i = 1'b0;
    mode_wr_valid_i = 1'b0;
  endfunction

  initial begin
    int unsigned first;
    void'($urandom(Seed));
    gen_state = {Seed, ~Seed};
    cycle = 0;
    errors = 0;
    next_id = 0;
    clear_bench();
    reset_dut();

    // Address registers, circular wrap at both ends, modes and results
    op_setvl(20);
    op_setab(1, 32'h100, 32'h40);
    op_seta(1, 32'h130, 1'b0, 0, 1'b0);
    op_mem(1'b0, 1, 1'b1, 32'h20, 1'b1);
    op_mem(1'b1, 1, 1'b1, -32'h20, 1'b1);
    op_mem(1'b0, 1, 1'b1, -32'h40, 1'b1);
    op_geta(1, 1'b1, 32'h3c, 1'b1);
    op_adda(1, 32'h4, 1'b1);
    op_geta(1, 1'b0, 0, 1'b0);
    op_adda(1, -32'h3c, 1'b0);
    op_seta(2, 32'hffff_fffc, 1'b1, 32'h8, 1'b0);
    op_setab(3, 32'hffff_ff00, 32'h100);
    op_seta(3, 32'hffff_fff0, 1'b1, 32'h20, 1'b1);
    op_geta(3, 1'b1, -32'h100, 1'b1);
    op_ret(32'hcafe_f00d);
    op_mac();
    op_setmode(32'h0000_7f80);
    op_mac();
    op_setvl(64);
    op_mac();
    op_vmvs();
    op_rejected();
    op_mac();
    run("address registers", Fast);

    // APB mode write while idle
    write_mode('{trap_inv: 1'b0, trap_ovf: 1'b1, ftz: 1'b1, frm: NVP_FRM_RDN, sat: 1'b0,
               rnd: NVP_RND_ZERO, vl: 7'd13});
    op_mac();
    op_setvl(64);
    run("mode write", Fast);

    // FIR: a load and a MAC replayed 256 times with no bubble from the LOOP on
    op_setab(0, 32'h2000, 32'h400);
    op_seta(0, 32'h2000, 1'b0, 0, 1'b0);
    first = model.expected.size() + 2;
    op_loop(256, 2);
    op_mem(1'b0, 0, 1'b1, 32'h20, 1'b1);
    op_mac();
    op_geta(0, 1'b0, 0, 1'b0);
    run("fir", Fast);
    check_no_bubble("fir", first - 2, first + 513);

    // Ends of two and three levels on one entry
    op_loop(2, 4);
    op_mac();
    op_loop(3, 2);
    op_mem(1'b0, 2, 1'b1, 32'h4, 1'b0);
    op_mac();
    op_loop(2, 5);
    op_adda(4, 32'h10, 1'b0);
    op_loop(3, 3);
    op_mac();
    op_loop(4, 1);
    op_geta(4, 1'b1, 32'h4, 1'b0);
    op_loop(3, 3);
    op_loop(2, 2);
    op_loop(2, 1);
    put(ctrl(NVP_CTRL_NOP));
    op_loop(2, 3);
    op_loop(3, 2);
    op_loop(2, 1);
    op_ret(32'h1234);
    run("coinciding ends", Busy);

    // Counts 0 and 1, a skipped body with a loop inside, a skip ending with its outer body
    op_loop(0, 4);
    op_ret(32'hdead);
    op_loop(3, 2);
    op_mac();
    op_setvl(3);
    op_loop(1, 2);
    op_adda(5, 32'h40, 1'b0);
    op_mac();
    op_loop(3, 5);
    op_mac();
    op_loop(0, 2);
    op_geta(5, 1'b1, 32'h4, 1'b0);
    op_setvl(9);
    op_mem(1'b0, 5, 1'b1, 32'h8, 1'b0);
    op_loop(2, 3);
    op_mac();
    op_loop(0, 1);
    op_setvl(1);
    op_mac();
    run("counts 0 and 1", Busy);

    // A body of exactly 64 entries with loops inside
    op_loop(3, 64);
    random_body(1, 30);
    op_loop(4, 20);
    random_body(2, 20);
    random_body(1, 13);
    run("64-entry body", Busy);

    // Back-to-back outermost loops and the same kernel twice
    for (int k = 0; k < 2; k++) begin
      op_setab(6, 32'h400, 32'h80);
      op_seta(6, 32'h470, 1'b0, 0, 1'b0);
      op_loop(5, 4);
      op_mem(1'b0, 6, 1'b1, 32'h20, 1'b1);
      op_mac();
      op_loop(2, 1);
      op_geta(6, 1'b1, -32'h10, 1'b1);
    end
    op_loop(3, 2);
    op_mac();
    op_mac();
    op_loop(4, 1);
    op_ret(32'h55);
    run("back-to-back loops", Busy);

    // The same with squashes, so that a buffer overwritten too early would show
    for (int k = 0; k < 8; k++) begin
      op_setab(6, 32'h400, 32'h80);
      op_seta(6, 32'h470, 1'b0, 0, 1'b0);
      op_loop(3, 4);
      op_mem(1'b0, 6, 1'b1, 32'h20, 1'b1);
      op_mac();
      op_loop(2, 1);
      op_geta(6, 1'b1, -32'h10, 1'b1);
    end
    run("back-to-back loops with squash", Squash);

    // The last replayed entry still waiting to dispatch when the next LOOP arrives
    for (int k = 0; k < 150; k++) begin
      op_loop(2, 1);
      op_mac();
      op_loop(2, 2);
      op_mac();
      op_adda(3, 32'h4, 1'b0);
    end
    run("loop after a one-entry loop",
        '{ready: 40, commit: 30, host_push: 100, host_read: 100, slot_block: 0, squash: 40,
          resume: 0});

    // Random programs with backpressure
    for (int t = 0; t < 6; t++) begin
      random_program(60);
      run($sformatf("random %0d", t), Busy);
    end

    // Squash during fill and replay
    for (int t = 0; t < 12; t++) begin
      random_program(50);
      run($sformatf("squash %0d", t), Squash);
    end
    for (int k = 0; k < 6; k++) begin
      op_loop(3, 8);
      op_mac();
      op_loop(4, 3);
      op_mem(1'b0, 1, 1'b1, 32'h8, 1'b1);
      op_geta(1, 1'b0, 0, 1'b0);
      op_mac();
      op_adda(1, 32'h4, 1'b1);
      op_mac();
      op_mac();
    end
    run("squash in nested loops", Squash);

    // Resume after MODE.VL was lowered: at or past VL in VL's last group, on
    // a group boundary, in a later group, and just below VL
    resume_store(41, 42);
    resume_store(17, 21);
    resume_store(3, 5);
    resume_store(16, 16);
    resume_store(17, 42);
    resume_store(41, 40);
    resume_store(64, 42);

    // Squash and resume at random
    for (int t = 0; t < 6; t++) begin
      random_program(50);
      run($sformatf("resume %0d", t), Resume);
    end

    // Slow result reader
    knobs = Busy;
    for (int k = 0; k < 3; k++) begin
      op_loop(12, 2);
      op_ret(32'(k));
      op_geta(1, 1'b1, 32'h4, 1'b1);
    end
    run("result slots",
        '{ready: 90, commit: 60, host_push: 80, host_read: 5, slot_block: 0, squash: 0,
          resume: 0});

    // Longest count with a short inner body
    op_setab(7, 32'h800, 32'h40);
    op_seta(7, 32'h800, 1'b0, 0, 1'b0);
    first = model.expected.size() + 2;
    op_loop(65535, 3);
    op_adda(7, 32'h4, 1'b1);
    op_loop(1, 1);
    op_mac();
    op_geta(7, 1'b0, 0, 1'b0);
    run("count 65535", Fast);
    check_no_bubble("count 65535", first - 2, first + 65535 * 3 + 1);

    // Reset in mid-traffic, then a command in the first cycle after it
    random_program(40);
    load(Squash);
    repeat (400) @(posedge clk_i);
    #2 rst_ni = 1'b0;
    clear_bench();
    #1;
    if (disp_valid_o || release_o || result_push_o || result_alloc_o || busy_o) begin
      fail("outputs active during reset");
    end
    check_committed();
    repeat (2) @(posedge clk_i);
    #1 rst_ni = 1'b1;
    op_setab(2, 32'h40, 32'h20);
    op_loop(3, 2);
    op_mem(1'b0, 2, 1'b1, 32'h10, 1'b1);
    op_geta(2, 1'b0, 0, 1'b0);
    run("after reset", Fast);

    // An inner loop ending on the last outermost entry and branching back from
    // the fill pass, with one squash after each commit in turn. FILLING must
    // clear at the first commit of the VLD and FILL stay at 4 from then on.
    for (int unsigned k = 0; k < 18; k++) begin
      first = model.expected.size();
      op_setvl(8);
      op_loop(2, 4);
      op_seta(1, 32'h300, 1'b0, 0, 1'b0);
      op_loop(3, 2);
      op_mac();
      op_mem(1'b0, 1, 1'b0, 0, 1'b0);
      forced_squash = (k != 0);
      forced_squash_at = first + k;
      run($sformatf("inner loop ending the fill pass, squash at %0d", k), Fast);
      if (forced_squash) fail("forced squash not taken");
    end

    // Coverage that the squash tests must reach
    if (squash_fill == 0) fail("no squash during a fill pass");
    if (squash_inner_fill == 0) fail("no squash during an inner loop of a fill pass");
    if (squash_replay == 0) fail("no squash during a replay");
    if (squash_with_commit == 0) fail("no squash together with a commit");
    if (result_waits == 0) fail("dispatch never waited for a result slot");
    if (holds == 0) fail("no outermost LOOP was held");
    if (resumes_past_vl == 0) fail("no resume at or past VL inside VL's last group");
    if (resumes_in_vl == 0) fail("no resume below VL");
    $display("squashes: %0d in fill, %0d in inner loop of fill, %0d in replay, %0d with commit",
             squash_fill, squash_inner_fill, squash_replay, squash_with_commit);
    $display("result waits %0d, LOOP holds %0d", result_waits, holds);
    $display("resumed vector dispatches: %0d below VL, %0d past VL in its last group",
             resumes_in_vl, resumes_past_vl);

    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #50_000_000;
    $fatal(1, "watchdog: simulation ran too long");
  end

endmodule
