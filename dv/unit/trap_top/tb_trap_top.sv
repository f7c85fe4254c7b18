// Smoke test of trap taking at the top level: a protection fault and its
// resume, an interrupt in a loop, a halt, interrupts at a VMVS behind a
// reduction and an abort, with the trap record and the final TCM checked
// against values worked out from the specification
module tb_trap_top;
  import nvp_pkg::*;

  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqEn = 12'h014;
  localparam logic [11:0] RegIrqStatus = 12'h018;
  localparam logic [11:0] RegTrapCause = 12'h030;
  localparam logic [11:0] RegTrapPos = 12'h034;
  localparam logic [11:0] RegTrapScalar = 12'h038;
  localparam logic [11:0] RegLoop0 = 12'h040;
  localparam logic [11:0] RegFill = 12'h064;
  localparam logic [11:0] RegArea0 = 12'h100;
  localparam logic [11:0] RegProt0 = 12'h200;

  localparam logic [31:0] StatusBusy = 32'h01;
  localparam logic [31:0] StatusIdle = 32'h02;
  localparam logic [31:0] StatusTrapped = 32'h04;
  localparam logic [31:0] StatusHalted = 32'h08;
  localparam logic [31:0] StatusQuiescent = 32'h10;

  logic clk;
  logic rst_n;
  logic cmd_valid;
  logic cmd_ready;
  logic [63:0] cmd_instr;
  logic [31:0] cmd_scalar0;
  logic [31:0] cmd_scalar1;
  logic res_valid;
  logic res_ready;
  logic [31:0] res_data;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic irq_req;

  nvp_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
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
      .pstrb_i        (4'hF),
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .s_axi_awid_i   ('0),
      .s_axi_awaddr_i ('0),
      .s_axi_awlen_i  ('0),
      .s_axi_awsize_i ('0),
      .s_axi_awburst_i('0),
      .s_axi_awlock_i (1'b0),
      .s_axi_awcache_i('0),
      .s_axi_awprot_i ('0),
      .s_axi_awqos_i  ('0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(),
      .s_axi_wdata_i  ('0),
      .s_axi_wstrb_i  ('0),
      .s_axi_wlast_i  (1'b0),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (),
      .s_axi_bid_o    (),
      .s_axi_bresp_o  (),
      .s_axi_bvalid_o (),
      .s_axi_bready_i (1'b0),
      .s_axi_arid_i   ('0),
      .s_axi_araddr_i ('0),
      .s_axi_arlen_i  ('0),
      .s_axi_arsize_i ('0),
      .s_axi_arburst_i('0),
      .s_axi_arlock_i (1'b0),
      .s_axi_arcache_i('0),
      .s_axi_arprot_i ('0),
      .s_axi_arqos_i  ('0),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(),
      .s_axi_rid_o    (),
      .s_axi_rdata_o  (),
      .s_axi_rresp_o  (),
      .s_axi_rlast_o  (),
      .s_axi_rvalid_o (),
      .s_axi_rready_i (1'b0),
      .irq_o          (irq),
      .irq_req_i      (irq_req)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  logic [31:0] results[$];

  task automatic fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  // TCM backdoor, word w in bank w mod 16, row w / 16
  task automatic tcm_write(int unsigned word, logic [31:0] value);
    int unsigned row;
    row = word / 16;
    case ((word % 16) * 2 + row / 1024)
      0: u_dut.u_tcm.g_bank[0].g_macro[0].u_ram.mem_q[row % 1024] = value;
      1: u_dut.u_tcm.g_bank[0].g_macro[1].u_ram.mem_q[row % 1024] = value;
      2: u_dut.u_tcm.g_bank[1].g_macro[0].u_ram.mem_q[row % 1024] = value;
      3: u_dut.u_tcm.g_bank[1].g_macro[1].u_ram.mem_q[row % 1024] = value;
      4: u_dut.u_tcm.g_bank[2].g_macro[0].u_ram.mem_q[row % 1024] = value;
      5: u_dut.u_tcm.g_bank[2].g_macro[1].u_ram.mem_q[row % 1024] = value;
      6: u_dut.u_tcm.g_bank[3].g_macro[0].u_ram.mem_q[row % 1024] = value;
      7: u_dut.u_tcm.g_bank[3].g_macro[1].u_ram.mem_q[row % 1024] = value;
      8: u_dut.u_tcm.g_bank[4].g_macro[0].u_ram.mem_q[row % 1024] = value;
      9: u_dut.u_tcm.g_bank[4].g_macro[1].u_ram.mem_q[row % 1024] = value;
      10: u_dut.u_tcm.g_bank[5].g_macro[0].u_ram.mem_q[row % 1024] = value;
      11: u_dut.u_tcm.g_bank[5].g_macro[1].u_ram.mem_q[row % 1024] = value;
      12: u_dut.u_tcm.g_bank[6].g_macro[0].u_ram.mem_q[row % 1024] = value;
      13: u_dut.u_tcm.g_bank[6].g_macro[1].u_ram.mem_q[row % 1024] = value;
      14: u_dut.u_tcm.g_bank[7].g_macro[0].u_ram.mem_q[row % 1024] = value;
      15: u_dut.u_tcm.g_bank[7].g_macro[1].u_ram.mem_q[row % 1024] = value;
      16: u_dut.u_tcm.g_bank[8].g_macro[0].u_ram.mem_q[row % 1024] = value;
      17: u_dut.u_tcm.g_bank[8].g_macro[1].u_ram.mem_q[row % 1024] = value;
      18: u_dut.u_tcm.g_bank[9].g_macro[0].u_ram.mem_q[row % 1024] = value;
      19: u_dut.u_tcm.g_bank[9].g_macro[1].u_ram.mem_q[row % 1024] = value;
      20: u_dut.u_tcm.g_bank[10].g_macro[0].u_ram.mem_q[row % 1024] = value;
      21: u_dut.u_tcm.g_bank[10].g_macro[1].u_ram.mem_q[row % 1024] = value;
      22: u_dut.u_tcm.g_bank[11].g_macro[0].u_ram.mem_q[row % 1024] = value;
      23: u_dut.u_tcm.g_bank[11].g_macro[1].u_ram.mem_q[row % 1024] = value;
      24: u_dut.u_tcm.g_bank[12].g_macro[0].u_ram.mem_q[row % 1024] = value;
      25: u_dut.u_tcm.g_bank[12].g_macro[1].u_ram.mem_q[row % 1024] = value;
      26: u_dut.u_tcm.g_bank[13].g_macro[0].u_ram.mem_q[row % 1024] = value;
      27: u_dut.u_tcm.g_bank[13].g_macro[1].u_ram.mem_q[row % 1024] = value;
      28: u_dut.u_tcm.g_bank[14].g_macro[0].u_ram.mem_q[row % 1024] = value;
      29: u_dut.u_tcm.g_bank[14].g_macro[1].u_ram.mem_q[row % 1024] = value;
      30: u_dut.u_tcm.g_bank[15].g_macro[0].u_ram.mem_q[row % 1024] = value;
      31: u_dut.u_tcm.g_bank[15].g_macro[1].u_ram.mem_q[row % 1024] = value;
      default: ;
    endcase
  endtask

  function automatic logic [31:0] tcm_read(int unsigned word);
    int unsigned row;
    row = word / 16;
    case ((word % 16) * 2 + row / 1024)
      0: return u_dut.u_tcm.g_bank[0].g_macro[0].u_ram.mem_q[row % 1024];
      1: return u_dut.u_tcm.g_bank[0].g_macro[1].u_ram.mem_q[row % 1024];
      2: return u_dut.u_tcm.g_bank[1].g_macro[0].u_ram.mem_q[row % 1024];
      3: return u_dut.u_tcm.g_bank[1].g_macro[1].u_ram.mem_q[row % 1024];
      4: return u_dut.u_tcm.g_bank[2].g_macro[0].u_ram.mem_q[row % 1024];
      5: return u_dut.u_tcm.g_bank[2].g_macro[1].u_ram.mem_q[row % 1024];
      6: return u_dut.u_tcm.g_bank[3].g_macro[0].u_ram.mem_q[row % 1024];
      7: return u_dut.u_tcm.g_bank[3].g_macro[1].u_ram.mem_q[row % 1024];
      8: return u_dut.u_tcm.g_bank[4].g_macro[0].u_ram.mem_q[row % 1024];
      9: return u_dut.u_tcm.g_bank[4].g_macro[1].u_ram.mem_q[row % 1024];
      10: return u_dut.u_tcm.g_bank[5].g_macro[0].u_ram.mem_q[row % 1024];
      11: return u_dut.u_tcm.g_bank[5].g_macro[1].u_ram.mem_q[row % 1024];
      12: return u_dut.u_tcm.g_bank[6].g_macro[0].u_ram.mem_q[row % 1024];
      13: return u_dut.u_tcm.g_bank[6].g_macro[1].u_ram.mem_q[row % 1024];
      14: return u_dut.u_tcm.g_bank[7].g_macro[0].u_ram.mem_q[row % 1024];
      15: return u_dut.u_tcm.g_bank[7].g_macro[1].u_ram.mem_q[row % 1024];
      16: return u_dut.u_tcm.g_bank[8].g_macro[0].u_ram.mem_q[row % 1024];
      17: return u_dut.u_tcm.g_bank[8].g_macro[1].u_ram.mem_q[row % 1024];
      18: return u_dut.u_tcm.g_bank[9].g_macro[0].u_ram.mem_q[row % 1024];
      19: return u_dut.u_tcm.g_bank[9].g_macro[1].u_ram.mem_q[row % 1024];
      20: return u_dut.u_tcm.g_bank[10].g_macro[0].u_ram.mem_q[row % 1024];
      21: return u_dut.u_tcm.g_bank[10].g_macro[1].u_ram.mem_q[row % 1024];
      22: return u_dut.u_tcm.g_bank[11].g_macro[0].u_ram.mem_q[row % 1024];
      23: return u_dut.u_tcm.g_bank[11].g_macro[1].u_ram.mem_q[row % 1024];
      24: return u_dut.u_tcm.g_bank[12].g_macro[0].u_ram.mem_q[row % 1024];
      25: return u_dut.u_tcm.g_bank[12].g_macro[1].u_ram.mem_q[row % 1024];
      26: return u_dut.u_tcm.g_bank[13].g_macro[0].u_ram.mem_q[row % 1024];
      27: return u_dut.u_tcm.g_bank[13].g_macro[1].u_ram.mem_q[row % 1024];
      28: return u_dut.u_tcm.g_bank[14].g_macro[0].u_ram.mem_q[row % 1024];
      29: return u_dut.u_tcm.g_bank[14].g_macro[1].u_ram.mem_q[row % 1024];
      30: return u_dut.u_tcm.g_bank[15].g_macro[0].u_ram.mem_q[row % 1024];
      31: return u_dut.u_tcm.g_bank[15].g_macro[1].u_ram.mem_q[row % 1024];
      default: return '0;
    endcase
  endfunction

  // Instruction words
  function automatic logic [63:0] encode(int unit, int func, int vd = 0, int vs1 = 0, int ar = 0,
                                         bit postmod = 0, int imm = 0, int amode = 0);
    logic [63:0] word;
    word = '0;
    word[63:61] = 3'(unit);
    word[60:56] = 5'(func);
    word[55:51] = 5'(vd);
    word[50:46] = 5'(vs1);
    word[35:33] = 3'(ar);
    word[22] = postmod;
    word[13:12] = 2'(amode);
    word[6:0] = 7'(imm);
    return word;
  endfunction

  int unsigned sent;

  task automatic send(logic [63:0] instr, logic [31:0] s0 = 0, logic [31:0] s1 = 0);
    sent++;
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd_instr = instr;
    cmd_scalar0 = s0;
    cmd_scalar1 = s1;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  task automatic seta(int ar, logic [31:0] addr);
    send(encode(0, 4, 0, 0, ar), addr);
  endtask

  task automatic vld(int vd, int ar, int step = 0);
    send(encode(5, 0, vd, 0, ar, step != 0), 0, step);
  endtask

  task automatic vst_strided(int vs1, int ar, int stride);
    send(encode(5, 1, 0, vs1, ar, 0, 0, 1), stride);
  endtask

  task automatic vld_strided(int vd, int ar, int stride);
    send(encode(5, 0, vd, 0, ar, 0, 0, 1), stride);
  endtask

  task automatic nop();
    send(encode(0, 0));
  endtask

  task automatic vst(int vs1, int ar, int step = 0);
    send(encode(5, 1, 0, vs1, ar, step != 0), 0, step);
  endtask

  task automatic vadd(int vd, int vs1, int vs2);
    logic [63:0] word;
    word = encode(1, 8, vd, vs1);
    word[45:41] = 5'(vs2);
    send(word);
  endtask

  task automatic ret(logic [31:0] value);
    send(encode(0, 7), value);
  endtask

  task automatic loop(int count, int body);
    send(encode(0, 1, 0, 0, 0, 0, body), count);
  endtask

  // Commands offered back to back, so that each is accepted in the cycle
  // after the one before while cmd_ready_o stays high
  task automatic send_burst(logic [63:0] words[$], logic [31:0] scalars[$]);
    @(negedge clk);
    foreach (words[k]) begin
      sent++;
      cmd_valid = 1'b1;
      cmd_instr = words[k];
      cmd_scalar0 = scalars[k];
      cmd_scalar1 = '0;
      do @(posedge clk); while (!cmd_ready);
      @(negedge clk);
    end
    cmd_valid = 1'b0;
  endtask

  // APB
  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pslverr) fail($sformatf("write to %h refused", addr));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    #1;
    data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    apb_read(addr, data);
    if (data !== value) fail($sformatf("%s: %h, expected %h", what, data, value));
  endtask

  task automatic wait_status(logic [31:0] mask, logic [31:0] value, string what);
    logic [31:0] data;
    for (int k = 0; k < 2000; k++) begin
      apb_read(RegStatus, data);
      if ((data & mask) == value) return;
    end
    fail($sformatf("timeout waiting for %s, STATUS %h", what, data));
    $display("issue busy %b lsu quiet %b mac busy %b loop busy %b trap state %0d window %0d..%0d",
             u_dut.issue_busy, u_dut.lsu_quiet, u_dut.mac_busy, u_dut.loop_busy,
             u_dut.u_trap.u_ctrl.state_q, u_dut.u_issue.head_q, u_dut.u_issue.tail_q);
    $display("lsu agen %b check %0d sbuf %b bankq %b return %b done %b, disp valid %b ready %b",
             u_dut.u_lsu.gen_empty, u_dut.u_lsu.chk_count, u_dut.u_lsu.sbuf_empty,
             u_dut.u_lsu.queues_empty, u_dut.u_lsu.return_empty, u_dut.u_lsu.done_empty,
             u_dut.disp_valid, u_dut.disp_ready);
    $display("rdreq lsu %b space %b started %b horizon %b tag %0d cleared %b",
             u_dut.rdreq[4].valid, u_dut.lsu_space, u_dut.rd_started, u_dut.horizon.valid,
             u_dut.horizon.tag, u_dut.horizon.cleared);
  endtask

  // Results are always taken
  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) results.push_back(res_data);
  end

  task automatic expect_result(logic [31:0] value);
    for (int k = 0; k < 1000 && results.size() == 0; k++) @(posedge clk);
    if (results.size() == 0) fail($sformatf("no result, expected %h", value));
    else begin
      logic [31:0] got;
      got = results.pop_front();
      if (got !== value) fail($sformatf("result %h, expected %h", got, value));
    end
  endtask

  // Scenario 1: a load faults at element 20 on a one-word region, the handler
  // lifts the region and resumes, and the store after it copies all 64 words
  task automatic protection_and_resume();
    logic [31:0] data;
    for (int i = 0; i < 64; i++) begin
      tcm_write(32'h1000 / 4 + i, 100 + i);
      tcm_write(32'h2000 / 4 + i, 32'hDEAD_0000 + i);
    end
    apb_write(RegProt0 + 0, 32'h1050);
    apb_write(RegProt0 + 4, 32'h1054);
    apb_write(RegProt0 + 8, 32'h3);
    apb_write(RegIrqEn, 32'h3);
    seta(0, 32'h1000);
    vld(1, 0);
    seta(1, 32'h2000);
    vst(1, 1);
    ret(32'h55);
    wait_status(StatusTrapped, StatusTrapped, "protection trap");
    if (!irq) fail("irq_o low with IRQ_EN.TRAP set");
    wait_status(StatusQuiescent, StatusQuiescent, "quiescent after the trap");
    // cause 1, region detail, element 20; the load sits in FIFO slot 1
    expect_reg(RegTrapCause, 32'h0000_1431, "TRAP_CAUSE");
    expect_reg(RegTrapPos, 32'h0000_0100, "TRAP_POS");
    expect_reg(RegTrapScalar, 32'h0, "TRAP_SCALAR");
    expect_reg(RegArea0, 32'h1000, "A0 while trapped");
    expect_reg(RegArea0 + 12, 32'h0, "A1 while trapped");
    for (int i = 0; i < 64; i++) begin
      if (tcm_read(32'h2000 / 4 + i) !== 32'hDEAD_0000 + i) fail("store ran before the resume");
    end
    if (results.size() != 0) fail("result of a squashed RET");
    // the lanes below element 20 of v1 were loaded before the trap and are
    // not loaded again, so the copy after the resume checks them too
    apb_write(RegProt0 + 8, 32'h0);
    apb_write(RegIrqStatus, 32'h1);
    if (irq) fail("irq_o still high after IRQ_STATUS.TRAP was cleared");
    apb_write(RegCtrl, 32'h2);
    expect_result(32'h55);
    wait_status(StatusIdle, StatusIdle, "idle after the resume");
    for (int i = 0; i < 64; i++) begin
      if (tcm_read(32'h2000 / 4 + i) !== 100 + i) begin
        fail($sformatf("word %0d after resume: %h", i, tcm_read(32'h2000 / 4 + i)));
      end
    end
    expect_reg(RegArea0 + 12, 32'h2000, "A1 after the resume");
  endtask

  // Scenario 2: an interrupt in the middle of a loop of copies
  task automatic interrupt_in_loop();
    logic [31:0] data;
    for (int i = 0; i < 256; i++) tcm_write(32'h4000 / 4 + i, 0);
    seta(0, 32'h1000);
    seta(3, 32'h4000);
    loop(4, 2);
    vld(2, 0);
    vst(2, 3, 256);
    ret(32'h66);
    repeat (20) @(posedge clk);
    irq_req = 1'b1;
    wait_status(StatusTrapped, StatusTrapped, "interrupt trap");
    apb_read(RegTrapCause, data);
    if (data[2:0] != 3'd4) fail($sformatf("interrupt cause %0d", data[2:0]));
    if (data[13:8] % 8 != 0) fail("interrupt element not at a group");
    irq_req = 1'b0;
    wait_status(StatusQuiescent, StatusQuiescent, "quiescent after the interrupt");
    apb_write(RegIrqStatus, 32'hF);
    apb_write(RegCtrl, 32'h2);
    expect_result(32'h66);
    wait_status(StatusIdle, StatusIdle, "idle after the loop");
    for (int i = 0; i < 256; i++) begin
      if (tcm_read(32'h4000 / 4 + i) !== 100 + (i % 64)) begin
        fail($sformatf("loop copy word %0d: %h", i, tcm_read(32'h4000 / 4 + i)));
      end
    end
    expect_reg(RegArea0 + 36, 32'h4400, "A3 after the loop");
  endtask

  // Scenario 3: a halt in the same loop, then resume
  task automatic halt_in_loop();
    logic [31:0] data;
    for (int i = 0; i < 256; i++) tcm_write(32'h4000 / 4 + i, 0);
    seta(3, 32'h4000);
    loop(4, 2);
    vld(2, 0);
    vst(2, 3, 256);
    apb_write(RegCtrl, 32'h1);
    wait_status(StatusHalted | StatusTrapped, StatusHalted, "halt");
    apb_read(RegIrqStatus, data);
    if (data[1:0] != 2'b10) fail($sformatf("IRQ_STATUS after the halt: %h", data));
    wait_status(StatusQuiescent, StatusQuiescent, "quiescent after the halt");
    apb_write(RegIrqStatus, 32'hF);
    apb_write(RegCtrl, 32'h2);
    wait_status(StatusIdle, StatusIdle, "idle after the halted loop");
    for (int i = 0; i < 256; i++) begin
      if (tcm_read(32'h4000 / 4 + i) !== 100 + (i % 64)) fail("copy after the halt");
    end
  endtask

  // Scenario 5: a load faults in the last pass of a loop whose next
  // outermost loop waits behind it, and the resume goes back into the first
  // body (design review R1)
  task automatic fault_in_last_pass();
    logic [31:0] data;
    int unsigned loop8_slot;
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < 64; i++) begin
        tcm_write((32'h8000 + 256 * k) / 4 + i, 32'h8000_0000 + 256 * k + i);
        tcm_write((32'h9000 + 256 * k) / 4 + i, 0);
      end
    end
    for (int i = 0; i < 64 * 11; i++) tcm_write(32'h7000 / 4 + i, 0);
    apb_write(RegProt0 + 0, 32'h8250);
    apb_write(RegProt0 + 4, 32'h8254);
    apb_write(RegProt0 + 8, 32'h3);
    results.delete();
    seta(5, 32'h7000);
    seta(6, 32'h8000);
    seta(7, 32'h9000);
    loop(3, 4);
    vst(1, 5, 256);
    vld(4, 6, 256);
    vst(4, 7, 256);
    ret(32'h100);
    loop8_slot = sent % 16;
    loop(8, 4);
    vst(1, 5, 256);
    ret(32'h200);
    nop();
    nop();
    wait_status(StatusTrapped, StatusTrapped, "fault in the last pass");
    wait_status(StatusQuiescent, StatusQuiescent, "quiescent in the loop");
    expect_reg(RegTrapCause, 32'h0000_1431, "TRAP_CAUSE in the loop");
    expect_reg(RegTrapPos, 32'h0001_0001 | (loop8_slot << 8), "TRAP_POS in the loop");
    expect_reg(RegLoop0, 32'h0001_0001, "LOOP0 at the fault");
    expect_reg(RegArea0 + 72, 32'h8200, "A6 at the fault");
    apb_write(RegProt0 + 8, 32'h0);
    apb_write(RegIrqStatus, 32'hF);
    apb_write(RegCtrl, 32'h2);
    for (int k = 0; k < 3; k++) expect_result(32'h100);
    for (int k = 0; k < 8; k++) expect_result(32'h200);
    wait_status(StatusIdle, StatusIdle, "idle after the loops");
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < 64; i++) begin
        if (tcm_read((32'h9000 + 256 * k) / 4 + i) !== 32'h8000_0000 + 256 * k + i) begin
          fail($sformatf("copy %0d word %0d", k, i));
        end
      end
    end
    for (int i = 0; i < 64 * 11; i++) begin
      if (tcm_read(32'h7000 / 4 + i) !== 100 + (i % 64)) fail($sformatf("store word %0d", i));
    end
    expect_reg(RegArea0 + 60, 32'h7B00, "A5 after the loops");
  endtask

  // Scenario 6: four stores of 64 words to one bank, a load behind them and
  // an interrupt; entry must not wait for the stores to land (R4). The
  // assertion EntryBounded in nvp_trap_ctrl checks the 32 cycles.
  task automatic interrupt_behind_slow_stores();
    logic [31:0] data;
    for (int i = 0; i < 64; i++) tcm_write((32'h6000 + 64 * i) / 4, 0);
    seta(4, 32'h6000);
    for (int k = 0; k < 4; k++) vst_strided(1, 4, 64);
    vld(3, 4);
    ret(32'h33);
    repeat (30) @(posedge clk);
    irq_req = 1'b1;
    wait_status(StatusTrapped, StatusTrapped, "interrupt behind slow stores");
    irq_req = 1'b0;
    wait_status(StatusQuiescent, StatusQuiescent, "quiescent behind slow stores");
    apb_write(RegIrqStatus, 32'hF);
    apb_write(RegCtrl, 32'h2);
    expect_result(32'h33);
    wait_status(StatusIdle, StatusIdle, "idle after the slow stores");
    for (int i = 0; i < 64; i++) begin
      if (tcm_read((32'h6000 + 64 * i) / 4) !== 100 + i) fail($sformatf("strided word %0d", i));
    end
  endtask

  // Scenario 7: an interrupt while the issue window holds a slow strided load
  // and 15 adds waiting for it, all committed. The trap point is the window
  // tail, 16 tags ahead of the load, which must still be ordered as older.
  task automatic interrupt_full_window();
    logic [31:0] data;
    bit full;
    for (int i = 0; i < 64 * 20; i++) tcm_write(32'hA000 / 4 + i, 0);
    seta(0, 32'h1000);
    vld(1, 0);
    seta(4, 32'h6000);
    vld_strided(2, 4, 64);
    fork
      for (int k = 0; k < 20; k++) vadd(3 + k, 1, 2);
      begin
        full = 1'b0;
        for (int k = 0; k < 400 && !full; k++) begin
          @(negedge clk);
          full = u_dut.u_issue.occupancy == 5'(NVP_WINDOW) &&
                 u_dut.u_trap.u_commit.occupancy == '0;
        end
        if (!full) fail("issue window never full with the commit window empty");
        irq_req = 1'b1;
      end
    join
    wait_status(StatusTrapped, StatusTrapped, "interrupt with a full window");
    apb_read(RegTrapCause, data);
    if (data[2:0] != 3'd4) fail($sformatf("full window interrupt cause %0d", data[2:0]));
    irq_req = 1'b0;
    wait_status(StatusQuiescent, StatusQuiescent, "quiescent with a full window");
    apb_write(RegIrqStatus, 32'hF);
    apb_write(RegCtrl, 32'h2);
    seta(1, 32'hA000);
    for (int k = 0; k < 20; k++) vst(3 + k, 1, 256);
    ret(32'h44);
    expect_result(32'h44);
    wait_status(StatusIdle, StatusIdle, "idle after the adds");
    // scenario 6 left 100 + i in every word of the strided load
    for (int i = 0; i < 64 * 20; i++) begin
      if (tcm_read(32'hA000 / 4 + i) !== 2 * (100 + i % 64)) begin
        fail($sformatf("sum %0d word %0d: %h", i / 64, i % 64, tcm_read(32'hA000 / 4 + i)));
      end
    end
  endtask

  // Scenario 8: an interrupt swept over a VMVS that waits in nvp_perm behind
  // a reduction. Every run offers the same sixteen commands back to back and
  // raises irq_req_i one cycle later than the run before, from the first
  // command on. TRAPPED must rise within 32 cycles of detection, and the VMVS
  // must return its element exactly once.
  task automatic interrupt_vmvs_behind_reduction();
    logic [63:0] words[$];
    logic [31:0] scalars[$];
    logic signed [31:0] largest;
    logic [31:0] data;
    int unsigned vmvs_slot;
    int unsigned latency;
    int unsigned worst;
    int unsigned at_vmvs;

    largest = 32'sh8000_0000;
    for (int i = 0; i < 64; i++) begin
      logic signed [31:0] value;
      value = 32'sd977 * ((i * 37) % 64) - 32'sd30000;
      tcm_write(32'hC000 / 4 + i, 32'h600 + i);
      tcm_write(32'hC100 / 4 + i, value);
      tcm_write(32'hC200 / 4 + i, 0);
      if (value > largest) largest = value;
    end
    seta(0, 32'hC000);
    vld(6, 0);
    seta(1, 32'hC100);
    vld(29, 1);
    wait_status(StatusIdle, StatusIdle, "idle before the VMVS sweep");

    // SETVL 64, VREDMAX v15, v29, SETA a6, VMVS v6 element 2 and twelve NOPs
    words = '{encode(0, 2), encode(4, 3, 15, 29), encode(0, 4, 0, 0, 6),
              encode(4, 10, 0, 6, 0, 0, 2)};
    scalars = '{32'd64, 32'd0, 32'hC400, 32'd0};
    repeat (12) begin
      words.push_back(encode(0, 0));
      scalars.push_back(32'd0);
    end

    worst = 0;
    at_vmvs = 0;
    for (int offset = 0; offset < 40; offset++) begin
      // v15 cleared so that the reduction must run again
      seta(2, 32'hC200);
      vld(15, 2);
      wait_status(StatusIdle, StatusIdle, "idle before a VMVS run");
      results.delete();
      vmvs_slot = (sent + 3) % 16;

      fork
        send_burst(words, scalars);
        begin
          @(negedge clk);
          repeat (offset) @(negedge clk);
          irq_req = 1'b1;
          // detection is the cycle after the edge that samples the request
          @(posedge clk);
          latency = 0;
          do begin
            @(posedge clk);
            #1;
            latency++;
          end while (!irq && latency < 200);
        end
      join

      if (latency > 32) begin
        fail($sformatf("request at cycle %0d: TRAPPED %0d cycles after detection", offset,
                       latency));
      end
      if (latency > worst) worst = latency;
      wait_status(StatusTrapped, StatusTrapped, "interrupt in the VMVS sweep");
      wait_status(StatusQuiescent, StatusQuiescent, "quiescent in the VMVS sweep");
      expect_reg(RegTrapCause, 32'h0000_0004, "TRAP_CAUSE in the VMVS sweep");
      expect_reg(RegTrapScalar, 32'h0, "TRAP_SCALAR in the VMVS sweep");
      apb_read(RegTrapPos, data);
      if ((data & ~32'h0000_0F00) != '0) fail($sformatf("TRAP_POS %h in the VMVS sweep", data));
      if (data[11:8] == 4'(vmvs_slot)) begin
        at_vmvs++;
        if (results.size() != 0) fail("result of a VMVS that trapped");
      end

      irq_req = 1'b0;
      apb_write(RegIrqStatus, 32'hF);
      apb_write(RegCtrl, 32'h2);
      wait_status(StatusIdle, StatusIdle, "idle after a VMVS run");
      expect_result(32'h602);
      if (results.size() != 0) fail($sformatf("request at cycle %0d: extra results", offset));
      expect_reg(RegArea0 + 72, 32'hC400, "A6 after a VMVS run");
      seta(3, 32'hC300);
      vst(15, 3);
      wait_status(StatusIdle, StatusIdle, "idle after the store of v15");
      for (int i = 0; i < 64; i++) begin
        if (tcm_read(32'hC300 / 4 + i) !== largest) begin
          fail($sformatf("request at cycle %0d: v15[%0d] %h, expected %h", offset, i,
                         tcm_read(32'hC300 / 4 + i), largest));
          break;
        end
      end
    end
    if (at_vmvs == 0) fail("no run of the VMVS sweep trapped at the VMVS");
    $display("VMVS sweep: worst entry %0d cycles, %0d of 40 runs trapped at the VMVS", worst,
             at_vmvs);
  endtask

  // Scenario 4: abort a long loop, then run a new command
  task automatic abort_loop();
    logic [31:0] data;
    seta(3, 32'h4000);
    ret(32'h11);
    loop(1000, 2);
    vld(2, 0);
    vst(2, 3);
    ret(32'h22);
    repeat (30) @(posedge clk);
    apb_write(RegCtrl, 32'h4);
    wait_status(StatusIdle, StatusIdle, "idle after the abort");
    apb_read(RegTrapCause, data);
    if (data[2:0] != 3'd6) fail($sformatf("abort cause %0d", data[2:0]));
    expect_reg(RegLoop0, 32'h0, "LOOP0 after the abort");
    expect_reg(RegFill, 32'h0, "FILL after the abort");
    apb_read(RegIrqStatus, data);
    if (data[1:0] != 2'b00) fail("abort set IRQ_STATUS.TRAP or HALT");
    results.delete();
    ret(32'h77);
    expect_result(32'h77);
    if (results.size() != 0) fail("results of aborted commands");
  endtask

  initial begin
    errors = 0;
    sent = 0;
    // an edge on the reset input, so the reset synchronizer starts in reset
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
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
    irq_req = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (4) @(posedge clk);

    protection_and_resume();
    $display("protection and resume: %0d errors", errors);
    interrupt_in_loop();
    $display("interrupt: %0d errors", errors);
    halt_in_loop();
    $display("halt: %0d errors", errors);
    fault_in_last_pass();
    $display("fault in the last pass: %0d errors", errors);
    interrupt_behind_slow_stores();
    $display("interrupt behind slow stores: %0d errors", errors);
    interrupt_full_window();
    $display("interrupt with a full window: %0d errors", errors);
    interrupt_vmvs_behind_reduction();
    $display("interrupt at a VMVS behind a reduction: %0d errors", errors);
    abort_loop();
    $display("abort: %0d errors", errors);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #5_000_000;
    $display("ERROR watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
