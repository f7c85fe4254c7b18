// Nyssa-VPU top level
//
// The host feeds instructions through nvp_cmdq, nvp_loop fetches them from the
// command FIFO or the loop buffer, and nvp_issue hands element groups to the
// functional units through the register file. nvp_trap keeps the commit
// horizon that every architectural write waits for.
`include "nvp_assert.svh"

module nvp_top
  import nvp_pkg::*;
#(
    parameter int unsigned Lanes = NVP_LANES,
    parameter int unsigned Regs  = NVP_VREGS
) (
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
    input  logic [              31:0] pwdata_i,
    input  logic [               3:0] pstrb_i,
    input  logic [               2:0] pprot_i,
    output logic [              31:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,

    // AXI4 slave
    input  logic [    NVP_AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [  NVP_AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [                 7:0] s_axi_awlen_i,
    input  logic [                 2:0] s_axi_awsize_i,
    input  logic [                 1:0] s_axi_awburst_i,
    input  logic                        s_axi_awlock_i,
    input  logic [                 3:0] s_axi_awcache_i,
    input  logic [                 2:0] s_axi_awprot_i,
    input  logic [                 3:0] s_axi_awqos_i,
    input  logic                        s_axi_awvalid_i,
    output logic                        s_axi_awready_o,
    input  logic [  NVP_AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [NVP_AXI_DATA_W/8-1:0] s_axi_wstrb_i,
    input  logic                        s_axi_wlast_i,
    input  logic                        s_axi_wvalid_i,
    output logic                        s_axi_wready_o,
    output logic [    NVP_AXI_ID_W-1:0] s_axi_bid_o,
    output logic [                 1:0] s_axi_bresp_o,
    output logic                        s_axi_bvalid_o,
    input  logic                        s_axi_bready_i,
    input  logic [    NVP_AXI_ID_W-1:0] s_axi_arid_i,
    input  logic [  NVP_AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [                 7:0] s_axi_arlen_i,
    input  logic [                 2:0] s_axi_arsize_i,
    input  logic [                 1:0] s_axi_arburst_i,
    input  logic                        s_axi_arlock_i,
    input  logic [                 3:0] s_axi_arcache_i,
    input  logic [                 2:0] s_axi_arprot_i,
    input  logic [                 3:0] s_axi_arqos_i,
    input  logic                        s_axi_arvalid_i,
    output logic                        s_axi_arready_o,
    output logic [    NVP_AXI_ID_W-1:0] s_axi_rid_o,
    output logic [  NVP_AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [                 1:0] s_axi_rresp_o,
    output logic                        s_axi_rlast_o,
    output logic                        s_axi_rvalid_o,
    input  logic                        s_axi_rready_i,

    // host interrupts
    output logic irq_o,
    input  logic irq_req_i
);

  logic                                                                       rst_n;

  // command FIFO and fetch
  logic                                                                       fetch_valid;
  nvp_uop_t                                                                   fetch_uop;
  logic            [      NVP_CMDQ_W-1:0]                                     fetch_slot;
  logic                                                                       fetch_ready;
  logic                                                                       release_entry;

  // result slots
  logic                                                                       result_slot_free;
  logic                                                                       result_alloc;
  logic                                                                       result_wait;
  logic                                                                       result_push;
  logic            [                31:0]                                     result_data;
  logic                                                                       loop_result_push;
  logic            [                31:0]                                     loop_result_data;
  logic                                                                       perm_result_push;
  logic            [                31:0]                                     perm_result_data;

  // dispatch
  logic                                                                       disp_valid;
  nvp_dispatch_t                                                              disp;
  logic                                                                       disp_ready;
  nvp_dispatched_t                                                            dispatched;

  // committed state
  nvp_mode_t                                                                  mode;
  logic                                                                       mode_wr_valid;
  nvp_mode_t                                                                  mode_wr;
  nvp_loop_level_t [ NVP_LOOP_LEVELS-1:0]                                     loop_state;
  logic            [     NVP_LOOPBUF_W:0]                                     fill;
  logic                                                                       filling;
  nvp_areg_t       [       NVP_AREGS-1:0]                                     areg;
  logic            [                 4:0]                                     flags_set;

  // register file
  nvp_rdreq_t      [         NVP_FUS-1:0]                                     rdreq;
  logic            [         NVP_FUS-1:0]                                     rd_issued;
  logic            [         NVP_FUS-1:0]                                     opnd_valid;
  nvp_group_t      [         NVP_FUS-1:0]                                     opnd_grp;
  logic            [         NVP_FUS-1:0][              2:0][Lanes-1:0][31:0] opnd_data;
  logic            [         NVP_FUS-1:0][             31:0]                  opnd_elem;
  logic            [         NVP_FUS-1:0]                                     opnd_ready;
  nvp_wrreq_t      [      NVP_WPORTS-1:0]                                     wrreq;
  logic            [      NVP_WPORTS-1:0][        Lanes-1:0][     31:0]       wr_data;
  logic            [      NVP_WPORTS-1:0]                                     wr_gnt;
  nvp_wrdone_t     [       NVP_BANKS-1:0]                                     wrdone;

  // horizon and commit
  nvp_clear_t      [      NVP_CPORTS-1:0]                                     clear;
  nvp_done_t       [      NVP_DPORTS-1:0]                                     done;
  nvp_horizon_t                                                               horizon;
  nvp_commit_t                                                                commit;
  nvp_squash_t                                                                squash;
  logic                                                                       freeze;
  logic                                                                       hold;
  logic                                                                       resume;
  nvp_resume_t                                                                resume_ctx;
  logic                                                                       resume_scalar_valid;
  logic            [                31:0]                                     resume_scalar;
  logic                                                                       abort;
  logic                                                                       drain;
  logic                                                                       restart;
  logic                                                                       disp_freeze;
  logic                                                                       issue_restart;
  logic                                                                       cmd_hold;
  logic            [      NVP_WINDOW-1:0][    NVP_GROUP_W:0]                  issue_next;
  logic            [         NVP_FUS-1:0]                                     rd_started;
  nvp_tag_t        [         NVP_FUS-1:0]                                     req_tag;
  logic            [                 1:0]                                     elem_read;
  logic            [         NVP_FUS-1:0][              1:0]                  opnd_held;
  logic                                                                       lsu_space;
  nvp_tag_t        [                 1:0]                                     elem_tag;
  logic            [                 1:0][             31:0]                  elem_value;
  logic            [      NVP_CMDQ_W-1:0]                                     fifo_slot;
  logic                                                                       trap_from_buffer;
  logic            [   NVP_LOOPBUF_W-1:0]                                     trap_buffer_pos;

  // host control and status
  logic                                                                       halt_req;
  logic                                                                       resume_req;
  logic                                                                       abort_req;
  logic                                                                       trapped;
  logic                                                                       halted;
  logic                                                                       trap_event;
  logic                                                                       halt_event;
  logic            [                31:0]                                     trap_cause;
  logic            [                31:0]                                     trap_pos;
  logic            [                31:0]                                     trap_scalar;
  nvp_prot_t       [NVP_PROT_REGIONS-1:0]                                     prot;
  nvp_watch_t      [ NVP_WATCHPOINTS-1:0]                                     watch;

  // unit status
  logic                                                                       loop_busy;
  logic                                                                       issue_busy;
  logic                                                                       mac_busy;
  logic                                                                       fma_busy;
  logic                                                                       rot_busy;
  logic                                                                       perm_busy;
  logic                                                                       arith_busy;
  logic                                                                       perm_sat_set;
  logic                                                                       lsu_busy;
  logic                                                                       lsu_quiet;
  logic                                                                       trap_busy;
  logic                                                                       vrf_busy;
  logic                                                                       sat_set;
  logic            [                 3:0]                                     fma_flags_set;
  logic                                                                       rot_sat_set;
  logic                                                                       busy;
  logic                                                                       quiescent;

  // TCM core port
  logic            [   NVP_TCM_BANKS-1:0]                                     tcm_req;
  logic            [   NVP_TCM_BANKS-1:0]                                     tcm_we;
  logic            [   NVP_TCM_BANKS-1:0][NVP_TCM_ROW_W-1:0]                  tcm_row;
  logic            [   NVP_TCM_BANKS-1:0][             31:0]                  tcm_wdata;
  logic            [   NVP_TCM_BANKS-1:0]                                     tcm_gnt;
  logic            [   NVP_TCM_BANKS-1:0]                                     tcm_rvalid;
  logic            [   NVP_TCM_BANKS-1:0][             31:0]                  tcm_rdata;

  // utilization counters
  logic            [    NVP_COUNTERS-1:0][NVP_COUNTER_W-1:0]                  count_value;
  logic                                                                       count_frozen;
  logic                                                                       count_write;
  logic                                                                       count_clear;
  logic                                                                       count_freeze;

  nvp_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign arith_busy = mac_busy || fma_busy || rot_busy || perm_busy;
  // A register write granted in the last cycle still waits in the bank
  // registers of nvp_vrf, and it counts as work in flight until it is written
  assign busy = loop_busy || issue_busy || arith_busy || lsu_busy || trap_busy || vrf_busy;
  assign quiescent = lsu_quiet && !arith_busy && !issue_busy && !vrf_busy;

  // Dispatch also waits out the drain after an abort, which ends in a restart
  // of nvp_issue
  assign disp_freeze = freeze || drain;
  assign issue_restart = resume || restart;
  assign flags_set = {sat_set || rot_sat_set || perm_sat_set, fma_flags_set};

  // GETA and RET results come from nvp_loop at their commit, VMVS values from
  // nvp_perm at theirs. Only one instruction commits per cycle.
  assign result_push = loop_result_push || perm_result_push;
  assign result_data = perm_result_push ? perm_result_data : loop_result_data;

  nvp_cmdq u_cmdq (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_ready_o       (cmd_ready_o),
      .cmd_instr_i       (cmd_instr_i),
      .cmd_scalar0_i     (cmd_scalar0_i),
      .cmd_scalar1_i     (cmd_scalar1_i),
      .res_valid_o       (res_valid_o),
      .res_ready_i       (res_ready_i),
      .res_data_o        (res_data_o),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .irq_o             (irq_o),
      .fetch_valid_o     (fetch_valid),
      .fetch_uop_o       (fetch_uop),
      .fetch_slot_o      (fetch_slot),
      .fetch_ready_i     (fetch_ready),
      .release_i         (release_entry),
      .squash_i          (squash.valid),
      .abort_i           (abort),
      .cmd_hold_i        (cmd_hold),
      .commit_slot_o     (fifo_slot),
      .result_slot_free_o(result_slot_free),
      .result_alloc_i    (result_alloc),
      .result_push_i     (result_push),
      .result_data_i     (result_data),
      .mode_i            (mode),
      .mode_wr_valid_o   (mode_wr_valid),
      .mode_wr_o         (mode_wr),
      .loop_i            (loop_state),
      .fill_i            (fill),
      .filling_i         (filling),
      .areg_i            (areg),
      .flags_set_i       (flags_set),
      .busy_i            (busy),
      .quiescent_i       (quiescent),
      .result_wait_i     (result_wait),
      .trapped_i         (trapped),
      .halted_i          (halted),
      .trap_event_i      (trap_event),
      .halt_event_i      (halt_event),
      .trap_cause_i      (trap_cause),
      .trap_pos_i        (trap_pos),
      .trap_scalar_i     (trap_scalar),
      .halt_req_o        (halt_req),
      .resume_req_o      (resume_req),
      .abort_req_o       (abort_req),
      .prot_o            (prot),
      .watch_o           (watch),
      .count_i           (count_value),
      .count_frozen_i    (count_frozen),
      .count_write_o     (count_write),
      .count_clear_o     (count_clear),
      .count_freeze_o    (count_freeze)
  );

  nvp_loop u_loop (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .fetch_valid_i        (fetch_valid),
      .fetch_uop_i          (fetch_uop),
      .fetch_slot_i         (fetch_slot),
      .fetch_ready_o        (fetch_ready),
      .release_o            (release_entry),
      .result_slot_free_i   (result_slot_free),
      .result_alloc_o       (result_alloc),
      .result_wait_o        (result_wait),
      .result_push_o        (loop_result_push),
      .result_data_o        (loop_result_data),
      .disp_valid_o         (disp_valid),
      .disp_o               (disp),
      .disp_ready_i         (disp_ready),
      .commit_i             (commit),
      .squash_i             (squash),
      .freeze_i             (disp_freeze),
      .resume_i             (resume),
      .resume_ctx_i         (resume_ctx),
      .resume_scalar_valid_i(resume_scalar_valid),
      .resume_scalar_i      (resume_scalar),
      .abort_i              (abort),
      .mode_wr_valid_i      (mode_wr_valid),
      .mode_wr_i            (mode_wr),
      .mode_o               (mode),
      .loop_o               (loop_state),
      .fill_o               (fill),
      .filling_o            (filling),
      .areg_o               (areg),
      .trap_from_buffer_o   (trap_from_buffer),
      .trap_pos_o           (trap_buffer_pos),
      .busy_o               (loop_busy)
  );

  nvp_issue #(
      .Lanes(Lanes),
      .Regs (Regs)
  ) u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .disp_valid_i(disp_valid),
      .disp_i      (disp),
      .disp_ready_o(disp_ready),
      .dispatched_o(dispatched),
      .rdreq_o     (rdreq),
      .rd_issued_i (rd_issued),
      .wrdone_i    (wrdone),
      .done_i      (done),
      .commit_i    (commit),
      .lsu_quiet_i (lsu_quiet),
      .freeze_i    (disp_freeze),
      .hold_i      (hold),
      .squash_i    (squash),
      .resume_i    (issue_restart),
      .rd_started_i(rd_started),
      .lsu_space_i (lsu_space),
      .next_o      (issue_next),
      .busy_o      (issue_busy)
  );

  nvp_vrf #(
      .Lanes(Lanes),
      .Regs (Regs)
  ) u_vrf (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .rdreq_i     (rdreq),
      .rd_issued_o (rd_issued),
      .rd_started_o(rd_started),
      .squash_i    (squash),
      .opnd_valid_o(opnd_valid),
      .opnd_grp_o  (opnd_grp),
      .opnd_data_o (opnd_data),
      .opnd_elem_o (opnd_elem),
      .opnd_ready_i(opnd_ready),
      .opnd_held_o (opnd_held),
      .wrreq_i     (wrreq),
      .wr_data_i   (wr_data),
      .wr_gnt_o    (wr_gnt),
      .wrdone_o    (wrdone),
      .wr_busy_o   (vrf_busy)
  );

  nvp_mac #(
      .Lanes(Lanes)
  ) u_mac (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .opnd_valid_i(opnd_valid[NVP_FU_MAC]),
      .opnd_grp_i  (opnd_grp[NVP_FU_MAC]),
      .opnd_data_i (opnd_data[NVP_FU_MAC]),
      .opnd_elem_i (opnd_elem[NVP_FU_MAC]),
      .opnd_ready_o(opnd_ready[NVP_FU_MAC]),
      .wrreq_o     (wrreq[NVP_WP_MAC]),
      .wr_data_o   (wr_data[NVP_WP_MAC]),
      .wr_gnt_i    (wr_gnt[NVP_WP_MAC]),
      .horizon_i   (horizon),
      .squash_i    (squash),
      .done_o      (done[NVP_DP_MAC]),
      .sat_set_o   (sat_set),
      .busy_o      (mac_busy)
  );

  nvp_lsu #(
      .Lanes(Lanes)
  ) u_lsu (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .opnd_valid_i (opnd_valid[NVP_FU_LSU]),
      .opnd_grp_i   (opnd_grp[NVP_FU_LSU]),
      .opnd_data_i  (opnd_data[NVP_FU_LSU]),
      .opnd_ready_o (opnd_ready[NVP_FU_LSU]),
      .opnd_held_i  (opnd_held[NVP_FU_LSU]),
      .issue_space_o(lsu_space),
      .clear_o      (clear[NVP_CP_LSU]),
      .horizon_i    (horizon),
      .squash_i     (squash),
      .prot_i       (prot),
      .watch_i      (watch),
      .wrreq_o      (wrreq[NVP_WP_LSU]),
      .wr_data_o    (wr_data[NVP_WP_LSU]),
      .wr_gnt_i     (wr_gnt[NVP_WP_LSU]),
      .load_done_o  (done[NVP_DP_LOAD]),
      .store_done_o (done[NVP_DP_STORE]),
      .tcm_req_o    (tcm_req),
      .tcm_we_o     (tcm_we),
      .tcm_row_o    (tcm_row),
      .tcm_wdata_o  (tcm_wdata),
      .tcm_gnt_i    (tcm_gnt),
      .tcm_rvalid_i (tcm_rvalid),
      .tcm_rdata_i  (tcm_rdata),
      .quiet_o      (lsu_quiet),
      .busy_o       (lsu_busy)
  );

  nvp_fma #(
      .Lanes(Lanes)
  ) u_fma (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .opnd_valid_i(opnd_valid[NVP_FU_FMA]),
      .opnd_grp_i  (opnd_grp[NVP_FU_FMA]),
      .opnd_data_i (opnd_data[NVP_FU_FMA]),
      .opnd_elem_i (opnd_elem[NVP_FU_FMA]),
      .opnd_ready_o(opnd_ready[NVP_FU_FMA]),
      .wrreq_o     (wrreq[NVP_WP_FMA]),
      .wr_data_o   (wr_data[NVP_WP_FMA]),
      .wr_gnt_i    (wr_gnt[NVP_WP_FMA]),
      .horizon_i   (horizon),
      .squash_i    (squash),
      .clear_o     (clear[NVP_CP_FMA]),
      .done_o      (done[NVP_DP_FMA]),
      .flags_set_o (fma_flags_set),
      .busy_o      (fma_busy)
  );

  nvp_cordic #(
      .Lanes(Lanes)
  ) u_cordic (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .opnd_valid_i(opnd_valid[NVP_FU_ROT]),
      .opnd_grp_i  (opnd_grp[NVP_FU_ROT]),
      .opnd_data_i (opnd_data[NVP_FU_ROT]),
      .opnd_ready_o(opnd_ready[NVP_FU_ROT]),
      .wrreq_o     (wrreq[NVP_WP_ROT1:NVP_WP_ROT0]),
      .wr_data_o   (wr_data[NVP_WP_ROT1:NVP_WP_ROT0]),
      .wr_gnt_i    (wr_gnt[NVP_WP_ROT1:NVP_WP_ROT0]),
      .horizon_i   (horizon),
      .squash_i    (squash),
      .done_o      (done[NVP_DP_ROT]),
      .sat_set_o   (rot_sat_set),
      .busy_o      (rot_busy)
  );

  nvp_perm #(
      .Lanes(Lanes)
  ) u_perm (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .opnd_valid_i (opnd_valid[NVP_FU_PERM]),
      .opnd_grp_i   (opnd_grp[NVP_FU_PERM]),
      .opnd_data_i  (opnd_data[NVP_FU_PERM]),
      .opnd_ready_o (opnd_ready[NVP_FU_PERM]),
      .wrreq_o      (wrreq[NVP_WP_PERM]),
      .wr_data_o    (wr_data[NVP_WP_PERM]),
      .wr_gnt_i     (wr_gnt[NVP_WP_PERM]),
      .horizon_i    (horizon),
      .squash_i     (squash),
      .commit_i     (commit),
      .clear_o      (clear[NVP_CP_PERM]),
      .done_o       (done[NVP_DP_PERM]),
      .result_push_o(perm_result_push),
      .result_data_o(perm_result_data),
      .sat_set_o    (perm_sat_set),
      .busy_o       (perm_busy)
  );


  // Element operands as the first group of an instruction reaches its unit,
  // kept for the trap record
  for (genvar k = 0; k < 2; k++) begin : g_elem_read
    localparam int unsigned Unit = (k == 0) ? NVP_FU_MAC : NVP_FU_FMA;
    assign elem_read[k] = opnd_valid[Unit] && opnd_ready[Unit] && opnd_grp[Unit].first &&
        opnd_grp[Unit].disp.uop.rd_elem;
    assign elem_tag[k] = opnd_grp[Unit].tag;
    assign elem_value[k] = opnd_elem[Unit];
  end

  for (genvar f = 0; f < NVP_FUS; f++) begin : g_req_tag
    assign req_tag[f] = rdreq[f].grp.tag;
  end

  nvp_trap u_trap (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .dispatched_i         (dispatched),
      .disp_resume_i        (disp.resume),
      .clear_i              (clear),
      .horizon_o            (horizon),
      .commit_o             (commit),
      .squash_o             (squash),
      .issue_next_i         (issue_next),
      .req_started_i        (rd_started),
      .req_tag_i            (req_tag),
      .elem_read_i          (elem_read),
      .elem_tag_i           (elem_tag),
      .elem_value_i         (elem_value),
      .fifo_slot_i          (fifo_slot),
      .from_buffer_i        (trap_from_buffer),
      .buffer_pos_i         (trap_buffer_pos),
      .freeze_o             (freeze),
      .hold_o               (hold),
      .resume_o             (resume),
      .resume_ctx_o         (resume_ctx),
      .resume_scalar_valid_o(resume_scalar_valid),
      .resume_scalar_o      (resume_scalar),
      .abort_o              (abort),
      .drain_o              (drain),
      .restart_o            (restart),
      .cmd_hold_o           (cmd_hold),
      .quiescent_i          (quiescent),
      .irq_req_i            (irq_req_i),
      .halt_req_i           (halt_req),
      .resume_req_i         (resume_req),
      .abort_req_i          (abort_req),
      .trapped_o            (trapped),
      .halted_o             (halted),
      .trap_event_o         (trap_event),
      .halt_event_o         (halt_event),
      .trap_cause_o         (trap_cause),
      .trap_pos_o           (trap_pos),
      .trap_scalar_o        (trap_scalar),
      .busy_o               (trap_busy)
  );

  // Utilization counters
  nvp_count u_count (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .opnd_valid_i (opnd_valid),
      .opnd_ready_i (opnd_ready),
      .opnd_grp_i   (opnd_grp),
      .disp_valid_i (disp_valid),
      .disp_ready_i (disp_ready),
      .disp_uop_i   (disp.uop),
      .result_wait_i(result_wait),
      .ctrl_write_i (count_write),
      .ctrl_clear_i (count_clear),
      .ctrl_freeze_i(count_freeze),
      .frozen_o     (count_frozen),
      .count_o      (count_value)
  );

  nvp_tcm u_tcm (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .core_req_i     (tcm_req),
      .core_we_i      (tcm_we),
      .core_row_i     (tcm_row),
      .core_wdata_i   (tcm_wdata),
      .core_gnt_o     (tcm_gnt),
      .core_rvalid_o  (tcm_rvalid),
      .core_rdata_o   (tcm_rdata),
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
      .s_axi_rready_i (s_axi_rready_i)
  );

  `NVP_ASSERT_KNOWN(CmdReadyKnown, cmd_ready_o, clk_i, rst_n)
  `NVP_ASSERT_KNOWN(ResultValidKnown, res_valid_o, clk_i, rst_n)
  `NVP_ASSERT_KNOWN(IrqKnown, irq_o, clk_i, rst_n)
  `NVP_ASSERT(OneResultPush, !(loop_result_push && perm_result_push), clk_i, rst_n)
  `NVP_ASSERT(ResultStable, res_valid_o && !res_ready_i && !abort |=> res_valid_o && $stable
                            (res_data_o), clk_i, rst_n)

endmodule
