// Random run of the formal harness in Verilator, with its properties as assertions

module tb_formal;
  import nvp_pkg::*;

  localparam int unsigned Regs = 4;
  localparam int unsigned Cycles = 200000;

  logic clk = 1'b0;

  logic disp_valid;
  logic [2:0] unit;
  logic [4:0] func;
  logic [3:0][$clog2(Regs)-1:0] regs;
  logic [5:0] uses;
  logic [NVP_GROUP_W:0] groups;
  logic [NVP_LANE_W-1:0] last_lanes;
  logic [7:0] elem;
  logic [1:0] trap_mode;
  logic [NVP_FUS-1:0] take;
  logic [NVP_FUS-1:0] clear_go;
  logic [NVP_FUS-1:0] fault;
  logic [NVP_FUS-1:0][NVP_LANE_W-1:0] fault_lane;
  logic [NVP_FUS-1:0][1:0] write_go;
  logic [NVP_FUS-1:0] effect_go;
  logic lsu_space;
  logic irq_req;
  logic halt_req;
  logic resume_req;
  logic abort_req;

  always #5 clk = ~clk;

  nvp_formal_top #(
      .Regs(Regs)
  ) u_top (
      .clk_i       (clk),
      .disp_valid_i(disp_valid),
      .unit_i      (unit),
      .func_i      (func),
      .regs_i      (regs),
      .uses_i      (uses),
      .groups_i    (groups),
      .last_lanes_i(last_lanes),
      .elem_i      (elem),
      .trap_mode_i (trap_mode),
      .take_i      (take),
      .clear_go_i  (clear_go),
      .fault_i     (fault),
      .fault_lane_i(fault_lane),
      .write_go_i  (write_go),
      .effect_go_i (effect_go),
      .lsu_space_i (lsu_space),
      .irq_req_i   (irq_req),
      .halt_req_i  (halt_req),
      .resume_req_i(resume_req),
      .abort_req_i (abort_req)
  );

  // A percentage chance
  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Stimulus
  // Traps come in bursts of a few hundred cycles so that long chains also run.
  // During a trap entry every unit moves at once, because nvp_trap_ctrl's
  // EntryBounded assertion counts on units that clear issued groups promptly.
  int unsigned phase;
  logic prompt;

  assign prompt = u_top.u_trap.u_ctrl.state_q == u_top.u_trap.u_ctrl.StateEntry;

  always @(negedge clk) begin
    phase = ($urandom % 1000) < 2 ? $urandom % 3 : phase;
    disp_valid = chance(60);
    unit = 3'($urandom % 7);
    func = chance(20) ? 5'(NVP_CTRL_SYNC) : (chance(20) ? 5'(NVP_PERM_VMVS) : 5'($urandom));
    regs = 8'($urandom);
    uses = 6'($urandom);
    groups = 4'($urandom % 3);
    last_lanes = 3'($urandom);
    elem = 8'($urandom);
    trap_mode = chance(30) ? 2'($urandom) : 2'b00;
    for (int f = 0; f < NVP_FUS; f++) begin
      take[f] = chance(phase == 2 ? 30 : 80);
      clear_go[f] = chance(60);
      fault[f] = chance(phase == 0 ? 0 : 4);
      fault_lane[f] = 3'($urandom);
      write_go[f] = 2'($urandom);
      effect_go[f] = chance(60);
      if (prompt) begin
        take[f] = 1'b1;
        clear_go[f] = 1'b1;
        write_go[f] = 2'b11;
        effect_go[f] = 1'b1;
      end
    end
    lsu_space = prompt || chance(85);
    irq_req = chance(phase == 1 ? 3 : 0);
    halt_req = chance(phase == 1 ? 1 : 0);
    resume_req = chance(20);
    abort_req = phase == 1 && ($urandom % 500) == 0;
  end

  // Coverage of the run
  int unsigned dispatches;
  int unsigned reads;
  int unsigned writes;
  int unsigned squashes;
  int unsigned resumes;
  int unsigned restarts;
  int unsigned faults;
  int unsigned dones;

  initial begin
    dispatches = 0;
    reads = 0;
    writes = 0;
    squashes = 0;
    resumes = 0;
    restarts = 0;
    faults = 0;
    dones = 0;
  end

  always @(posedge clk) begin
    if (u_top.rst_n) begin
      dispatches += int'(u_top.disp_fire);
      reads += $countones(u_top.read_en);
      writes += $countones(u_top.write_fire);
      squashes += int'(u_top.squash.valid);
      resumes += int'(u_top.resume);
      restarts += int'(u_top.restart);
      dones += $countones(
          {
            u_top.done[5].valid,
            u_top.done[4].valid,
            u_top.done[3].valid,
            u_top.done[2].valid,
            u_top.done[1].valid,
            u_top.done[0].valid
          }
      );
      for (int p = 0; p < NVP_CPORTS; p++) begin
        faults += int'(u_top.clear[p].valid && u_top.clear[p].fault);
      end
    end
  end

  // Waves from a given time on, +trace_from=TIME
  initial begin
    longint unsigned from;
    if ($value$plusargs("trace_from=%d", from)) begin
      #(from);
      $dumpfile("formal_sim.vcd");
      $dumpvars(0, u_top);
    end
  end

  initial begin
    repeat (Cycles) @(posedge clk);
    $display(
        "dispatches %0d, reads %0d, writes %0d, dones %0d, faults %0d, squashes %0d, resumes %0d, restarts after an abort %0d",
        dispatches, reads, writes, dones, faults, squashes, resumes, restarts);
    if (dispatches < 1000 || reads < 1000 || writes < 1000 || dones < 1000 || faults < 10 ||
        squashes < 10 || resumes < 10 || restarts < 10) begin
      $display("TEST FAILED: traffic missing");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
