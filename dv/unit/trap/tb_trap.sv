// Unit testbench of nvp_trap with the APB registers of nvp_cmdq
//
// We play the issue stage and the units around the trap controller: a window
// of instructions whose groups issue in order and clear a few cycles later,
// with planned protection, watchpoint and binary32 faults. A model written
// from the specification picks the trap point at every squash, and checks
// the record, the taken flags, the saved operand, the status bits and the
// entry bound. Directed cases cover cause priority, the interrupt rule,
// halt, abort, reset in the middle of an entry and of a resume, and requests
// at a VMVS whose clear waits behind a reduction.
module tb_trap;
  import nvp_pkg::*;

  localparam int unsigned Slots = NVP_WINDOW;
  localparam int unsigned EntryLimit = 32;
  localparam int unsigned RandomCycles = 60000;

  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqEn = 12'h014;
  localparam logic [11:0] RegIrqStatus = 12'h018;
  localparam logic [11:0] RegTrapCause = 12'h030;
  localparam logic [11:0] RegTrapPos = 12'h034;
  localparam logic [11:0] RegTrapScalar = 12'h038;

  // An instruction as the host sent it
  typedef struct {
    int unsigned groups;
    bit may_trap;
    bit fma;
    bit rd_elem;
    logic [31:0] operand;
    // planned faults: element and cause, -1 for none
    int prot_elem;
    nvp_fault_e prot_detail;
    int watch_elem;
    int fp_elem;
    // VMVS, with the cycles from its first group to the read of its element
    bit whole;
    int unsigned read_delay;
  } program_t;

  // An instruction in the window
  typedef struct {
    program_t prog;
    nvp_tag_t tag;
    int unsigned next;
    int unsigned start;
    logic [NVP_GROUPS-1:0] cleared;
    bit faulted;
    int fault_elem;
    nvp_cause_e fault_cause;
    nvp_fault_e fault_detail;
    int unsigned reported;
    bit resumed;
    int resume_elem;
    bit suppress_watch;
    bit suppress_fp;
    bit elem_seen;
    logic [31:0] elem_value;
    bit read_planned;
    int unsigned read_due;
    int unsigned clears_sent;
  } inst_t;

  typedef struct {
    int unsigned due;
    nvp_tag_t tag;
    int unsigned group;
  } pending_t;

  logic clk;
  logic rst_n;

  // DUT ports
  nvp_dispatched_t dispatched;
  nvp_resume_t disp_resume;
  nvp_clear_t [NVP_CPORTS-1:0] clear;
  nvp_horizon_t horizon;
  nvp_commit_t commit;
  nvp_squash_t squash;
  logic [Slots-1:0][NVP_GROUP_W:0] issue_next;
  logic [NVP_FUS-1:0] req_started;
  nvp_tag_t [NVP_FUS-1:0] req_tag;
  logic [1:0] elem_read;
  nvp_tag_t [1:0] elem_tag;
  logic [1:0][31:0] elem_value;
  logic [NVP_CMDQ_W-1:0] fifo_slot;
  logic from_buffer;
  logic [NVP_LOOPBUF_W-1:0] buffer_pos;
  logic freeze;
  logic hold;
  logic resume;
  nvp_resume_t resume_ctx;
  logic resume_scalar_valid;
  logic [31:0] resume_scalar;
  logic abort;
  logic dispatch_drain;
  logic restart;
  logic cmd_hold;
  logic irq_req;
  logic halt_req;
  logic resume_req;
  logic abort_req;
  logic quiescent;
  logic trapped;
  logic halted;
  logic trap_event;
  logic halt_event;
  logic [31:0] trap_cause;
  logic [31:0] trap_pos;
  logic [31:0] trap_scalar;
  logic trap_busy;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic window_busy;

  nvp_trap u_trap (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .dispatched_i         (dispatched),
      .disp_resume_i        (disp_resume),
      .clear_i              (clear),
      .horizon_o            (horizon),
      .commit_o             (commit),
      .squash_o             (squash),
      .issue_next_i         (issue_next),
      .req_started_i        (req_started),
      .req_tag_i            (req_tag),
      .elem_read_i          (elem_read),
      .elem_tag_i           (elem_tag),
      .elem_value_i         (elem_value),
      .fifo_slot_i          (fifo_slot),
      .from_buffer_i        (from_buffer),
      .buffer_pos_i         (buffer_pos),
      .freeze_o             (freeze),
      .hold_o               (hold),
      .resume_o             (resume),
      .resume_ctx_o         (resume_ctx),
      .resume_scalar_valid_o(resume_scalar_valid),
      .resume_scalar_o      (resume_scalar),
      .abort_o              (abort),
      .drain_o              (dispatch_drain),
      .restart_o            (restart),
      .cmd_hold_o           (cmd_hold),
      .irq_req_i            (irq_req),
      .halt_req_i           (halt_req),
      .resume_req_i         (resume_req),
      .abort_req_i          (abort_req),
      .quiescent_i          (quiescent),
      .trapped_o            (trapped),
      .halted_o             (halted),
      .trap_event_o         (trap_event),
      .halt_event_o         (halt_event),
      .trap_cause_o         (trap_cause),
      .trap_pos_o           (trap_pos),
      .trap_scalar_o        (trap_scalar),
      .busy_o               (trap_busy)
  );

  nvp_cmdq_regs u_regs (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hF),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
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
      .busy_i         (trap_busy || window_busy),
      .quiescent_i    (quiescent),
      .result_wait_i  (1'b0),
      .trapped_i      (trapped),
      .halted_i       (halted),
      .trap_event_i   (trap_event),
      .halt_event_i   (halt_event),
      .trap_cause_i   (trap_cause),
      .trap_pos_i     (trap_pos),
      .trap_scalar_i  (trap_scalar),
      .halt_req_o     (halt_req),
      .resume_req_o   (resume_req),
      .abort_req_o    (abort_req),
      .prot_o         (),
      .watch_o        ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Environment state
  int unsigned errors;
  int unsigned cycle;
  inst_t window[$];
  program_t refetch[$];
  pending_t pending[$];
  nvp_tag_t tail_tag;
  bit ctx_pending;
  nvp_resume_t ctx;
  bit ctx_scalar_valid;
  logic [31:0] ctx_scalar;
  int unsigned next_slot_model;
  int unsigned elem_due;
  nvp_tag_t elem_due_tag;
  logic [31:0] elem_due_value;
  bit elem_due_valid;

  // Model of the controller's visible state
  typedef enum {
    ModelRun,
    ModelEntry,
    ModelStopped,
    ModelAbort
  } model_state_e;

  model_state_e model_state;
  int unsigned detect_cycle;
  nvp_cause_e request_cause;
  bit abort_seen;
  bit resume_written;
  // dispatch waits for quiescent after an abort
  bit model_drain;
  bit quiet_due_valid;
  int unsigned quiet_due;
  int unsigned restarts;
  int unsigned drain_entries;
  bit run_at_check;
  bit quiet_at_edge;
  bit restart_at_edge;
  // record
  nvp_cause_e rec_cause;
  int rec_elem;
  bit rec_watch;
  bit rec_fp;
  bit rec_scalar_valid;
  logic [31:0] rec_scalar;
  // resumed instruction
  bit res_live;
  bit res_disp;
  nvp_tag_t res_tag;
  int res_elem;
  bit apb_busy;
  logic [31:0] read_value;
  int unsigned last_due[NVP_CPORTS];

  // Knobs
  int unsigned dispatch_pct;
  int unsigned irq_pct;
  int unsigned halt_pct;
  int unsigned abort_pct;
  int unsigned fault_pct;
  int unsigned vmvs_pct;
  bit keep_irq;

  // Coverage
  int unsigned taken[7];
  int unsigned kept_flags;
  int unsigned retrap_same;
  int unsigned fault_wins;
  int unsigned resumed_count;
  int unsigned squashes;
  int unsigned vmvs_points;
  int unsigned vmvs_waiting[7];

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // APB, one access at a time, forked beside the environment's steps
  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    @(negedge clk);
    apb_write_now(addr, data);
  endtask

  task automatic apb_write_now(logic [11:0] addr, logic [31:0] data);
    apb_busy = 1'b1;
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (!pready || pslverr) fail($sformatf("APB write to %h refused", addr));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    apb_busy = 1'b0;
  endtask

  task automatic apb_read(logic [11:0] addr);
    @(negedge clk);
    apb_read_now(addr);
  endtask

  task automatic apb_read_now(logic [11:0] addr);
    apb_busy = 1'b1;
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = addr;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (!pready) fail("APB read not ready");
    read_value = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    apb_busy = 1'b0;
  endtask

  // Accesses that let the environment run meanwhile
  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    while (apb_busy) step();
    fork
      apb_write(addr, data);
    join_none
    repeat (3) step();
  endtask

  task automatic ctrl_write(logic [31:0] data);
    reg_write(RegCtrl, data);
  endtask

  // Resume a stopped unit and run until it stops again or the cycles run out
  task automatic resume_and_run(int unsigned cycles);
    quiescent = 1'b1;
    resume_written = 1'b1;
    ctrl_write(32'h2);
    while (model_state == ModelStopped) step();
    for (int unsigned k = 0; k < cycles && model_state != ModelStopped; k++) step();
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    while (apb_busy) step();
    fork
      apb_read(addr);
    join_none
    repeat (3) step();
    data = read_value;
  endtask

  // Random program
  function automatic program_t random_program();
    program_t p;
    int unsigned kind;
    p.prot_elem = -1;
    p.watch_elem = -1;
    p.fp_elem = -1;
    p.prot_detail = NVP_FAULT_NONE;
    p.fma = 1'b0;
    p.rd_elem = 1'b0;
    p.whole = 1'b0;
    p.read_delay = 0;
    p.operand = $urandom();
    kind = $urandom_range(9);
    p.groups = $urandom_range(1, 8);
    if (kind < 2) begin
      p.groups = 0;
      p.may_trap = 1'b0;
    end else if (kind < 5) begin
      p.may_trap = 1'b0;
      if (chance(vmvs_pct)) begin
        p.may_trap = 1'b1;
        p.whole = 1'b1;
        p.read_delay = $urandom_range(1, 30);
      end
    end else if (kind < 8) begin
      p.may_trap = 1'b1;
      if (chance(fault_pct)) p.prot_elem = $urandom_range(8 * p.groups - 1);
      if (chance(fault_pct)) p.watch_elem = $urandom_range(8 * p.groups - 1);
      if (chance(fault_pct / 2) && p.prot_elem >= 0) p.watch_elem = p.prot_elem;
      p.prot_detail = nvp_fault_e'($urandom_range(1, 4));
    end else begin
      p.may_trap = 1'b1;
      p.fma = 1'b1;
      p.rd_elem = chance(50);
      if (chance(fault_pct)) p.fp_elem = $urandom_range(8 * p.groups - 1);
    end
    return p;
  endfunction

  function automatic int slot_of(nvp_tag_t tag);
    return int'(tag[NVP_SLOT_W-1:0]);
  endfunction

  function automatic int find(nvp_tag_t tag);
    foreach (window[i]) if (window[i].tag == tag) return i;
    return -1;
  endfunction

  // Planned fault of an instruction in group g, as a unit would report it:
  // the lowest element, and protection before binary32 before watchpoint
  function automatic bit group_fault(inst_t inst, int unsigned g, output int elem,
                                     output nvp_cause_e cause, output nvp_fault_e detail);
    int lo;
    int hi;
    lo = (g == inst.start && inst.resumed) ? inst.resume_elem : 8 * g;
    hi = 8 * g + 7;
    elem = 64;
    cause = NVP_CAUSE_NONE;
    detail = NVP_FAULT_NONE;
    if (inst.prog.prot_elem >= lo && inst.prog.prot_elem <= hi) begin
      elem = inst.prog.prot_elem;
      cause = NVP_CAUSE_PROT;
      detail = inst.prog.prot_detail;
    end
    if (inst.prog.fp_elem >= lo && inst.prog.fp_elem <= hi && inst.prog.fp_elem < elem &&
        !(inst.suppress_fp && inst.prog.fp_elem == inst.resume_elem && inst.resumed)) begin
      elem = inst.prog.fp_elem;
      cause = NVP_CAUSE_FP;
      detail = NVP_FAULT_NONE;
    end
    if (inst.prog.watch_elem >= lo && inst.prog.watch_elem <= hi && inst.prog.watch_elem < elem &&
        !(inst.suppress_watch && inst.prog.watch_elem == inst.resume_elem && inst.resumed)) begin
      elem = inst.prog.watch_elem;
      cause = NVP_CAUSE_WATCH;
      detail = NVP_FAULT_NONE;
    end
    return elem < 64;
  endfunction

  // Expected trap point from the window, by the specification's rule
  task automatic expect_point(output nvp_tag_t tag, output int elem, output nvp_cause_e cause,
                              output nvp_fault_e detail, output bit in_window);
    tag = tail_tag;
    elem = (res_live && !res_disp) ? res_elem : 0;
    cause = request_cause;
    detail = NVP_FAULT_NONE;
    in_window = 1'b0;
    foreach (window[i]) begin
      if (window[i].prog.may_trap && !(&window[i].cleared)) begin
        tag = window[i].tag;
        in_window = 1'b1;
        if (window[i].prog.whole) begin
          elem = window[i].resumed ? window[i].resume_elem : 0;
        end else if (window[i].faulted) begin
          elem = window[i].fault_elem;
          cause = window[i].fault_cause;
          detail = window[i].fault_detail;
        end else begin
          elem = 8 * window[i].next;
          if (window[i].resumed && window[i].resume_elem > elem) elem = window[i].resume_elem;
        end
        return;
      end
    end
  endtask

  // The squash: compare with the model and cut the window
  task automatic check_squash();
    nvp_tag_t tag;
    int elem;
    nvp_cause_e cause;
    nvp_fault_e detail;
    bit in_window;
    int index;
    bit same;
    bit same_elem;
    nvp_cause_e final_cause;
    logic [NVP_LANES-1:0] keep;

    expect_point(tag, elem, cause, detail, in_window);
    if (squash.tag !== tag) fail($sformatf("squash tag %0d, expected %0d", squash.tag, tag));
    // a point past the tail keeps every group of its tag
    if (int'(squash.group) != (in_window ? elem / 8 : NVP_GROUPS - 1)) begin
      fail($sformatf("squash group %0d, expected element %0d", squash.group, elem));
    end
    keep = in_window ? ~(8'hFF << (elem % 8)) : 8'hFF;
    if (squash.keep !== keep) fail($sformatf("keep %b, expected %b", squash.keep, keep));
    if (cycle - detect_cycle > EntryLimit - 1) fail($sformatf("entry took %0d cycles", cycle -
                                                              detect_cycle + 1));
    final_cause = abort_seen ? NVP_CAUSE_ABORT : cause;
    if (cause != request_cause && request_cause != NVP_CAUSE_NONE) fault_wins++;
    squashes++;
    index = find(tag);
    if (in_window && window[index].prog.whole) begin
      vmvs_points++;
      for (int g = int'(window[index].start); g < int'(window[index].next); g++) begin
        if (!window[index].cleared[g]) begin
          vmvs_waiting[final_cause]++;
          break;
        end
      end
    end

    // record by the specification
    same = res_live && (in_window ? (res_disp && res_tag == tag) : !res_disp);
    same_elem = same && elem == rec_elem;
    rec_watch = (same_elem && rec_watch) || final_cause == NVP_CAUSE_WATCH;
    rec_fp = (same_elem && rec_fp) || final_cause == NVP_CAUSE_FP;
    if (same_elem && (rec_watch || rec_fp)) kept_flags++;
    if (same) retrap_same++;
    if (same && rec_scalar_valid) begin
      rec_scalar_valid = 1'b1;
    end else if (in_window && window[index].elem_seen) begin
      rec_scalar_valid = 1'b1;
      rec_scalar = window[index].elem_value;
    end else begin
      rec_scalar_valid = 1'b0;
      rec_scalar = '0;
    end
    rec_cause = final_cause;
    rec_elem = elem;
    taken[final_cause]++;
    res_live = 1'b0;

    // T and everything younger is fetched again after the resume
    if (in_window) begin
      for (int i = window.size() - 1; i >= index; i--) refetch.push_front(window[i].prog);
      while (window.size() > index) void'(window.pop_back());
    end
    tail_tag = tag;

    // record fields of the DUT show in the next cycle
    fork
      begin
        @(posedge clk);
        #1;
        if (trap_cause[2:0] !== 3'(rec_cause)) begin
          fail($sformatf("cause %0d, expected %0d", trap_cause[2:0], rec_cause));
        end
        if (trap_cause[6:4] !== ((rec_cause == NVP_CAUSE_PROT) ? 3'(detail) : 3'd0)) begin
          fail($sformatf("detail %0d", trap_cause[6:4]));
        end
        if (int'(trap_cause[13:8]) != rec_elem) begin
          fail($sformatf("element %0d, expected %0d", trap_cause[13:8], rec_elem));
        end
        if (trap_cause[16] !== rec_watch || trap_cause[17] !== rec_fp) begin
          fail($sformatf("taken flags %b%b, expected %b%b", trap_cause[17], trap_cause[16],
                         rec_fp, rec_watch));
        end
        if (trap_cause[20] !== rec_scalar_valid ||
            (rec_scalar_valid && trap_scalar !== rec_scalar) ||
            (!rec_scalar_valid && trap_scalar !== '0)) begin
          fail("saved element operand");
        end
        if (trap_pos[11:8] !== fifo_slot || trap_pos[16] !== from_buffer ||
            trap_pos[5:0] !== buffer_pos) begin
          fail("trap position");
        end
        if (rec_cause == NVP_CAUSE_ABORT) begin
          if (trapped || halted) fail("stopped after an abort");
        end else if (rec_cause == NVP_CAUSE_HALT) begin
          if (!halted || trapped) fail("not halted");
        end else if (!trapped || halted) begin
          fail("not trapped");
        end
      end
    join_none
  endtask

  // One cycle of the environment, from negedge to negedge
  task automatic step();
    int unsigned issue_at;
    @(negedge clk);
    cycle++;
    if (restart_at_edge !== (model_drain && quiet_at_edge && run_at_check)) begin
      fail($sformatf("restart_o %b at the last edge", restart_at_edge));
    end
    if (restart_at_edge) begin
      model_drain = 1'b0;
      restarts++;
    end
    dispatched = '0;
    disp_resume = '0;
    clear = '0;
    elem_read = '0;
    req_started = '0;

    if (quiet_due_valid && cycle >= quiet_due) begin
      quiescent = 1'b1;
      quiet_due_valid = 1'b0;
    end

    // outputs that follow from the state alone
    #1;

    // drain after an abort, and the restart at quiescent
    if (dispatch_drain !== model_drain) fail($sformatf("drain_o %b", dispatch_drain));
    run_at_check = model_state == ModelRun;

    // detection
    if (model_state == ModelStopped && abort_req) begin
      model_state = ModelAbort;
    end else if (model_state == ModelRun && freeze) begin
      model_state = ModelEntry;
      detect_cycle = cycle;
      abort_seen = abort_req;
      request_cause = abort_req ? NVP_CAUSE_ABORT : irq_sampled_q ? NVP_CAUSE_INTERRUPT :
          halt_req ? NVP_CAUSE_HALT : NVP_CAUSE_NONE;
    end else if (model_state == ModelEntry && abort_req) begin
      abort_seen = 1'b1;
    end
    if (model_state == ModelRun && !freeze) begin
      if (irq_sampled_q) fail("interrupt request not taken");
      if (halt_req) fail("halt request not taken");
    end

    // clears that are due, in order per instruction
    for (int k = 0; k < pending.size(); k++) begin
      if (pending[k].due <= cycle) begin
        int index;
        int fault_elem;
        nvp_cause_e fault_cause;
        nvp_fault_e fault_detail;
        int port;
        index = find(pending[k].tag);
        if (index < 0) begin
          pending.delete(k);
          break;
        end
        port = window[index].prog.fma ? NVP_CP_FMA : NVP_CP_LSU;
        if (clear[port].valid) break;
        if (window[index].faulted) begin
          pending.delete(k);
          break;
        end
        clear[port].valid = 1'b1;
        clear[port].tag = pending[k].tag;
        clear[port].group = 3'(pending[k].group);
        if (group_fault(window[index], pending[k].group, fault_elem, fault_cause, fault_detail))
        begin
          clear[port].fault = 1'b1;
          clear[port].cause = fault_cause;
          clear[port].detail = fault_detail;
          clear[port].lane = 3'(fault_elem % 8);
          window[index].faulted = 1'b1;
          window[index].fault_elem = fault_elem;
          window[index].fault_cause = fault_cause;
          window[index].fault_detail = fault_detail;
        end else begin
          window[index].cleared[pending[k].group] = 1'b1;
        end
        pending.delete(k);
        break;
      end
    end

    // VMVS clears on the permute port once the element is read, from the top
    // group down, issued or not. A VMVS still uncleared in an entry stays so
    // until the squash, so its clears from the first entry cycle on do not
    // count.
    foreach (window[i]) begin
      if (window[i].prog.whole && window[i].read_planned && window[i].read_due <= cycle &&
          window[i].clears_sent < window[i].prog.groups - window[i].start) begin
        int unsigned group;
        group = window[i].prog.groups - 1 - window[i].clears_sent;
        clear[NVP_CP_PERM].valid = 1'b1;
        clear[NVP_CP_PERM].tag = window[i].tag;
        clear[NVP_CP_PERM].group = 3'(group);
        window[i].clears_sent++;
        if (!(model_state == ModelEntry && cycle > detect_cycle)) window[i].cleared[group] = 1'b1;
        break;
      end
    end

    // element operand reaching its unit
    if (elem_due_valid && elem_due <= cycle) begin
      int index;
      index = find(elem_due_tag);
      if (index >= 0) begin
        elem_read[1] = 1'b1;
        elem_tag[1] = elem_due_tag;
        elem_value[1] = elem_due_value;
        window[index].elem_seen = 1'b1;
        window[index].elem_value = elem_due_value;
      end
      elem_due_valid = 1'b0;
    end

    // issue one group, oldest instruction first
    foreach (window[i]) begin
      if (window[i].next < window[i].prog.groups) begin
        if (hold || squash.valid || (freeze && window[i].prog.may_trap)) break;
        if (!chance(70)) break;
        if (window[i].next == window[i].start && window[i].prog.rd_elem &&
            !(window[i].resumed && ctx_scalar_valid)) begin
          elem_due = cycle + 1;
          elem_due_tag = window[i].tag;
          elem_due_value = window[i].prog.operand;
          elem_due_valid = 1'b1;
        end
        if (window[i].prog.whole && !window[i].read_planned) begin
          window[i].read_planned = 1'b1;
          window[i].read_due = cycle + window[i].prog.read_delay;
        end
        if (window[i].prog.may_trap && !window[i].prog.whole) begin
          int port;
          int unsigned due;
          port = window[i].prog.fma ? NVP_CP_FMA : NVP_CP_LSU;
          due = cycle + $urandom_range(1, 4);
          if (due <= last_due[port]) due = last_due[port] + 1;
          last_due[port] = due;
          pending.push_back('{due: due, tag: window[i].tag, group: window[i].next});
        end
        window[i].next++;
        break;
      end
    end

    // dispatch
    if (!freeze && !dispatch_drain && window.size() < Slots &&
        (refetch.size() != 0 || chance(dispatch_pct))) begin
      inst_t inst;
      inst = '{default: 0, fault_cause: NVP_CAUSE_NONE, fault_detail: NVP_FAULT_NONE};
      inst.prog = (refetch.size() != 0) ? refetch.pop_front() : random_program();
      inst.tag = tail_tag;
      inst.cleared = '1;
      for (int g = 0; g < int'(inst.prog.groups); g++) inst.cleared[g] = !inst.prog.may_trap;
      if (ctx_pending) begin
        inst.resumed = 1'b1;
        inst.resume_elem = ctx.elem;
        inst.suppress_watch = ctx.suppress_watch;
        inst.suppress_fp = ctx.suppress_fp;
        inst.start = ctx.elem / 8;
        for (int g = 0; g < int'(inst.start); g++) inst.cleared[g] = 1'b1;
        disp_resume = ctx;
        ctx_pending = 1'b0;
        if (inst.start >= inst.prog.groups) inst.cleared = '1;
        res_disp = 1'b1;
        res_tag = tail_tag;
      end
      inst.next = inst.start;
      dispatched.valid = 1'b1;
      dispatched.tag = tail_tag;
      dispatched.groups = 4'(inst.prog.groups);
      dispatched.may_trap = inst.prog.may_trap;
      dispatched.whole = inst.prog.whole;
      window.push_back(inst);
      tail_tag++;
    end

    // window view for the controller
    for (int j = 0; j < Slots; j++) issue_next[j] = '0;
    foreach (window[i]) issue_next[slot_of(window[i].tag)] = 4'(window[i].next);
    fifo_slot = 4'(next_slot_model);
    #1;

    // what happens at the coming edge
    if (squash.valid) begin
      if (model_state != ModelEntry) fail("squash outside an entry");
      check_squash();
      if (model_drain) drain_entries++;
      model_state = abort_seen ? ModelAbort : ModelStopped;
      resume_written = 1'b0;
      quiescent = 1'b0;
    end
    if (commit.valid) begin
      if (window.size() == 0 || window[0].tag !== commit.tag) begin
        fail($sformatf("commit of tag %0d out of order", commit.tag));
      end else begin
        if (!(&window[0].cleared)) fail("commit of an uncleared instruction");
        if (res_disp && res_live && commit.tag == res_tag) res_live = 1'b0;
        void'(window.pop_front());
        next_slot_model++;
      end
    end
    if (resume) begin
      if (model_state != ModelStopped) fail("resume while not stopped");
      if (!quiescent) fail("resume before quiescent");
      if (!resume_written) fail("resume without a request");
      if (resume_ctx.elem != 6'(rec_elem) || resume_ctx.suppress_watch != rec_watch ||
          resume_ctx.suppress_fp != rec_fp || resume_scalar_valid != rec_scalar_valid) begin
        fail("resume context");
      end
      model_state = ModelRun;
      ctx_pending = 1'b1;
      ctx = resume_ctx;
      ctx_scalar_valid = resume_scalar_valid;
      ctx_scalar = resume_scalar;
      res_live = 1'b1;
      res_disp = 1'b0;
      res_elem = rec_elem;
      resumed_count++;
      model_drain = 1'b0;
    end
    if (abort) begin
      if (model_state != ModelAbort) fail("abort pulse out of turn");
      refetch.delete();
      ctx_pending = 1'b0;
      res_live = 1'b0;
      model_state = ModelRun;
      model_drain = 1'b1;
      if (!quiescent) begin
        quiet_due_valid = 1'b1;
        quiet_due = cycle + $urandom_range(1, 12);
      end
    end
    window_busy = window.size() != 0;
  endtask

  // Quiescent and the restart as the controller saw them at the edge
  always @(posedge clk) begin
    quiet_at_edge <= quiescent;
    restart_at_edge <= restart;
  end

  // The controller samples the interrupt at every edge
  bit irq_sampled_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_sampled_q <= 1'b0;
    else irq_sampled_q <= irq_req;
  end

  // Handler of a stopped unit: fix a protection fault, maybe drop the
  // interrupt, raise quiescent, resume or abort
  task automatic handle_stop();
    int unsigned wait_cycles;
    wait_cycles = $urandom_range(0, 12);
    if (rec_cause == NVP_CAUSE_PROT && refetch.size() != 0 && chance(80)) begin
      refetch[0].prot_elem = -1;
    end
    if (!keep_irq || chance(50)) irq_req = 1'b0;
    for (int k = 0; k < int'(wait_cycles); k++) begin
      if (k == 3) quiescent = 1'b1;
      step();
    end
    quiescent = 1'b1;
  endtask

  // Random traffic with requests, faults, resumes and aborts
  task automatic run_random(int unsigned cycles);
    int unsigned apb_gap;
    apb_gap = 0;
    for (int unsigned c = 0; c < cycles; c++) begin
      if (model_state == ModelRun) begin
        if (!irq_req && chance(irq_pct)) irq_req = 1'b1;
        if (!apb_busy && chance(halt_pct)) begin
          fork
            apb_write(RegCtrl, 32'h1);
          join_none
        end else if (!apb_busy && chance(abort_pct)) begin
          fork
            apb_write(RegCtrl, 32'h4);
          join_none
        end
      end
      step();
      if (model_state == ModelStopped && !resume_written) begin
        handle_stop();
        resume_written = 1'b1;
        ctrl_write(chance(5) ? 32'h4 : 32'h2);
      end
    end
  endtask

  // Drain to a quiet, idle unit
  task automatic drain();
    irq_req = 1'b0;
    for (int k = 0; k < 400; k++) begin
      step();
      if (model_state == ModelStopped && !resume_written) begin
        quiescent = 1'b1;
        resume_written = 1'b1;
        ctrl_write(32'h2);
      end
    end
  endtask

  // Model state and the environment's drive back to their reset values
  function automatic void reset_model();
    window.delete();
    refetch.delete();
    pending.delete();
    tail_tag = '0;
    ctx_pending = 1'b0;
    res_live = 1'b0;
    res_disp = 1'b0;
    elem_due_valid = 1'b0;
    model_state = ModelRun;
    model_drain = 1'b0;
    quiet_due_valid = 1'b0;
    run_at_check = 1'b0;
    rec_cause = NVP_CAUSE_NONE;
    rec_elem = 0;
    rec_watch = 1'b0;
    rec_fp = 1'b0;
    rec_scalar_valid = 1'b0;
    rec_scalar = '0;
    next_slot_model = 0;
    window_busy = 1'b0;
    quiescent = 1'b1;
    dispatched = '0;
    clear = '0;
    elem_read = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    apb_busy = 1'b0;
    last_due = '{default: 0};
  endfunction

  task automatic reset_all();
    rst_n = 1'b0;
    reset_model();
    paddr = '0;
    pwdata = '0;
    irq_req = 1'b0;
    req_started = '0;
    from_buffer = 1'b1;
    buffer_pos = 6'd17;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  // Directed: a fault among the issued groups wins over an interrupt, the
  // watchpoint at the same element then traps once, and an interrupt before
  // that element completes keeps the flag
  task automatic run_directed_priority();
    program_t p;
    logic [31:0] data;
    reset_all();
    dispatch_pct = 0;
    p = '{groups: 4, may_trap: 1, fma: 0, rd_elem: 0, operand: 0, prot_elem: 18,
          prot_detail: NVP_FAULT_REGION, watch_elem: 18, fp_elem: -1, whole: 0, read_delay: 0};
    refetch.push_back(p);
    while (window.size() == 0 || window[0].next < 3) step();
    irq_req = 1'b1;
    while (model_state != ModelStopped) step();
    if (rec_cause != NVP_CAUSE_PROT || rec_elem != 18) fail("fault did not win over interrupt");
    reg_read(RegTrapCause, data);
    if (data[2:0] != 3'd1 || data[6:4] != 3'd3 || data[13:8] != 6'd18) begin
      fail($sformatf("TRAP_CAUSE %h after protection at 18", data));
    end

    refetch[0].prot_elem = -1;
    irq_req = 1'b0;
    resume_and_run(200);
    if (rec_cause != NVP_CAUSE_WATCH || !rec_watch || rec_elem != 18) begin
      fail("watchpoint after protection");
    end
    irq_req = 1'b1;
    resume_and_run(200);
    if (rec_cause != NVP_CAUSE_INTERRUPT || !rec_watch || rec_elem != 18) begin
      fail("watch flag lost through an interrupt at its element");
    end
    irq_req = 1'b0;
    resume_and_run(60);
    if (model_state != ModelRun) fail("watchpoint trapped twice");

    // interrupt and halt detected together give cause 4
    while (apb_busy) step();
    fork
      apb_write(RegCtrl, 32'h1);
    join_none
    step();
    irq_req = 1'b1;
    while (model_state != ModelStopped) step();
    if (rec_cause != NVP_CAUSE_INTERRUPT) fail("halt with interrupt did not give cause 4");
    irq_req = 1'b0;
    quiescent = 1'b1;

    // halt while trapped has no effect, HALT with RESUME resumes
    ctrl_write(32'h1);
    repeat (3) step();
    if (!trapped || halted) fail("halt while trapped changed the state");
    reg_read(RegStatus, data);
    if (data[2] !== 1'b1 || data[3] !== 1'b0) fail("STATUS while trapped");
    resume_written = 1'b1;
    ctrl_write(32'h3);
    repeat (3) step();
    if (trapped || halted) fail("HALT with RESUME while trapped did not resume");
    $display("directed priority: %0d errors", errors);
  endtask

  // Directed: the interrupt rule on fully issued loads, irq held high at
  // resume, a resume waiting for quiescent, abort from halted and from running
  task automatic run_directed_rules();
    program_t p;
    logic [31:0] data;
    reset_all();
    dispatch_pct = 0;
    fault_pct = 0;
    p = '{groups: 1, may_trap: 1, fma: 0, rd_elem: 0, operand: 0, prot_elem: -1,
          prot_detail: NVP_FAULT_NONE, watch_elem: -1, fp_elem: -1, whole: 0, read_delay: 0};
    refetch.push_back(p);
    refetch.push_back(p);
    while (window.size() < 2 || window[1].next < 1) step();
    irq_req = 1'b1;
    while (model_state != ModelStopped) step();
    if (rec_elem != 0 || window.size() != 0) fail("interrupt on fully issued loads");

    resume_and_run(60);
    if (model_state != ModelStopped || rec_cause != NVP_CAUSE_INTERRUPT) begin
      fail("interrupt held high at resume did not trap again");
    end
    irq_req = 1'b0;
    resume_and_run(10);

    ctrl_write(32'h1);
    while (model_state != ModelStopped) step();
    step();
    if (!halted) fail($sformatf("halt not taken, cause %0d", rec_cause));
    quiescent = 1'b0;
    resume_written = 1'b1;
    ctrl_write(32'h2);
    repeat (10) step();
    if (!halted) fail("resume did not wait for quiescent");
    ctrl_write(32'h4);
    repeat (2) step();
    if (halted || trapped || model_state != ModelRun) fail("abort from halted");
    quiescent = 1'b1;

    ctrl_write(32'h0F);
    reg_write(RegIrqStatus, 32'hF);
    dispatch_pct = 30;
    repeat (20) step();
    ctrl_write(32'h4);
    repeat (40) step();
    if (model_state != ModelRun || cmd_hold) fail("abort from running did not finish");
    reg_read(RegTrapCause, data);
    if (data[2:0] != 3'd6) fail($sformatf("abort record cause %0d", data[2:0]));
    reg_read(RegIrqStatus, data);
    if (data[1:0] != 2'b00) fail("abort set IRQ_STATUS.TRAP or HALT");
    dispatch_pct = 0;
    drain();
    $display("directed rules: %0d errors", errors);
  endtask

  // Reset in the middle of an entry and of a pending resume, each followed by
  // an APB access in the first cycle after reset
  task automatic run_directed_reset();
    logic [31:0] data;
    reset_all();
    dispatch_pct = 40;
    fault_pct = 0;
    repeat (30) step();
    irq_req = 1'b1;
    step();
    step();
    if (model_state != ModelEntry) begin
      fail($sformatf("no entry to reset, state %s", model_state.name()));
    end
    #1 rst_n = 1'b0;
    irq_req = 1'b0;
    @(negedge clk);
    reset_all_soft();
    rst_n = 1'b1;
    fork
      apb_read_now(RegTrapCause);
    join_none
    repeat (2) step();
    if (read_value !== '0) fail("TRAP_CAUSE after reset mid-entry");
    reg_read(RegStatus, data);
    if (data[3:0] !== 4'b0010) fail($sformatf("STATUS %h after reset", data));

    ctrl_write(32'h1);
    while (model_state != ModelStopped) step();
    quiescent = 1'b0;
    resume_written = 1'b1;
    ctrl_write(32'h2);
    #1 rst_n = 1'b0;
    @(negedge clk);
    reset_all_soft();
    rst_n = 1'b1;
    fork
      apb_write_now(RegCtrl, 32'h1);
    join_none
    repeat (20) step();
    if (!halted) fail("halt written in the first cycle after reset not taken");
    if (trap_cause[2:0] !== 3'd5 || trap_cause[13:8] !== '0) fail("halt record after reset");
    resume_and_run(3);
    if (halted) fail("resume after reset");
    $display("directed reset: %0d errors", errors);
  endtask

  // Directed: an interrupt, a halt and an abort swept over the dispatch of a
  // VMVS behind a reduction. The VMVS reads its element 24 cycles after its
  // first group, as nvp_perm does behind eight groups of VREDMAX, and a point
  // at it must not wait for that.
  task automatic run_directed_vmvs();
    program_t reduction;
    program_t seta;
    program_t vmvs;
    program_t nop;
    int unsigned earlier;
    nop = '{default: 0, prot_elem: -1, prot_detail: NVP_FAULT_NONE, watch_elem: -1, fp_elem: -1};
    seta = nop;
    reduction = nop;
    reduction.groups = 8;
    vmvs = nop;
    vmvs.groups = 8;
    vmvs.may_trap = 1'b1;
    vmvs.whole = 1'b1;
    vmvs.read_delay = 24;

    for (int request = 0; request < 3; request++) begin
      for (int offset = 0; offset < 40; offset++) begin
        reset_all();
        dispatch_pct = 0;
        fault_pct = 0;
        refetch.push_back(reduction);
        refetch.push_back(seta);
        refetch.push_back(vmvs);
        repeat (12) refetch.push_back(nop);
        repeat (offset) step();

        earlier = squashes;
        if (request == 0) begin
          irq_req = 1'b1;
        end else begin
          fork
            apb_write(RegCtrl, request == 1 ? 32'h1 : 32'h4);
          join_none
        end
        for (int k = 0; k < 100 && squashes == earlier; k++) step();
        if (squashes == earlier) begin
          fail($sformatf("request %0d at cycle %0d not taken", request, offset));
        end

        irq_req = 1'b0;
        step();
        if (request < 2) resume_and_run(0);
        for (int k = 0; k < 200 && (window.size() != 0 || refetch.size() != 0 ||
             model_state != ModelRun || model_drain); k++) begin
          step();
        end
        if (window.size() != 0 || refetch.size() != 0 || model_state != ModelRun || model_drain)
        begin
          fail($sformatf("request %0d at cycle %0d: the program did not finish", request, offset));
        end
      end
      if (vmvs_waiting[request == 0 ? NVP_CAUSE_INTERRUPT : request == 1 ? NVP_CAUSE_HALT :
          NVP_CAUSE_ABORT] == 0) begin
        fail($sformatf("request %0d never stopped at a VMVS with a group waiting", request));
      end
    end
    $display("directed VMVS: %0d errors, points at a VMVS with a group waiting: %0d %0d %0d",
             errors, vmvs_waiting[NVP_CAUSE_INTERRUPT], vmvs_waiting[NVP_CAUSE_HALT],
             vmvs_waiting[NVP_CAUSE_ABORT]);
  endtask

  // Model state back to reset while the caller holds rst_n low
  task automatic reset_all_soft();
    reset_model();
    dispatch_pct = 0;
  endtask

  // Entry bound and status, every cycle
  always @(posedge clk) begin
    if (rst_n && trapped && halted) fail("trapped and halted together");
    if (rst_n && (trap_event || halt_event) && !squash.valid) fail("trap event without squash");
  end

  initial begin
    void'($urandom(32'h5eed_7a9a));
    errors = 0;
    cycle = 0;
    dispatch_pct = 40;
    irq_pct = 0;
    halt_pct = 0;
    abort_pct = 0;
    fault_pct = 20;
    vmvs_pct = 0;
    keep_irq = 1'b0;
    reset_all();

    run_directed_priority();
    run_directed_rules();
    run_directed_reset();
    run_directed_vmvs();

    // random traffic: faults only, then requests of every kind
    reset_all();
    vmvs_points = 0;
    dispatch_pct = 45;
    fault_pct = 15;
    vmvs_pct = 20;
    irq_pct = 0;
    halt_pct = 0;
    run_random(RandomCycles / 4);
    irq_pct = 1;
    halt_pct = 1;
    abort_pct = 0;
    run_random(RandomCycles / 4);
    keep_irq = 1'b1;
    abort_pct = 1;
    fault_pct = 30;
    run_random(RandomCycles / 2);
    drain();

    $display("taken: prot %0d fp %0d watch %0d irq %0d halt %0d abort %0d", taken[1], taken[2],
             taken[3], taken[4], taken[5], taken[6]);
    $display("kept flags %0d, same instruction again %0d, fault over request %0d, resumes %0d",
             kept_flags, retrap_same, fault_wins, resumed_count);
    $display("restarts after an abort %0d, entries while draining %0d, points at a VMVS %0d",
             restarts, drain_entries, vmvs_points);
    if (taken[1] == 0 || taken[2] == 0 || taken[3] == 0 || taken[4] == 0 || taken[5] == 0 ||
        taken[6] == 0 || kept_flags == 0 || retrap_same == 0 || fault_wins == 0 ||
        restarts == 0 || drain_entries == 0 || vmvs_points == 0) begin
      fail("a case was never reached");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #50_000_000;
    $display("ERROR watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
