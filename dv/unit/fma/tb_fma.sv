// Unit testbench of nvp_fma against SoftFloat vectors made by make_vectors.py
module tb_fma;
  import nvp_pkg::*;

  localparam int unsigned Lanes = NVP_LANES;
  localparam longint unsigned Seed = 64'h6a09_e667_f3bc_c908;
  localparam int unsigned MaxOutstanding = 10;
  localparam int unsigned ResetAt = 3000;
  localparam int unsigned Watchdog = 4_000_000;

  typedef struct {
    int unsigned func;
    bit          rnd_en;
    int unsigned rnd;
    int unsigned frm;
    bit          ftz;
    int unsigned src;
    int unsigned vl;
    logic [31:0] scalar;
    bit          trap_ovf;
    bit          trap_inv;
    int unsigned first;
  } instr_t;

  typedef struct {
    nvp_tag_t         tag;
    logic [4:0]       vreg;
    logic [2:0]       group;
    logic [7:0]       mask;
    logic [7:0][31:0] data;
    logic [7:0][3:0]  flags;
  } write_t;

  typedef struct {
    nvp_tag_t   tag;
    logic [2:0] group;
    bit         fault;
    logic [2:0] lane;
  } clear_t;

  logic clk;
  logic rst_n;

  logic                        opnd_valid;
  nvp_group_t                  opnd_grp;
  logic [2:0][Lanes-1:0][31:0] opnd_data;
  logic [31:0]                 opnd_elem;
  logic                        opnd_ready;
  nvp_wrreq_t                  wrreq;
  logic [Lanes-1:0][31:0]      wr_data;
  logic                        wr_gnt;
  nvp_horizon_t                horizon;
  nvp_squash_t                 squash;
  nvp_clear_t                  fma_clear;
  nvp_clear_t                  tb_clear;
  nvp_clear_t [NVP_CPORTS-1:0] clears;
  nvp_done_t                   done;
  logic [3:0]                  flags_set;
  logic                        busy;
  nvp_dispatched_t             dispatched;
  nvp_commit_t                 commit;
  logic                        window_busy;

  nvp_fma #(
    .Lanes (Lanes)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .opnd_valid_i (opnd_valid),
    .opnd_grp_i   (opnd_grp),
    .opnd_data_i  (opnd_data),
    .opnd_elem_i  (opnd_elem),
    .opnd_ready_o (opnd_ready),
    .wrreq_o      (wrreq),
    .wr_data_o    (wr_data),
    .wr_gnt_i     (wr_gnt),
    .horizon_i    (horizon),
    .squash_i     (squash),
    .clear_o      (fma_clear),
    .done_o       (done),
    .flags_set_o  (flags_set),
    .busy_o       (busy)
  );

  // The window's own clear bookkeeping gives the horizon. Port 0 stands in
  // for the trap logic, which clears the groups that a trap squashed.
  assign clears[NVP_CP_LSU] = tb_clear;
  assign clears[NVP_CP_FMA] = fma_clear;

  // No trap logic here, so the window is never squashed and never resumes
  nvp_trap_commit u_window (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .dispatched_i    (dispatched),
    .disp_resume_i   ('0),
    .clear_i         (clears),
    .squash_i        ('0),
    .fault_i         ('0),
    .fault_group_i   ('0),
    .vmvs_hold_i     ('0),
    .horizon_o       (horizon),
    .horizon_fault_o (),
    .commit_o        (commit),
    .head_o          (),
    .tail_o          (),
    .busy_o          (window_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "tb_random.svh"

  // vectors
  instr_t      instrs[$];
  int unsigned trap_start;
  logic [31:0] elem_a[$];
  logic [31:0] elem_b[$];
  logic [31:0] elem_c[$];
  logic [31:0] elem_result[$];
  logic [3:0]  elem_flags[$];

  task automatic load_vectors();
    string path;
    string line;
    int fd;
    int fields;
    instr_t instr;
    logic [31:0] a, b, c, result;
    logic [3:0] flags;
    int unsigned func, rnd_en, rnd, frm, ftz, src, vl, trap_ovf, trap_inv;
    bit ended;
    if (!$value$plusargs("vectors=%s", path)) path = "build/unit/fma/vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    trap_start = 0;
    ended = 1'b0;
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0) continue;
      if (line[0] == "I") begin
        fields = $sscanf(line, "I %d %d %d %d %d %d %d %h %d %d", func, rnd_en, rnd, frm, ftz,
                         src, vl, instr.scalar, trap_ovf, trap_inv);
        if (fields != 10) $fatal(1, "unparsed line: %s", line);
        instr.func = func;
        instr.rnd_en = rnd_en[0];
        instr.rnd = rnd;
        instr.frm = frm;
        instr.ftz = ftz[0];
        instr.src = src;
        instr.vl = vl;
        instr.trap_ovf = trap_ovf[0];
        instr.trap_inv = trap_inv[0];
        instr.first = elem_a.size();
        if (vl < 1 || vl > 64 || func > 14 || src > 2) $fatal(1, "bad instruction: %s", line);
        instrs.push_back(instr);
      end else if (line[0] == "T") begin
        trap_start = instrs.size();
      end else if (line[0] == "E") begin
        ended = 1'b1;
      end else begin
        fields = $sscanf(line, "%h %h %h %h %h", a, b, c, result, flags);
        if (fields != 5) $fatal(1, "unparsed line: %s", line);
        elem_a.push_back(a);
        elem_b.push_back(b);
        elem_c.push_back(c);
        elem_result.push_back(result);
        elem_flags.push_back(flags);
      end
    end
    $fclose(fd);
    if (!ended || trap_start == 0) $fatal(1, "vector file %s is incomplete", path);
    foreach (instrs[i]) begin
      if (instrs[i].first + instrs[i].vl > elem_a.size()) $fatal(1, "vector file is short");
    end
    $display("loaded %0d instructions, %0d elements", instrs.size(), elem_a.size());
  endtask

  // expectations
  write_t      expect_writes[$];
  clear_t      expect_clears[$];
  nvp_tag_t    expect_done[$];
  logic [3:0]  flags_due;
  bit          done_due;
  nvp_tag_t    done_due_tag;
  nvp_tag_t    next_tag;
  int unsigned cycle;
  int unsigned errors;
  int unsigned writes_checked;
  int unsigned elements_checked;
  int unsigned gnt_pct;
  int unsigned offer_pct;
  bit          stop_offer;
  bit          fault_seen;
  bit          trap_taken;
  nvp_tag_t    trap_tag_now;
  int unsigned trap_groups_now;
  clear_t      fault_clear;
  int unsigned hit_func[15][4][2];
  int unsigned hit_grant_wait;
  int unsigned hit_horizon_wait;
  int unsigned hit_squash_drop;
  int unsigned hit_resume;
  int unsigned hit_squash_skid;
  int unsigned hit_squash_full;
  int unsigned hit_squash_tail;
  bit          measure_stalls;
  int unsigned accept_cycle[int unsigned];
  bit          accept_trapping[int unsigned];
  int unsigned latency_plain;
  int unsigned latency_trapping;
  int unsigned full_rate_stalls;
  int unsigned full_rate_groups;

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many mismatches");
  endtask

  function automatic int unsigned rounding(instr_t instr);
    return instr.rnd_en ? instr.rnd : instr.frm;
  endfunction

  // write grant with backpressure
  logic gnt_roll;
  assign wr_gnt = wrreq.valid && gnt_roll;

  // monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (flags_set !== flags_due) begin
        fail($sformatf("flags %b, expected %b", flags_set, flags_due));
      end
      if (done.valid !== done_due || (done_due && done.tag !== done_due_tag)) begin
        fail($sformatf("done %0d tag %0d, expected %0d tag %0d", done.valid, done.tag, done_due,
                       done_due_tag));
      end
      flags_due = '0;
      done_due = 1'b0;
      if (wrreq.valid && !wr_gnt) hit_grant_wait++;
      if (dut.wr_valid_q[0] && !wrreq.valid) hit_horizon_wait++;
      if (measure_stalls && opnd_valid && !opnd_ready) full_rate_stalls++;
      if (squash.valid && dut.skid_valid_q) hit_squash_skid++;
      if (squash.valid && (&dut.wr_valid_q) && (&dut.valid_q)) hit_squash_full++;
      if (opnd_valid && opnd_ready) begin
        accept_cycle[{opnd_grp.tag, opnd_grp.group}] = cycle;
        accept_trapping[{opnd_grp.tag, opnd_grp.group}] = opnd_grp.disp.mode.trap_ovf ||
                                                          opnd_grp.disp.mode.trap_inv;
      end
      if (wrreq.valid && wr_gnt) begin
        write_t exp;
        if (expect_writes.size() == 0) begin
          fail($sformatf("unexpected write of tag %0d group %0d", wrreq.tag, wrreq.group));
        end else begin
          exp = expect_writes.pop_front();
          if (wrreq.tag !== exp.tag || wrreq.vreg !== exp.vreg || wrreq.group !== exp.group ||
              wrreq.mask !== exp.mask) begin
            fail($sformatf("write tag %0d v%0d group %0d mask %b, expected tag %0d v%0d group %0d mask %b",
                           wrreq.tag, wrreq.vreg, wrreq.group, wrreq.mask, exp.tag, exp.vreg,
                           exp.group, exp.mask));
          end
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            if (exp.mask[lane]) begin
              elements_checked++;
              flags_due = flags_due | exp.flags[lane];
              if (wr_data[lane] !== exp.data[lane]) begin
                fail($sformatf("tag %0d group %0d lane %0d: %08h, expected %08h", exp.tag,
                               exp.group, lane, wr_data[lane], exp.data[lane]));
              end
            end
          end
          writes_checked++;
          if (accept_cycle.exists({wrreq.tag, wrreq.group})) begin
            int unsigned latency;
            latency = cycle - accept_cycle[{wrreq.tag, wrreq.group}];
            if (accept_trapping[{wrreq.tag, wrreq.group}]) begin
              if (latency < latency_trapping) latency_trapping = latency;
            end else if (latency < latency_plain) begin
              latency_plain = latency;
            end
          end
          if (expect_done.size() != 0 && expect_done[0] == exp.tag &&
              !(expect_writes.size() != 0 && expect_writes[0].tag == exp.tag)) begin
            done_due = 1'b1;
            done_due_tag = expect_done.pop_front();
          end
        end
      end
      if (fma_clear.valid) begin
        clear_t exp;
        if (expect_clears.size() == 0) begin
          fail($sformatf("unexpected clear of tag %0d group %0d", fma_clear.tag,
                         fma_clear.group));
        end else begin
          exp = expect_clears.pop_front();
          if (fma_clear.tag !== exp.tag || fma_clear.group !== exp.group ||
              fma_clear.fault !== exp.fault || (exp.fault && (fma_clear.lane !== exp.lane ||
                                                              fma_clear.cause !== NVP_CAUSE_FP))) begin
            fail($sformatf("clear tag %0d group %0d fault %0d lane %0d, expected tag %0d group %0d fault %0d lane %0d",
                           fma_clear.tag, fma_clear.group, fma_clear.fault, fma_clear.lane,
                           exp.tag, exp.group, exp.fault, exp.lane));
          end
          if (exp.fault) begin
            fault_seen = 1'b1;
            fault_clear = exp;
            // Groups behind a fault never reach WR before the squash
            expect_clears.delete();
          end
        end
      end
      gnt_roll <= chance(gnt_pct);
    end else begin
      gnt_roll <= 1'b0;
    end
  end

  // Expected writes of one instruction from element start on. The element
  // suppress is the resumed one and writes its default result.
  task automatic expect_instr(instr_t instr, nvp_tag_t tag, logic [4:0] vd, int unsigned start,
                              bit trapping, int suppress);
    int unsigned groups;
    bit faulted;
    groups = (instr.vl + 7) / 8;
    faulted = 1'b0;
    for (int unsigned group = start / 8; group < groups; group++) begin
      write_t wr;
      clear_t clr;
      wr.tag = tag;
      wr.vreg = vd;
      wr.group = 3'(group);
      wr.mask = '0;
      wr.data = '0;
      wr.flags = '0;
      clr.tag = tag;
      clr.group = 3'(group);
      clr.fault = 1'b0;
      clr.lane = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        int unsigned element;
        element = group * 8 + lane;
        if (element < start || element >= instr.vl) continue;
        wr.mask[lane] = 1'b1;
        wr.data[lane] = elem_result[instr.first + element];
        wr.flags[lane] = elem_flags[instr.first + element];
        if (trapping && !clr.fault && int'(element) != suppress &&
            ((instr.trap_inv && wr.flags[lane][0]) || (instr.trap_ovf && wr.flags[lane][1]))) begin
          clr.fault = 1'b1;
          clr.lane = 3'(lane);
        end
      end
      hit_func[instr.func][rounding(instr)][instr.ftz] += $countones(wr.mask);
      if (!faulted) begin
        expect_writes.push_back(wr);
        if (trapping) expect_clears.push_back(clr);
      end
      if (clr.fault) faulted = 1'b1;
    end
    expect_done.push_back(tag);
  endtask

  function automatic nvp_dispatch_t make_disp(instr_t instr, logic [4:0] vd, bit trapping,
                                              int resume_elem);
    nvp_dispatch_t disp;
    int unsigned groups;
    disp = '0;
    disp.uop.unit = NVP_UNIT_FMA;
    disp.uop.func = 5'(instr.func);
    disp.uop.vd = vd;
    disp.uop.vs1 = 5'(below(32));
    disp.uop.vs2 = 5'(below(32));
    disp.uop.vs3 = 5'(below(32));
    disp.uop.src = nvp_src_e'(instr.src);
    disp.uop.rnd_en = instr.rnd_en;
    disp.uop.rnd = nvp_rnd_e'(instr.rnd);
    disp.uop.scalar0 = instr.scalar;
    disp.uop.scalar1 = random32();
    disp.uop.vector = 1'b1;
    disp.uop.wr_vd = 1'b1;
    disp.mode = NVP_MODE_RESET;
    disp.mode.frm = nvp_frm_e'(instr.frm);
    disp.mode.ftz = instr.ftz;
    disp.mode.trap_ovf = trapping && instr.trap_ovf;
    disp.mode.trap_inv = trapping && instr.trap_inv;
    disp.mode.rnd = nvp_rnd_e'(below(4));
    disp.mode.vl = 7'(instr.vl);
    groups = (instr.vl + 7) / 8;
    disp.groups = 4'(groups);
    disp.last_mask = 8'((16'(1) << (instr.vl - 8 * (groups - 1))) - 1);
    if (resume_elem >= 0) begin
      disp.resume.resumed = 1'b1;
      disp.resume.elem = 6'(resume_elem);
      disp.resume.suppress_fp = 1'b1;
    end
    return disp;
  endfunction

  task automatic announce(nvp_tag_t tag, int unsigned groups, bit may_trap);
    dispatched.valid = 1'b1;
    dispatched.tag = tag;
    dispatched.groups = 4'(groups);
    dispatched.may_trap = may_trap;
    dispatched.whole = 1'b0;
    @(negedge clk);
    dispatched = '0;
  endtask

  // Offer the groups of one instruction from element start on. Offering stops
  // when a trap squash has taken place.
  task automatic offer_instr(instr_t instr, nvp_dispatch_t disp, nvp_tag_t tag,
                             int unsigned start);
    int unsigned groups;
    groups = (instr.vl + 7) / 8;
    for (int unsigned group = start / 8; group < groups; group++) begin
      while (!chance(offer_pct)) begin
        if (stop_offer) return;
        @(negedge clk);
      end
      if (stop_offer) return;
      opnd_valid = 1'b1;
      opnd_grp = '0;
      opnd_grp.tag = tag;
      opnd_grp.group = 3'(group);
      opnd_grp.first = group == start / 8;
      opnd_grp.last = group == groups - 1;
      opnd_grp.disp = disp;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        int unsigned element;
        element = group * 8 + lane;
        opnd_grp.mask[lane] = element >= start && element < instr.vl;
        if (element < instr.vl) begin
          opnd_data[0][lane] = elem_a[instr.first + element];
          opnd_data[1][lane] = (instr.src == 0) ? elem_b[instr.first + element] : random32();
          opnd_data[2][lane] = elem_c[instr.first + element];
        end else begin
          opnd_data[0][lane] = random32();
          opnd_data[1][lane] = random32();
          opnd_data[2][lane] = random32();
        end
      end
      opnd_elem = (opnd_grp.first && instr.src == 2) ? instr.scalar : random32();
      do begin
        @(posedge clk);
        #1;
      end while (!opnd_ready && !stop_offer);
      @(negedge clk);
      opnd_valid = 1'b0;
      opnd_grp = '0;
      opnd_data = '0;
    end
  endtask

  task automatic wait_outstanding(int unsigned limit);
    int unsigned guard;
    guard = 0;
    while (expect_done.size() > limit) begin
      @(negedge clk);
      guard++;
      if (guard > 10000) $fatal(1, "unit stopped with %0d instructions outstanding",
                                expect_done.size());
    end
  endtask

  task automatic drain();
    int unsigned guard;
    guard = 0;
    while (expect_done.size() != 0 || expect_writes.size() != 0 || busy) begin
      @(negedge clk);
      guard++;
      if (guard > 10000) begin
        $fatal(1, "unit did not drain: %0d writes and %0d instructions outstanding",
               expect_writes.size(), expect_done.size());
      end
    end
  endtask

  task automatic clear_group(nvp_tag_t tag, int unsigned group);
    tb_clear = '0;
    tb_clear.valid = 1'b1;
    tb_clear.tag = tag;
    tb_clear.group = 3'(group);
    @(negedge clk);
    tb_clear = '0;
  endtask

  task automatic pulse_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (wrreq.valid || busy || fma_clear.valid || done.valid) fail("outputs during reset");
    expect_writes.delete();
    expect_clears.delete();
    expect_done.delete();
    flags_due = '0;
    done_due = 1'b0;
    next_tag = '0;
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Squash at the reported fault and drop the expectations it removes
  task automatic take_trap(nvp_tag_t trap_tag, int unsigned groups);
    nvp_squash_t trap;
    write_t kept[$];
    nvp_tag_t survivors[$];
    repeat (below(6)) @(negedge clk);
    trap = '0;
    trap.valid = 1'b1;
    trap.tag = fault_clear.tag;
    trap.group = fault_clear.group;
    trap.keep = 8'((16'(1) << fault_clear.lane) - 1);
    stop_offer = 1'b1;
    squash = trap;
    foreach (expect_writes[i]) begin
      write_t wr;
      wr = expect_writes[i];
      wr.mask = nvp_squash_mask(trap, wr.tag, wr.group, wr.mask);
      if (wr.mask != '0) kept.push_back(wr);
      else hit_squash_drop++;
    end
    expect_writes = kept;
    foreach (expect_done[i]) begin
      if (nvp_older(expect_done[i], trap.tag)) survivors.push_back(expect_done[i]);
    end
    expect_done = survivors;
    @(negedge clk);
    squash = '0;
    // the trap logic clears what the squash removed
    for (int unsigned group = fault_clear.group; group < groups; group++) begin
      clear_group(trap_tag, group);
    end
    fault_seen = 1'b0;
  endtask

  // The trap handler runs beside the driver, which may be stuck offering a
  // group to a full pipeline behind the faulting group.
  initial begin
    trap_taken = 1'b0;
    forever begin
      @(negedge clk);
      if (fault_seen && !trap_taken) begin
        take_trap(trap_tag_now, trap_groups_now);
        trap_taken = 1'b1;
      end
    end
  end

  // An interrupt squash at the tail of a full window, while the oldest
  // instruction still waits in WR. The tail tag is a whole window ahead of
  // that instruction, and none of its writes may be lost, including the one
  // granted in the squash cycle.
  task automatic squash_at_full_tail(instr_t instr);
    logic [4:0] vd;
    nvp_tag_t tag;
    nvp_squash_t tail;
    int unsigned guard;
    vd = 5'(below(32));
    tag = next_tag++;
    gnt_pct = 0;
    expect_instr(instr, tag, vd, 0, 1'b0, -1);
    announce(tag, (instr.vl + 7) / 8, 1'b0);
    offer_instr(instr, make_disp(instr, vd, 1'b0, -1), tag, 0);
    guard = 0;
    while (!(&dut.wr_valid_q)) begin
      @(negedge clk);
      guard++;
      if (guard > 100) $fatal(1, "WR never filled for the tail squash");
    end

    // grant from the next cycle on, squash in that cycle
    gnt_pct = 100;
    @(negedge clk);
    tail = '0;
    tail.valid = 1'b1;
    tail.tag = tag + nvp_tag_t'(NVP_WINDOW);
    tail.group = '0;
    tail.keep = '0;
    squash = tail;
    #1;
    if (wr_gnt && wrreq.tag == tag) hit_squash_tail++;
    @(negedge clk);
    squash = '0;
    drain();
  endtask

  // One trap-phase record: an older copy without traps, the trapping
  // instruction and a younger copy, then resumes until the instruction ends.
  task automatic run_trapping(instr_t instr);
    int unsigned groups;
    int unsigned start;
    int suppress;
    logic [4:0] vd;
    nvp_tag_t trap_tag;
    nvp_tag_t tag;
    nvp_dispatch_t disp;
    groups = (instr.vl + 7) / 8;
    vd = 5'(below(32));

    tag = next_tag++;
    disp = make_disp(instr, vd, 1'b0, -1);
    expect_instr(instr, tag, vd, 0, 1'b0, -1);
    announce(tag, groups, 1'b0);
    offer_instr(instr, disp, tag, 0);

    start = 0;
    suppress = -1;
    forever begin
      trap_tag = next_tag++;
      trap_tag_now = trap_tag;
      trap_groups_now = groups;
      stop_offer = 1'b0;
      trap_taken = 1'b0;
      disp = make_disp(instr, vd, 1'b1, suppress);
      expect_instr(instr, trap_tag, vd, start, 1'b1, suppress);
      announce(trap_tag, groups, 1'b1);
      for (int unsigned group = 0; group < start / 8; group++) clear_group(trap_tag, group);
      offer_instr(instr, disp, trap_tag, start);
      if (start == 0 && !stop_offer) begin
        tag = next_tag++;
        expect_instr(instr, tag, vd, 0, 1'b0, -1);
        announce(tag, groups, 1'b0);
        offer_instr(instr, make_disp(instr, vd, 1'b0, -1), tag, 0);
      end
      begin
        int unsigned guard;
        guard = 0;
        while (!trap_taken && (fault_seen || expect_done.size() != 0 || busy)) begin
          @(negedge clk);
          guard++;
          if (guard > 10000) $fatal(1, "trapping instruction stopped");
        end
      end
      if (!trap_taken) break;
      drain();
      start = fault_clear.group * 8 + fault_clear.lane;
      suppress = int'(start);
      hit_resume++;
    end
    stop_offer = 1'b0;
    drain();
  endtask

  initial begin
    logic [4:0] vd;
    nvp_tag_t tag;
    rst_n = 1'b0;
    opnd_valid = 1'b0;
    opnd_grp = '0;
    opnd_data = '0;
    opnd_elem = '0;
    squash = '0;
    tb_clear = '0;
    dispatched = '0;
    cycle = 0;
    errors = 0;
    writes_checked = 0;
    elements_checked = 0;
    flags_due = '0;
    done_due = 1'b0;
    next_tag = '0;
    stop_offer = 1'b0;
    fault_seen = 1'b0;
    measure_stalls = 1'b0;
    full_rate_stalls = 0;
    full_rate_groups = 0;
    latency_plain = '1;
    latency_trapping = '1;
    gnt_pct = 100;
    offer_pct = 100;
    load_vectors();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // vectors in stretches of full rate, backpressure and sparse input
    for (int unsigned index = 0; index < trap_start; index++) begin
      instr_t instr;
      nvp_dispatch_t disp;
      instr = instrs[index];
      if (index % 500 == 0) begin
        unique case (below(4))
          0: begin gnt_pct = 100; offer_pct = 100; end
          1: begin gnt_pct = 30 + below(60); offer_pct = 100; end
          2: begin gnt_pct = 100; offer_pct = 30 + below(60); end
          default: begin gnt_pct = 50 + below(50); offer_pct = 50 + below(50); end
        endcase
      end
      wait_outstanding(MaxOutstanding);
      vd = 5'(below(32));
      tag = next_tag++;
      disp = make_disp(instr, vd, 1'b0, -1);
      expect_instr(instr, tag, vd, 0, 1'b0, -1);
      announce(tag, (instr.vl + 7) / 8, 1'b0);
      offer_instr(instr, disp, tag, 0);
      if (index == ResetAt) begin
        repeat (2) @(negedge clk);
        if (!busy) fail("nothing in flight at the reset");
        pulse_reset();
      end
    end
    drain();

    // Trapping instructions that raise no enabled exception keep full rate
    // while each group waits for its own clear to reach the horizon.
    gnt_pct = 100;
    offer_pct = 100;
    measure_stalls = 1'b1;
    for (int unsigned index = 0; index < trap_start && full_rate_groups < 400; index++) begin
      instr_t instr;
      bit quiet;
      instr = instrs[index];
      if (instr.vl != 64) continue;
      quiet = 1'b1;
      for (int unsigned element = 0; element < 64; element++) begin
        if (elem_flags[instr.first + element][1:0] != 0) quiet = 1'b0;
      end
      if (!quiet) continue;
      instr.trap_ovf = 1'b1;
      instr.trap_inv = 1'b1;
      vd = 5'(below(32));
      tag = next_tag++;
      expect_instr(instr, tag, vd, 0, 1'b1, -1);
      announce(tag, 8, 1'b1);
      offer_instr(instr, make_disp(instr, vd, 1'b1, -1), tag, 0);
      full_rate_groups += 8;
    end
    measure_stalls = 1'b0;
    drain();
    if (full_rate_groups < 400 || full_rate_stalls != 0) begin
      fail($sformatf("%0d stalls in %0d trapping groups at full rate", full_rate_stalls,
                     full_rate_groups));
    end

    // traps, resume and squash
    gnt_pct = 70;
    offer_pct = 100;
    for (int unsigned index = trap_start; index < instrs.size(); index++) begin
      run_trapping(instrs[index]);
    end

    repeat (5) @(negedge clk);
    if (busy || expect_writes.size() != 0 || expect_clears.size() != 0) begin
      fail("work left at the end");
    end

    // squash at a full window's tail
    hit_squash_tail = 0;
    for (int unsigned index = 0; index < trap_start && hit_squash_tail < 4; index++) begin
      if (instrs[index].vl == 64) squash_at_full_tail(instrs[index]);
    end
    if (hit_squash_tail < 4) fail($sformatf("%0d writes granted in a tail squash cycle",
                                            hit_squash_tail));
    gnt_pct = 70;

    // every function under every rounding mode, with and without flush-to-zero
    for (int unsigned func = 0; func < 15; func++) begin
      for (int unsigned frm = 0; frm < 4; frm++) begin
        for (int unsigned ftz = 0; ftz < 2; ftz++) begin
          if (hit_func[func][frm][ftz] == 0) fail($sformatf("func %0d frm %0d ftz %0d not run",
                                                            func, frm, ftz));
        end
      end
    end
    if (hit_grant_wait == 0 || hit_horizon_wait == 0 || hit_squash_drop == 0 ||
        hit_resume == 0 || hit_squash_skid == 0 || hit_squash_full == 0) begin
      fail($sformatf("grant waits %0d, horizon waits %0d, squashed writes %0d, resumes %0d, squashes with the skid register full %0d, with every stage full %0d",
                     hit_grant_wait, hit_horizon_wait, hit_squash_drop, hit_resume,
                     hit_squash_skid, hit_squash_full));
    end
    $display("%0d writes, %0d elements checked in %0d cycles; %0d grant waits, %0d horizon waits, %0d squashed writes, %0d resumes, %0d trapping groups at full rate, %0d grants in a tail squash",
             writes_checked, elements_checked, cycle, hit_grant_wait, hit_horizon_wait,
             hit_squash_drop, hit_resume, full_rate_groups, hit_squash_tail);
    // the write latency given in the specification
    if (latency_plain != 7 || latency_trapping != 9) begin
      fail($sformatf("shortest write latency %0d, with traps %0d", latency_plain,
                     latency_trapping));
    end
    if (errors != 0 || elements_checked < 1_000_000) begin
      $fatal(1, "TEST FAILED: %0d errors, %0d elements", errors, elements_checked);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(longint'(Watchdog) * 10);
    $fatal(1, "watchdog at cycle %0d", cycle);
  end

endmodule
