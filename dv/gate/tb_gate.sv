// Port-only testbench of nvp_top for the synthesized netlist (Icarus or Verilator) and the RTL
`timescale 1ns / 1ps

module tb_gate;

  localparam int MaxCommands = 256;
  localparam int MaxResults = 4096;
  localparam int MaxBeats = 256;
  localparam int ErrorLimit = 20;
  localparam int WaitLimit = 20000;
  localparam int ControlOutputs = 10;

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegError = 12'h00C;
  localparam logic [11:0] RegFlags = 12'h010;
  localparam logic [11:0] RegIrqEn = 12'h014;
  localparam logic [11:0] RegIrqStatus = 12'h018;
  localparam logic [11:0] RegMode = 12'h020;
  localparam logic [11:0] RegTrapCause = 12'h030;
  localparam logic [11:0] RegTrapPos = 12'h034;
  localparam logic [11:0] RegTrapScalar = 12'h038;
  localparam logic [11:0] RegLoop0 = 12'h040;
  localparam logic [11:0] RegFill = 12'h064;
  localparam logic [11:0] RegAreg0 = 12'h100;
  localparam logic [11:0] RegCount0 = 12'h280;
  localparam logic [11:0] RegCount1 = 12'h284;
  localparam logic [11:0] RegCountCtrl = 12'h2C0;

  localparam logic [31:0] IdValue = 32'h4E561008;
  localparam logic [31:0] ModeReset = 32'h340;
  localparam logic [31:0] StatusBusy = 32'h1;
  localparam logic [31:0] StatusIdle = 32'h2;
  localparam logic [31:0] StatusTrapped = 32'h4;
  localparam logic [31:0] StatusHalted = 32'h8;
  localparam logic [31:0] StatusQuiescent = 32'h10;
  localparam logic [31:0] IrqIdle = 32'h4;
  localparam logic [31:0] IrqError = 32'h8;

  // Ports

  logic clk;
  logic rst_ni;

  logic        cmd_valid;
  wire         cmd_ready;
  logic [63:0] cmd_instr;
  logic [31:0] cmd_scalar0;
  logic [31:0] cmd_scalar1;

  wire         res_valid;
  logic        res_ready;
  wire  [31:0] res_data;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;

  logic [ 3:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic        awvalid;
  wire         awready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  wire         wready;
  wire  [ 3:0] bid;
  wire  [ 1:0] bresp;
  wire         bvalid;
  logic        bready;
  logic [ 3:0] arid;
  logic [31:0] araddr;
  logic [ 7:0] arlen;
  logic        arvalid;
  wire         arready;
  wire  [ 3:0] rid;
  wire  [63:0] rdata;
  wire  [ 1:0] rresp;
  wire         rlast;
  wire         rvalid;
  logic        rready;

  wire         irq;

  nvp_top u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .cmd_valid_i    (cmd_valid),
    .cmd_ready_o    (cmd_ready),
    .cmd_instr_i    (cmd_instr),
    .cmd_scalar0_i  (cmd_scalar0),
    .cmd_scalar1_i  (cmd_scalar1),
    .res_valid_o    (res_valid),
    .res_ready_i    (res_ready),
    .res_data_o     (res_data),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (3'b000),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .s_axi_awid_i   (awid),
    .s_axi_awaddr_i (awaddr),
    .s_axi_awlen_i  (awlen),
    .s_axi_awsize_i (3'd3),
    .s_axi_awburst_i(2'd1),
    .s_axi_awlock_i (1'b0),
    .s_axi_awcache_i(4'd0),
    .s_axi_awprot_i (3'd0),
    .s_axi_awqos_i  (4'd0),
    .s_axi_awvalid_i(awvalid),
    .s_axi_awready_o(awready),
    .s_axi_wdata_i  (wdata),
    .s_axi_wstrb_i  (wstrb),
    .s_axi_wlast_i  (wlast),
    .s_axi_wvalid_i (wvalid),
    .s_axi_wready_o (wready),
    .s_axi_bid_o    (bid),
    .s_axi_bresp_o  (bresp),
    .s_axi_bvalid_o (bvalid),
    .s_axi_bready_i (bready),
    .s_axi_arid_i   (arid),
    .s_axi_araddr_i (araddr),
    .s_axi_arlen_i  (arlen),
    .s_axi_arsize_i (3'd3),
    .s_axi_arburst_i(2'd1),
    .s_axi_arlock_i (1'b0),
    .s_axi_arcache_i(4'd0),
    .s_axi_arprot_i (3'd0),
    .s_axi_arqos_i  (4'd0),
    .s_axi_arvalid_i(arvalid),
    .s_axi_arready_o(arready),
    .s_axi_rid_o    (rid),
    .s_axi_rdata_o  (rdata),
    .s_axi_rresp_o  (rresp),
    .s_axi_rlast_o  (rlast),
    .s_axi_rvalid_o (rvalid),
    .s_axi_rready_i (rready),
    .irq_o          (irq),
    .irq_req_i      (1'b0)
  );

  wire [ControlOutputs-1:0] control = {
    irq, rvalid, arready, bvalid, wready, awready, pslverr, pready, res_valid, cmd_ready
  };

  function automatic [8*16-1:0] control_name(input integer index);
    case (index)
      0: control_name = "cmd_ready_o";
      1: control_name = "res_valid_o";
      2: control_name = "pready_o";
      3: control_name = "pslverr_o";
      4: control_name = "s_axi_awready_o";
      5: control_name = "s_axi_wready_o";
      6: control_name = "s_axi_bvalid_o";
      7: control_name = "s_axi_arready_o";
      8: control_name = "s_axi_rvalid_o";
      default: control_name = "irq_o";
    endcase
  endfunction

`ifdef GATE_CONES
  `include "gate_cones.vh"
`else
  task automatic report_cone(input integer index);
    $display("  no cone list for %0s in this build", control_name(index));
  endtask
`endif

  // Testbench state

  integer cycle;
  integer errors;
  integer max_cycles;
  integer progress;
  string  vectors;
  logic   checking;
  logic [ControlOutputs-1:0] x_seen;

  logic        s_cmd_ready;
  logic        s_res_valid;
  logic [31:0] s_res_data;
  logic        s_pready;
  logic        s_pslverr;
  logic [31:0] s_prdata;
  logic        s_awready;
  logic        s_wready;
  logic        s_arready;
  logic        s_rvalid;
  logic [63:0] s_rdata;
  logic [ 1:0] s_rresp;
  logic        s_rlast;
  logic [ 3:0] s_rid;

  logic [63:0] command_instr   [MaxCommands];
  logic [31:0] command_scalar0 [MaxCommands];
  logic [31:0] command_scalar1 [MaxCommands];
  logic [31:0] command_results [MaxCommands];
  integer      commands;
  integer      next_command;
  logic        offered;
  logic        sending;
  integer      slots;
  integer      outstanding;

  logic [31:0] expected_results [MaxResults];
  integer      results_expected;
  integer      results_received;
  logic [31:0] expected_flags;

  integer      bursts_written;
  integer      responses;

  logic [63:0] beat_data [MaxBeats];
  logic [63:0] beat_mask [MaxBeats];

  task automatic error(input [8*96-1:0] what);
    errors = errors + 1;
    if (errors <= ErrorLimit) $display("ERROR cycle %0d: %0s", cycle, what);
  endtask

  task automatic check(input [8*48-1:0] what, input [31:0] expected, input [31:0] actual);
    if (actual !== expected) begin
      errors = errors + 1;
      if (errors <= ErrorLimit) begin
        $display("ERROR cycle %0d: %0s expected 0x%08h actual 0x%08h", cycle, what, expected,
                 actual);
      end
    end
  endtask

  // Sampling before the rising edge

  task automatic sample;
    integer index;
    s_cmd_ready = cmd_ready;
    s_res_valid = res_valid;
    s_res_data = res_data;
    s_pready = pready;
    s_pslverr = pslverr;
    s_prdata = prdata;
    s_awready = awready;
    s_wready = wready;
    s_arready = arready;
    s_rvalid = rvalid;
    s_rdata = rdata;
    s_rresp = rresp;
    s_rlast = rlast;
    s_rid = rid;
    if (!checking) return;

    for (index = 0; index < ControlOutputs; index = index + 1) begin
      if (control[index] !== 1'b0 && control[index] !== 1'b1 && !x_seen[index]) begin
        x_seen[index] = 1'b1;
        error({control_name(index), " is unknown"});
      end
    end
    if (irq === 1'b1) error("irq_o high with IRQ_EN clear");

    // command and result ports
    if (cmd_valid && s_cmd_ready === 1'b1) begin
      outstanding = outstanding + command_results[next_command];
      next_command = next_command + 1;
      offered = 1'b0;
    end
    if (s_res_valid === 1'b1 && res_ready) begin
      if (results_received >= results_expected) begin
        error("result with none expected");
      end else begin
        check("result", expected_results[results_received], s_res_data);
      end
      results_received = results_received + 1;
      if (outstanding > 0) outstanding = outstanding - 1;
    end

    // write responses, one per burst in order
    if (bvalid === 1'b1 && bready) begin
      check("BRESP", 0, {30'd0, bresp});
      check("BID", responses % 16, {28'd0, bid});
      responses = responses + 1;
    end
  endtask

  // Command port, valid held until the transfer and no command sent before its result slots
  // are free
  task automatic drive;
    if (sending && !offered && next_command < commands &&
        (command_results[next_command] == 0 ||
         outstanding + command_results[next_command] <= slots)) begin
      cmd_instr = command_instr[next_command];
      cmd_scalar0 = command_scalar0[next_command];
      cmd_scalar1 = command_scalar1[next_command];
      offered = 1'b1;
    end
    cmd_valid = offered;
  endtask

  task automatic tick;
    #4;
    sample();
    #1 clk = 1'b1;
    #5 clk = 1'b0;
    cycle = cycle + 1;
    if (progress > 0 && cycle % progress == 0) begin
      $display("progress: cycle %0d", cycle);
      $fflush();
    end
    drive();
    if (cycle >= max_cycles) begin
      error("cycle bound reached");
      finish();
    end
  endtask

  // APB, no wait state allowed in the access phase

  task automatic apb_transfer(input logic write, input [11:0] address, input [31:0] data,
                              input [3:0] strobe, output [31:0] read_data,
                              output logic slave_error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    tick();
    penable = 1'b1;
    tick();
    if (s_pready !== 1'b1) begin
      error("APB wait state in the access phase");
      while (s_pready !== 1'b1) tick();
    end
    read_data = s_prdata;
    slave_error = s_pslverr;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(input [11:0] address, output [31:0] data);
    logic slave_error;
    apb_transfer(1'b0, address, 32'd0, 4'h0, data, slave_error);
    check("PSLVERR of an APB read", 0, {31'd0, slave_error});
  endtask

  task automatic apb_write(input [11:0] address, input [31:0] data, input [3:0] strobe,
                           input logic expect_error);
    logic [31:0] unused;
    logic slave_error;
    apb_transfer(1'b1, address, data, strobe, unused, slave_error);
    check("PSLVERR of an APB write", {31'd0, expect_error}, {31'd0, slave_error});
  endtask

  task automatic apb_expect(input [8*48-1:0] what, input [11:0] address, input [31:0] mask,
                            input [31:0] expected);
    logic [31:0] data;
    apb_read(address, data);
    check(what, expected, data & mask);
  endtask

  // Polls STATUS until the masked bits read as wanted. A hang ends at the cycle bound.
  task automatic wait_status(input [31:0] mask, input [31:0] want, output [31:0] status);
    apb_read(RegStatus, status);
    while ((status & mask) !== want) apb_read(RegStatus, status);
  endtask

  // AXI: every write burst is sent back to back, then the B responses are counted

  task automatic axi_write_file(input string name);
    integer file;
    integer beats;
    integer beat;
    integer waited;
    logic [31:0] address;
    logic [63:0] data;
    logic [ 7:0] strobe;
    logic [ 7:0] strobes [MaxBeats];

    file = $fopen(name, "r");
    if (file == 0) begin
      error("cannot read the AXI write vectors");
      return;
    end
    while ($fscanf(file, "%h %h\n", address, beats) == 2) begin
      for (beat = 0; beat < beats; beat = beat + 1) begin
        if ($fscanf(file, "%h %h\n", data, strobe) != 2) error("short AXI write burst");
        beat_data[beat] = data;
        strobes[beat] = strobe;
      end

      awid = bursts_written[3:0];
      awaddr = address;
      awlen = beats - 1;
      awvalid = 1'b1;
      beat = 0;
      wdata = beat_data[0];
      wstrb = strobes[0];
      wlast = beats == 1;
      wvalid = 1'b1;
      waited = 0;
      while (beat < beats && waited < WaitLimit) begin
        tick();
        waited = waited + 1;
        if (awvalid && s_awready === 1'b1) awvalid = 1'b0;
        if (wvalid && s_wready === 1'b1) begin
          beat = beat + 1;
          wdata = beat_data[beat%MaxBeats];
          wstrb = strobes[beat%MaxBeats];
          wlast = beat == beats - 1;
          wvalid = beat < beats;
        end
      end
      if (beat < beats || awvalid) error("AXI write burst stalled");
      awvalid = 1'b0;
      wvalid = 1'b0;
      bursts_written = bursts_written + 1;
    end
    $fclose(file);

    waited = 0;
    while (responses < bursts_written && waited < WaitLimit) begin
      tick();
      waited = waited + 1;
    end
    check("B responses", bursts_written, responses);
  endtask

  // One read burst at a time, every beat compared where its mask is set
  task automatic axi_read_file(input string name);
    integer file;
    integer beats;
    integer beat;
    integer bursts;
    integer waited;
    integer mismatches;
    logic [31:0] address;
    logic [63:0] data;
    logic [63:0] mask;

    file = $fopen(name, "r");
    if (file == 0) begin
      error("cannot read the AXI read vectors");
      return;
    end
    bursts = 0;
    mismatches = 0;
    rready = 1'b1;
    while ($fscanf(file, "%h %h\n", address, beats) == 2) begin
      for (beat = 0; beat < beats; beat = beat + 1) begin
        if ($fscanf(file, "%h %h\n", data, mask) != 2) error("short AXI read burst");
        beat_data[beat] = data;
        beat_mask[beat] = mask;
      end

      arid = bursts[3:0];
      araddr = address;
      arlen = beats - 1;
      arvalid = 1'b1;
      beat = 0;
      waited = 0;
      while (beat < beats && waited < WaitLimit) begin
        tick();
        waited = waited + 1;
        if (arvalid && s_arready === 1'b1) arvalid = 1'b0;
        if (s_rvalid === 1'b1) begin
          check("RRESP", 0, {30'd0, s_rresp});
          check("RID", bursts % 16, {28'd0, s_rid});
          check("RLAST", beat == beats - 1, {31'd0, s_rlast});
          if ((s_rdata & beat_mask[beat]) !== beat_data[beat]) begin
            mismatches = mismatches + 1;
            if (mismatches <= 8) begin
              $display("ERROR cycle %0d: TCM beat at 0x%05h expected 0x%016h actual 0x%016h mask 0x%016h",
                       cycle, address + 8 * beat, beat_data[beat], s_rdata, beat_mask[beat]);
            end
          end
          beat = beat + 1;
        end
      end
      if (beat < beats) error("AXI read burst stalled");
      arvalid = 1'b0;
      bursts = bursts + 1;
    end
    $fclose(file);
    rready = 1'b0;
    errors = errors + mismatches;
    if (mismatches > 0) $display("ERROR %0d TCM beats differ from the model", mismatches);
  endtask

  // Program and expected values from gate_vectors

  task automatic read_vectors;
    integer file;
    logic [63:0] instr;
    logic [31:0] scalar0;
    logic [31:0] scalar1;
    logic [31:0] count;
    logic [31:0] value;
    logic [11:0] address;
    logic [8*16-1:0] register;
    logic flags_known;

    file = $fopen({vectors, "/commands.txt"}, "r");
    if (file == 0) error("cannot read commands.txt");
    commands = 0;
    while (file != 0 && $fscanf(file, "%h %h %h %h\n", instr, scalar0, scalar1, count) == 4) begin
      command_instr[commands] = instr;
      command_scalar0[commands] = scalar0;
      command_scalar1[commands] = scalar1;
      command_results[commands] = count;
      commands = commands + 1;
    end
    if (file != 0) $fclose(file);
    if (commands == 0) error("no commands");

    file = $fopen({vectors, "/results.txt"}, "r");
    if (file == 0) error("cannot read results.txt");
    results_expected = 0;
    while (file != 0 && $fscanf(file, "%h\n", value) == 1) begin
      expected_results[results_expected] = value;
      results_expected = results_expected + 1;
    end
    if (file != 0) $fclose(file);

    file = $fopen({vectors, "/apb_read.txt"}, "r");
    if (file == 0) error("cannot read apb_read.txt");
    flags_known = 1'b0;
    while (file != 0 && $fscanf(file, "%h %h %s\n", address, value, register) == 3) begin
      if (address == RegFlags) begin
        expected_flags = value;
        flags_known = 1'b1;
      end
    end
    if (file != 0) $fclose(file);
    if (!flags_known) error("no FLAGS in apb_read.txt");
  endtask

  task automatic check_registers(input string name);
    integer file;
    logic [11:0] address;
    logic [31:0] value;
    logic [8*16-1:0] register;
    integer checked;

    file = $fopen(name, "r");
    if (file == 0) begin
      error("cannot read apb_read.txt");
      return;
    end
    checked = 0;
    while ($fscanf(file, "%h %h %s\n", address, value, register) == 3) begin
      apb_expect(register, address, 32'hFFFFFFFF, value);
      checked = checked + 1;
    end
    $fclose(file);
    if (checked == 0) error("no registers in apb_read.txt");
  endtask

  // Flow

  // rst_ni falls after time 0, so that the asynchronous clears see an edge in both simulators
  task automatic reset(input integer cycles);
    integer count;
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    for (count = 0; count < cycles; count = count + 1) tick();
    rst_ni = 1'b1;
    tick();
    tick();
  endtask

  task automatic check_reset_state;
    integer level;
    integer offset;
    apb_expect("ERROR after reset", RegError, 32'hFFFFFFFF, 0);
    apb_expect("FLAGS after reset", RegFlags, 32'hFFFFFFFF, 0);
    apb_expect("IRQ_EN after reset", RegIrqEn, 32'hFFFFFFFF, 0);
    apb_expect("MODE after reset", RegMode, 32'hFFFFFFFF, ModeReset);
    for (level = 0; level < 3; level = level + 1) begin
      apb_expect("LOOPn.active after reset", RegLoop0 + 12 * level, 32'h10000, 0);
    end
    apb_expect("FILL after reset", RegFill, 32'hFFFFFFFF, 0);
    apb_expect("STATUS.TRAPPED and HALTED after reset", RegStatus, StatusTrapped | StatusHalted, 0);
    apb_expect("TRAP_CAUSE after reset", RegTrapCause, 32'hFFFFFFFF, 0);
    apb_expect("TRAP_POS after reset", RegTrapPos, 32'hFFFFFFFF, 0);
    apb_expect("TRAP_SCALAR after reset", RegTrapScalar, 32'hFFFFFFFF, 0);
    for (offset = 0; offset < 12 * 8; offset = offset + 4) begin
      apb_expect("An word after reset", RegAreg0 + offset, 32'hFFFFFFFF, 0);
    end
  endtask

  task automatic run_fir;
    logic [31:0] id;
    logic [31:0] mode;
    logic [31:0] status;
    logic [31:0] flags;
    logic [31:0] error_bits;
    logic [31:0] cycles;
    logic [31:0] mac_groups;
    integer start;

    read_vectors();
    reset(5);
    checking = 1'b1;
    check_reset_state();

    apb_read(RegId, id);
    check("ID", IdValue, id);
    slots = id[7:0] != 0 ? id[7:0] : 8;
    apb_write(RegIrqEn, 32'hF, 4'h1, 1'b1);
    apb_expect("IRQ_EN after a refused write", RegIrqEn, 32'hFFFFFFFF, 0);
    apb_write(RegMode, ModeReset, 4'hF, 1'b0);
    apb_expect("MODE", RegMode, 32'hFFFFFFFF, ModeReset);

    // Image in, then the commands behind a counter clear
    start = cycle;
    axi_write_file({vectors, "/axi_write.txt"});
    $display("image written over AXI in %0d cycles", cycle - start);
    apb_write(RegCountCtrl, 32'h2, 4'hF, 1'b0);
    start = cycle;
    sending = 1'b1;
    while (next_command < commands && cycle - start <= WaitLimit) tick();
    if (next_command < commands) error("commands not taken");

    // MODE and FLAGS refuse APB writes while the kernel runs
    apb_read(RegStatus, status);
    if (status & StatusBusy) begin
      apb_read(RegMode, mode);
      apb_write(RegMode, 32'h8, 4'hF, 1'b1);
      apb_expect("MODE after a refused write", RegMode, 32'hFFFFFFFF, mode);
      apb_write(RegFlags, 32'h1F, 4'hF, 1'b1);
    end else begin
      $display("kernel already idle when the last command was taken, refused writes not tried");
    end

    // FLAGS in the access right after the first STATUS read that shows IDLE
    wait_status(StatusIdle, StatusIdle, status);
    apb_read(RegFlags, flags);
    apb_write(RegCountCtrl, 32'h1, 4'hF, 1'b0);
    wait_status(StatusBusy | StatusIdle | StatusQuiescent, StatusIdle | StatusQuiescent, status);
    $display("kernel idle at cycle %0d, %0d cycles after the counters were cleared", cycle,
             cycle - start);
    repeat (64) tick();
    check("results", results_expected, results_received);

    // Output words over AXI and the committed registers over APB
    axi_read_file({vectors, "/axi_read.txt"});
    check_registers({vectors, "/apb_read.txt"});
    apb_read(RegError, error_bits);
    check("FLAGS in the access after STATUS.IDLE", expected_flags, flags);
    apb_expect("IRQ_STATUS", RegIrqStatus, 32'hFFFFFFFF,
               (error_bits != 0 ? IrqError : 0) | IrqIdle);

    apb_read(RegCount0, cycles);
    apb_read(RegCount1, mac_groups);
    $display("fir_q31 Q31 MAC utilization %0d.%0d%% (COUNT1 %0d of COUNT0 %0d)",
             mac_groups * 100 / (cycles == 0 ? 1 : cycles),
             mac_groups * 1000 / (cycles == 0 ? 1 : cycles) % 10, mac_groups, cycles);
  endtask

  // Reset from an unknown state: every control output low while rst_ni is low, and known from
  // the end of the internal reset on
  task automatic run_reset;
    integer count;
    integer index;
    rst_ni = 1'bx;
    #1 rst_ni = 1'b0;
    for (count = 0; count < 4; count = count + 1) begin
      tick();
      for (index = 0; index < ControlOutputs; index = index + 1) begin
        if (control[index] !== 1'b0) begin
          error({control_name(index), " not low while rst_ni is low"});
        end
      end
    end
    rst_ni = 1'b1;
    tick();
    tick();
    checking = 1'b1;
    repeat (32) tick();
    for (index = 0; index < ControlOutputs; index = index + 1) begin
      if (x_seen[index]) begin
        $display("%0s unknown after the internal reset, unknown flops and macros in its cone:",
                 control_name(index));
        report_cone(index);
      end else begin
        $display("%0s known (%b)", control_name(index), control[index]);
      end
    end

    // Unknown bits in the data outputs, which need no reset, show that the run started from X
    $display("unknown data output bits: res_data_o %0d of 32, prdata_o %0d of 32, s_axi_rdata_o %0d of 64",
             unknown_bits(res_data), unknown_bits(prdata), unknown_bits(rdata));
  endtask

  function automatic integer unknown_bits(input [63:0] value);
    integer bit_index;
    unknown_bits = 0;
    for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) unknown_bits = unknown_bits + 1;
    end
  endfunction

  task automatic finish;
    $display("tb_gate: %0d cycles", cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  endtask

  initial begin
    string mode;
    clk = 1'b0;
    cmd_valid = 1'b0;
    cmd_instr = '0;
    cmd_scalar0 = '0;
    cmd_scalar1 = '0;
    res_ready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    wvalid = 1'b0;
    bready = 1'b1;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arvalid = 1'b0;
    rready = 1'b0;

    cycle = 0;
    errors = 0;
    checking = 1'b0;
    x_seen = '0;
    commands = 0;
    next_command = 0;
    offered = 1'b0;
    sending = 1'b0;
    slots = 8;
    outstanding = 0;
    results_expected = 0;
    results_received = 0;
    bursts_written = 0;
    responses = 0;

    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4000000;
    if (!$value$plusargs("progress=%d", progress)) progress = 0;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    if (!$value$plusargs("mode=%s", mode)) mode = "fir";

    if (mode == "reset") begin
      run_reset();
    end else if (mode == "fir") begin
      run_fir();
    end else begin
      error("unknown +mode, fir or reset");
    end
    finish();
  end

endmodule
