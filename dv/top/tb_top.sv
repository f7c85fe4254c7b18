// nvp_top with its ports and the commit, loop, window and MAC probes brought out
module tb_top
  import nvp_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // command port
  input  logic        cmd_valid_i,
  output logic        cmd_ready_o,
  input  logic [63:0] cmd_instr_i,
  input  logic [31:0] cmd_scalar0_i,
  input  logic [31:0] cmd_scalar1_i,

  // scalar result port
  output logic        res_valid_o,
  input  logic        res_ready_i,
  output logic [31:0] res_data_o,

  // APB
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [NVP_APB_ADDR_W-1:0] paddr_i,
  input  logic [31:0]               pwdata_i,
  input  logic [3:0]                pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic [31:0]               prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,

  // AXI4 slave
  input  logic [NVP_AXI_ID_W-1:0]     s_axi_awid_i,
  input  logic [NVP_AXI_ADDR_W-1:0]   s_axi_awaddr_i,
  input  logic [7:0]                  s_axi_awlen_i,
  input  logic [2:0]                  s_axi_awsize_i,
  input  logic [1:0]                  s_axi_awburst_i,
  input  logic                        s_axi_awlock_i,
  input  logic [3:0]                  s_axi_awcache_i,
  input  logic [2:0]                  s_axi_awprot_i,
  input  logic [3:0]                  s_axi_awqos_i,
  input  logic                        s_axi_awvalid_i,
  output logic                        s_axi_awready_o,
  input  logic [NVP_AXI_DATA_W-1:0]   s_axi_wdata_i,
  input  logic [NVP_AXI_DATA_W/8-1:0] s_axi_wstrb_i,
  input  logic                        s_axi_wlast_i,
  input  logic                        s_axi_wvalid_i,
  output logic                        s_axi_wready_o,
  output logic [NVP_AXI_ID_W-1:0]     s_axi_bid_o,
  output logic [1:0]                  s_axi_bresp_o,
  output logic                        s_axi_bvalid_o,
  input  logic                        s_axi_bready_i,
  input  logic [NVP_AXI_ID_W-1:0]     s_axi_arid_i,
  input  logic [NVP_AXI_ADDR_W-1:0]   s_axi_araddr_i,
  input  logic [7:0]                  s_axi_arlen_i,
  input  logic [2:0]                  s_axi_arsize_i,
  input  logic [1:0]                  s_axi_arburst_i,
  input  logic                        s_axi_arlock_i,
  input  logic [3:0]                  s_axi_arcache_i,
  input  logic [2:0]                  s_axi_arprot_i,
  input  logic [3:0]                  s_axi_arqos_i,
  input  logic                        s_axi_arvalid_i,
  output logic                        s_axi_arready_o,
  output logic [NVP_AXI_ID_W-1:0]     s_axi_rid_o,
  output logic [NVP_AXI_DATA_W-1:0]   s_axi_rdata_o,
  output logic [1:0]                  s_axi_rresp_o,
  output logic                        s_axi_rlast_o,
  output logic                        s_axi_rvalid_o,
  input  logic                        s_axi_rready_i,

  // any AXI ready or valid output
  output logic axi_active_o,

  // host interrupts
  output logic irq_o,
  input  logic irq_req_i,

  // commit probe
  output logic                                          commit_valid_o,
  output logic [NVP_TAG_W-1:0]                          commit_tag_o,
  output logic [63:0]                                   commit_instr_o,
  output logic                                          commit_resumed_o,
  output logic [NVP_LOOP_LEVELS-1:0]                    loop_active_o,
  output logic [NVP_LOOP_LEVELS-1:0][NVP_LOOPBUF_W-1:0] loop_start_o,
  output logic [NVP_LOOP_LEVELS-1:0][NVP_LOOPBUF_W-1:0] loop_last_o,
  output logic [NVP_LOOP_LEVELS-1:0][NVP_COUNT_W-1:0]   loop_remaining_o,
  output logic [NVP_LOOPBUF_W:0]                        fill_o,
  output logic                                          filling_o,
  output logic [NVP_AREGS-1:0][31:0]                    areg_addr_o,
  output logic [NVP_AREGS-1:0][31:0]                    areg_base_o,
  output logic [NVP_AREGS-1:0][31:0]                    areg_length_o,
  output logic [31:0]                                   mode_o,

  // dispatch and clear reports, for the detection cycle of faults
  output logic                                     dispatch_valid_o,
  output logic [NVP_TAG_W-1:0]                     dispatch_tag_o,
  output logic [NVP_GROUP_W:0]                     dispatch_groups_o,
  output logic                                     dispatch_may_trap_o,
  output logic [2:0]                               dispatch_unit_o,
  output logic [4:0]                               dispatch_func_o,
  output logic                                     dispatch_trap_enable_o,
  output logic                                     dispatch_rejected_o,
  output logic                                     dispatch_resumed_o,
  output logic [NVP_ELEM_W-1:0]                    dispatch_resume_elem_o,
  output logic [NVP_CPORTS-1:0]                    clear_valid_o,
  output logic [NVP_CPORTS-1:0][NVP_TAG_W-1:0]     clear_tag_o,
  output logic [NVP_CPORTS-1:0][NVP_GROUP_W-1:0]   clear_group_o,
  output logic [NVP_CPORTS-1:0]                    clear_fault_o,
  output logic [NVP_CPORTS-1:0][2:0]               clear_cause_o,
  output logic [NVP_CPORTS-1:0][NVP_LANE_W-1:0]    clear_lane_o,
  output logic                                     squash_valid_o,

  // MAC operand handshake
  output logic       mac_fire_o,
  output logic       mac_q15_o,
  output logic [4:0] mac_func_o
);

  nvp_top u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cmd_valid_i    (cmd_valid_i),
    .cmd_ready_o    (cmd_ready_o),
    .cmd_instr_i    (cmd_instr_i),
    .cmd_scalar0_i  (cmd_scalar0_i),
    .cmd_scalar1_i  (cmd_scalar1_i),
    .res_valid_o    (res_valid_o),
    .res_ready_i    (res_ready_i),
    .res_data_o     (res_data_o),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .s_axi_awid_i   (s_axi_awid_i),
    .s_axi_awaddr_i (s_axi_awaddr_i),
    .s_axi_awlen_i  (s_axi_awlen_i),
    .s_axi_awsize_i (s_axi_awsize_i),
    .s_axi_awburst_i(s_axi_awburst_i),
    .s_axi_awlock_i (s_axi_awlock_i),
    .s_axi_awcache_i(s_axi_awcache_i),
    .s_axi_awprot_i (s_axi_awprot_i),
    .s_axi_awqos_i  (s_axi_awqos_i),
    .s_axi_awvalid_i(s_axi_awvalid_i),
    .s_axi_awready_o(s_axi_awready_o),
    .s_axi_wdata_i  (s_axi_wdata_i),
    .s_axi_wstrb_i  (s_axi_wstrb_i),
    .s_axi_wlast_i  (s_axi_wlast_i),
    .s_axi_wvalid_i (s_axi_wvalid_i),
    .s_axi_wready_o (s_axi_wready_o),
    .s_axi_bid_o    (s_axi_bid_o),
    .s_axi_bresp_o  (s_axi_bresp_o),
    .s_axi_bvalid_o (s_axi_bvalid_o),
    .s_axi_bready_i (s_axi_bready_i),
    .s_axi_arid_i   (s_axi_arid_i),
    .s_axi_araddr_i (s_axi_araddr_i),
    .s_axi_arlen_i  (s_axi_arlen_i),
    .s_axi_arsize_i (s_axi_arsize_i),
    .s_axi_arburst_i(s_axi_arburst_i),
    .s_axi_arlock_i (s_axi_arlock_i),
    .s_axi_arcache_i(s_axi_arcache_i),
    .s_axi_arprot_i (s_axi_arprot_i),
    .s_axi_arqos_i  (s_axi_arqos_i),
    .s_axi_arvalid_i(s_axi_arvalid_i),
    .s_axi_arready_o(s_axi_arready_o),
    .s_axi_rid_o    (s_axi_rid_o),
    .s_axi_rdata_o  (s_axi_rdata_o),
    .s_axi_rresp_o  (s_axi_rresp_o),
    .s_axi_rlast_o  (s_axi_rlast_o),
    .s_axi_rvalid_o (s_axi_rvalid_o),
    .s_axi_rready_i (s_axi_rready_i),
    .irq_o          (irq_o),
    .irq_req_i      (irq_req_i)
  );

  tb_cover u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_valid_i  (cmd_valid_i),
    .cmd_ready_i  (cmd_ready_o),
    .cmd_instr_i  (cmd_instr_i),
    .cmd_scalar0_i(cmd_scalar0_i),
    .res_valid_i  (res_valid_o),
    .res_ready_i  (res_ready_i),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .paddr_i      (paddr_i),
    .pwdata_i     (pwdata_i),
    .prdata_i     (prdata_o),
    .pready_i     (pready_o),
    .pslverr_i    (pslverr_o),
    .awlen_i      (s_axi_awlen_i),
    .awsize_i     (s_axi_awsize_i),
    .awburst_i    (s_axi_awburst_i),
    .awvalid_i    (s_axi_awvalid_i),
    .awready_i    (s_axi_awready_o),
    .wvalid_i     (s_axi_wvalid_i),
    .wready_i     (s_axi_wready_o),
    .bvalid_i     (s_axi_bvalid_o),
    .bready_i     (s_axi_bready_i),
    .arlen_i      (s_axi_arlen_i),
    .arsize_i     (s_axi_arsize_i),
    .arburst_i    (s_axi_arburst_i),
    .arvalid_i    (s_axi_arvalid_i),
    .arready_i    (s_axi_arready_o),
    .rvalid_i     (s_axi_rvalid_o),
    .rready_i     (s_axi_rready_i),
    .irq_i        (irq_o),
    .loop_active_i(loop_active_o)
  );

  assign axi_active_o = s_axi_awready_o | s_axi_wready_o | s_axi_bvalid_o | s_axi_arready_o |
      s_axi_rvalid_o;

  // Committed state
  assign commit_valid_o = u_dut.u_trap.commit_o.valid;
  assign commit_tag_o   = u_dut.u_trap.commit_o.tag;

  // Instruction word of every tag as nvp_issue took it, and whether it was the resumed
  // dispatch. The fields of nvp_uop_t from UNIT to IMM are those of the word. A squashed tag is
  // taken again on its next dispatch, which writes its entry again before it can commit.
  nvp_uop_t    dispatch_uop;
  logic [63:0] tag_instr_q  [2**NVP_TAG_W];
  logic        tag_resumed_q[2**NVP_TAG_W];

  assign dispatch_uop = u_dut.disp.uop;

  always_ff @(posedge clk_i) begin
    if (dispatch_valid_o) begin
      tag_instr_q[dispatch_tag_o] <= {
        dispatch_uop.unit, dispatch_uop.func, dispatch_uop.vd, dispatch_uop.vs1,
        dispatch_uop.vs2, dispatch_uop.vs3, dispatch_uop.ar, dispatch_uop.acc, dispatch_uop.src,
        dispatch_uop.rnd_en, dispatch_uop.rnd, dispatch_uop.sat_en, dispatch_uop.sat,
        dispatch_uop.postmod, dispatch_uop.wb, dispatch_uop.shift, dispatch_uop.q15,
        dispatch_uop.amode, dispatch_uop.circ, dispatch_uop.log2n, dispatch_uop.imm
      };
      tag_resumed_q[dispatch_tag_o] <= dispatch_resumed_o;
    end
  end

  assign commit_instr_o   = tag_instr_q[commit_tag_o];
  assign commit_resumed_o = tag_resumed_q[commit_tag_o];

  for (genvar level = 0; level < NVP_LOOP_LEVELS; level++) begin : g_level
    assign loop_active_o[level]    = u_dut.u_loop.loop_o[level].active;
    assign loop_start_o[level]     = u_dut.u_loop.loop_o[level].start;
    assign loop_last_o[level]      = u_dut.u_loop.loop_o[level].last;
    assign loop_remaining_o[level] = u_dut.u_loop.loop_o[level].remaining;
  end

  for (genvar n = 0; n < NVP_AREGS; n++) begin : g_areg
    assign areg_addr_o[n]   = u_dut.u_loop.areg_o[n].addr;
    assign areg_base_o[n]   = u_dut.u_loop.areg_o[n].base;
    assign areg_length_o[n] = u_dut.u_loop.areg_o[n].length;
  end

  assign fill_o    = u_dut.u_loop.fill_o;
  assign filling_o = u_dut.u_loop.filling_o;
  assign mode_o    = 32'(u_dut.u_loop.mode_o);

  // Dispatch handshake and clear ports as nvp_top connects them. Faults are timed from these,
  // never from inside nvp_trap.
  assign dispatch_valid_o       = u_dut.disp_valid && u_dut.disp_ready;
  assign dispatch_tag_o         = u_dut.dispatched.tag;
  assign dispatch_groups_o      = u_dut.dispatched.groups;
  assign dispatch_may_trap_o    = u_dut.dispatched.may_trap;
  assign dispatch_unit_o        = dispatch_uop.unit;
  assign dispatch_func_o        = dispatch_uop.func;
  assign dispatch_trap_enable_o = u_dut.disp.mode.trap_ovf || u_dut.disp.mode.trap_inv;
  assign dispatch_rejected_o    = u_dut.disp.uop.rejected;
  assign dispatch_resumed_o     = u_dut.disp.resume.resumed;
  assign dispatch_resume_elem_o = u_dut.disp.resume.elem;

  for (genvar port = 0; port < NVP_CPORTS; port++) begin : g_clear
    assign clear_valid_o[port] = u_dut.clear[port].valid;
    assign clear_tag_o[port]   = u_dut.clear[port].tag;
    assign clear_group_o[port] = u_dut.clear[port].group;
    assign clear_fault_o[port] = u_dut.clear[port].fault;
    assign clear_cause_o[port] = u_dut.clear[port].cause;
    assign clear_lane_o[port]  = u_dut.clear[port].lane;
  end

  assign squash_valid_o = u_dut.squash.valid;

  // MAC operand handshake
  assign mac_fire_o = u_dut.u_mac.opnd_valid_i && u_dut.u_mac.opnd_ready_o;
  assign mac_q15_o  = u_dut.u_mac.opnd_grp_i.disp.uop.q15;
  assign mac_func_o = u_dut.u_mac.opnd_grp_i.disp.uop.func;

endmodule
