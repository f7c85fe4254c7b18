// Shared definitions of Nyssa-VPU
package nvp_pkg;

  // Sizes
  localparam int unsigned NVP_LANES = 8;
  localparam int unsigned NVP_VREGS = 32;
  localparam int unsigned NVP_ELEMS = 64;
  localparam int unsigned NVP_GROUPS = NVP_ELEMS / NVP_LANES;
  localparam int unsigned NVP_BANKS = 4;
  // The formal build sets a smaller window, so that its proofs reach a full
  // window and a tag wrap within a few cycles
`ifdef NVP_WINDOW_DEPTH
  localparam int unsigned NVP_WINDOW = `NVP_WINDOW_DEPTH;
`else
  localparam int unsigned NVP_WINDOW = 16;
`endif
  localparam int unsigned NVP_CMDQ_DEPTH = 16;
  localparam int unsigned NVP_RESULT_SLOTS = 8;
  localparam int unsigned NVP_LOOPBUF_DEPTH = 64;
  localparam int unsigned NVP_LOOP_LEVELS = 3;
  localparam int unsigned NVP_AREGS = 8;
  localparam int unsigned NVP_ACCS = 8;
  localparam int unsigned NVP_ACC_W = 80;
  localparam int unsigned NVP_PROT_REGIONS = 4;
  localparam int unsigned NVP_WATCHPOINTS = 2;

  localparam int unsigned NVP_VREG_W = $clog2(NVP_VREGS);
  localparam int unsigned NVP_GROUP_W = $clog2(NVP_GROUPS);
  localparam int unsigned NVP_LANE_W = $clog2(NVP_LANES);
  localparam int unsigned NVP_ELEM_W = $clog2(NVP_ELEMS);
  localparam int unsigned NVP_VL_W = NVP_ELEM_W + 1;
  localparam int unsigned NVP_SLOT_W = $clog2(NVP_WINDOW);
  localparam int unsigned NVP_TAG_W = NVP_SLOT_W + 2;
  localparam int unsigned NVP_AREG_W = $clog2(NVP_AREGS);
  localparam int unsigned NVP_ACC_IDX_W = $clog2(NVP_ACCS);
  localparam int unsigned NVP_LOOPBUF_W = $clog2(NVP_LOOPBUF_DEPTH);
  localparam int unsigned NVP_CMDQ_W = $clog2(NVP_CMDQ_DEPTH);
  localparam int unsigned NVP_COUNT_W = 16;

  // TCM
  localparam int unsigned NVP_TCM_BYTES = 128 * 1024;
  localparam int unsigned NVP_TCM_WORDS = NVP_TCM_BYTES / 4;
  localparam int unsigned NVP_TCM_BANKS = 16;
  localparam int unsigned NVP_TCM_BANK_WORDS = NVP_TCM_WORDS / NVP_TCM_BANKS;
  localparam int unsigned NVP_TCM_MACRO_WORDS = 1024;
  localparam int unsigned NVP_TCM_ADDR_W = $clog2(NVP_TCM_BYTES);
  localparam int unsigned NVP_TCM_BANK_W = $clog2(NVP_TCM_BANKS);
  localparam int unsigned NVP_TCM_ROW_W = $clog2(NVP_TCM_BANK_WORDS);

  // Host ports
  localparam int unsigned NVP_APB_ADDR_W = 12;
  localparam int unsigned NVP_AXI_ADDR_W = 32;
  localparam int unsigned NVP_AXI_DATA_W = 64;
  localparam int unsigned NVP_AXI_ID_W = 4;

  // Instruction word fields
  localparam int unsigned NVP_F_UNIT_HI = 63;
  localparam int unsigned NVP_F_UNIT_LO = 61;
  localparam int unsigned NVP_F_FUNC_HI = 60;
  localparam int unsigned NVP_F_FUNC_LO = 56;
  localparam int unsigned NVP_F_VD_LO = 51;
  localparam int unsigned NVP_F_VS1_LO = 46;
  localparam int unsigned NVP_F_VS2_LO = 41;
  localparam int unsigned NVP_F_VS3_LO = 36;
  localparam int unsigned NVP_F_AR_LO = 33;
  localparam int unsigned NVP_F_ACC_LO = 30;
  localparam int unsigned NVP_F_SRC_LO = 28;
  localparam int unsigned NVP_F_RND_EN = 27;
  localparam int unsigned NVP_F_RND_LO = 25;
  localparam int unsigned NVP_F_SAT_EN = 24;
  localparam int unsigned NVP_F_SAT = 23;
  localparam int unsigned NVP_F_POSTMOD = 22;
  localparam int unsigned NVP_F_WB = 21;
  localparam int unsigned NVP_F_SHIFT_LO = 15;
  localparam int unsigned NVP_F_Q15 = 14;
  localparam int unsigned NVP_F_AMODE_LO = 12;
  localparam int unsigned NVP_F_CIRC = 11;
  localparam int unsigned NVP_F_LOG2N_LO = 7;
  localparam int unsigned NVP_F_IMM_LO = 0;

  // SHIFT field, and the readout shift F + SHIFT with room for its sign
  localparam int unsigned NVP_SHIFT_W = 6;
  localparam int unsigned NVP_READOUT_SHIFT_W = NVP_SHIFT_W + 1;

  typedef enum logic [2:0] {
    NVP_UNIT_CTRL = 3'd0,
    NVP_UNIT_MAC  = 3'd1,
    NVP_UNIT_FMA  = 3'd2,
    NVP_UNIT_ROT  = 3'd3,
    NVP_UNIT_PERM = 3'd4,
    NVP_UNIT_LSU  = 3'd5
  } nvp_unit_e;

  // Control functions
  typedef enum logic [4:0] {
    NVP_CTRL_NOP     = 5'd0,
    NVP_CTRL_LOOP    = 5'd1,
    NVP_CTRL_SETVL   = 5'd2,
    NVP_CTRL_SETMODE = 5'd3,
    NVP_CTRL_SETA    = 5'd4,
    NVP_CTRL_SETAB   = 5'd5,
    NVP_CTRL_GETA    = 5'd6,
    NVP_CTRL_RET     = 5'd7,
    NVP_CTRL_SYNC    = 5'd8,
    NVP_CTRL_ADDA    = 5'd9
  } nvp_ctrl_e;

  // Fixed-point functions
  typedef enum logic [4:0] {
    NVP_MAC_VMUL   = 5'd0,
    NVP_MAC_VMAC   = 5'd1,
    NVP_MAC_VMSU   = 5'd2,
    NVP_MAC_VMACS  = 5'd3,
    NVP_MAC_VMACR  = 5'd4,
    NVP_MAC_VMSUR  = 5'd5,
    NVP_MAC_VRDACC = 5'd6,
    NVP_MAC_VADD   = 5'd8,
    NVP_MAC_VSUB   = 5'd9,
    NVP_MAC_VSHL   = 5'd10,
    NVP_MAC_VSHR   = 5'd11,
    NVP_MAC_VSEQ   = 5'd12,
    NVP_MAC_VSLT   = 5'd13,
    NVP_MAC_VSLE   = 5'd14,
    NVP_MAC_VMIN   = 5'd15,
    NVP_MAC_VMAX   = 5'd16,
    NVP_MAC_VABS   = 5'd17,
    NVP_MAC_VAND   = 5'd18,
    NVP_MAC_VOR    = 5'd19,
    NVP_MAC_VXOR   = 5'd20
  } nvp_mac_e;

  // binary32 functions
  typedef enum logic [4:0] {
    NVP_FMA_VFADD  = 5'd0,
    NVP_FMA_VFSUB  = 5'd1,
    NVP_FMA_VFMUL  = 5'd2,
    NVP_FMA_VFMA   = 5'd3,
    NVP_FMA_VFMS   = 5'd4,
    NVP_FMA_VFNMA  = 5'd5,
    NVP_FMA_VFMIN  = 5'd6,
    NVP_FMA_VFMAX  = 5'd7,
    NVP_FMA_VFEQ   = 5'd8,
    NVP_FMA_VFLT   = 5'd9,
    NVP_FMA_VFLE   = 5'd10,
    NVP_FMA_VFABS  = 5'd11,
    NVP_FMA_VFNEG  = 5'd12,
    NVP_FMA_VFCVTQ = 5'd13,
    NVP_FMA_VQCVTF = 5'd14
  } nvp_fma_e;

  // Rotator functions
  typedef enum logic [4:0] {
    NVP_ROT_VROTK  = 5'd0,
    NVP_ROT_VROTA  = 5'd1,
    NVP_ROT_VMAGPH = 5'd2,
    NVP_ROT_VLN    = 5'd3,
    NVP_ROT_VEXP   = 5'd4,
    NVP_ROT_VCROT  = 5'd5,
    NVP_ROT_VCVEC  = 5'd6,
    NVP_ROT_VHROT  = 5'd7,
    NVP_ROT_VHVEC  = 5'd8,
    NVP_ROT_VLROT  = 5'd9,
    NVP_ROT_VLVEC  = 5'd10
  } nvp_rot_e;

  // Permute functions
  typedef enum logic [4:0] {
    NVP_PERM_VSLUP   = 5'd0,
    NVP_PERM_VSLDN   = 5'd1,
    NVP_PERM_VREDSUM = 5'd2,
    NVP_PERM_VREDMAX = 5'd3,
    NVP_PERM_VREDMIN = 5'd4,
    NVP_PERM_VZIP    = 5'd5,
    NVP_PERM_VUNZIP  = 5'd6,
    NVP_PERM_VBFLY   = 5'd7,
    NVP_PERM_VMV     = 5'd8,
    NVP_PERM_VSPLAT  = 5'd9,
    NVP_PERM_VMVS    = 5'd10,
    NVP_PERM_VINS    = 5'd11
  } nvp_perm_e;

  // Load and store functions
  typedef enum logic [4:0] {
    NVP_LSU_VLD = 5'd0,
    NVP_LSU_VST = 5'd1
  } nvp_lsu_e;

  // Second operand source
  typedef enum logic [1:0] {
    NVP_SRC_VEC  = 2'd0,
    NVP_SRC_SCAL = 2'd1,
    NVP_SRC_ELEM = 2'd2
  } nvp_src_e;

  // Address generation
  typedef enum logic [1:0] {
    NVP_AMODE_UNIT    = 2'd0,
    NVP_AMODE_STRIDE  = 2'd1,
    NVP_AMODE_INDEXED = 2'd2
  } nvp_amode_e;

  // Fixed-point rounding of a right shift
  typedef enum logic [1:0] {
    NVP_RND_FLOOR     = 2'd0,
    NVP_RND_HALF_UP   = 2'd1,
    NVP_RND_HALF_EVEN = 2'd2,
    NVP_RND_ZERO      = 2'd3
  } nvp_rnd_e;

  // binary32 rounding
  typedef enum logic [1:0] {
    NVP_FRM_RNE = 2'd0,
    NVP_FRM_RTZ = 2'd1,
    NVP_FRM_RDN = 2'd2,
    NVP_FRM_RUP = 2'd3
  } nvp_frm_e;

  // Trap causes, in priority order after the element index
  typedef enum logic [2:0] {
    NVP_CAUSE_NONE      = 3'd0,
    NVP_CAUSE_PROT      = 3'd1,
    NVP_CAUSE_FP        = 3'd2,
    NVP_CAUSE_WATCH     = 3'd3,
    NVP_CAUSE_INTERRUPT = 3'd4,
    NVP_CAUSE_HALT      = 3'd5,
    NVP_CAUSE_ABORT     = 3'd6
  } nvp_cause_e;

  // Protection fault detail
  typedef enum logic [2:0] {
    NVP_FAULT_NONE     = 3'd0,
    NVP_FAULT_ALIGN    = 3'd1,
    NVP_FAULT_RANGE    = 3'd2,
    NVP_FAULT_REGION   = 3'd3,
    NVP_FAULT_CIRCULAR = 3'd4
  } nvp_fault_e;

  // Mode register, also the APB MODE layout from bit 0 up
  typedef struct packed {
    logic                trap_inv;
    logic                trap_ovf;
    logic                ftz;
    nvp_frm_e            frm;
    logic                sat;
    nvp_rnd_e            rnd;
    logic [NVP_VL_W-1:0] vl;
  } nvp_mode_t;

  localparam nvp_mode_t NVP_MODE_RESET = '{
      trap_inv: 1'b0,
      trap_ovf: 1'b0,
      ftz: 1'b0,
      frm: NVP_FRM_RNE,
      sat: 1'b1,
      rnd: NVP_RND_HALF_EVEN,
      vl: NVP_VL_W'(NVP_ELEMS)
  };

  // Decoded instruction
  typedef struct packed {
    nvp_unit_e                unit;
    logic [4:0]               func;
    logic [NVP_VREG_W-1:0]    vd;
    logic [NVP_VREG_W-1:0]    vs1;
    logic [NVP_VREG_W-1:0]    vs2;
    logic [NVP_VREG_W-1:0]    vs3;
    logic [NVP_AREG_W-1:0]    ar;
    logic [NVP_ACC_IDX_W-1:0] acc;
    nvp_src_e                 src;
    logic                     rnd_en;
    nvp_rnd_e                 rnd;
    logic                     sat_en;
    logic                     sat;
    logic                     postmod;
    logic                     wb;
    logic [NVP_SHIFT_W-1:0]   shift;
    logic                     q15;
    nvp_amode_e               amode;
    logic                     circ;
    logic [3:0]               log2n;
    logic [6:0]               imm;
    logic [31:0]              scalar0;
    logic [31:0]              scalar1;
    // resources, filled in by decode
    logic                     rd_vs1;
    logic                     rd_vs2;
    logic                     rd_vs3;
    logic                     rd_elem;
    logic                     wr_vd;
    logic                     wr_vd1;
    logic                     vector;
    logic                     result;
    logic                     rejected;
  } nvp_uop_t;

  // Resume context of the instruction that restarts after a trap. Lanes below
  // elem are masked, and a watchpoint or binary32 cause that has already
  // trapped at elem is not raised there again.
  typedef struct packed {
    logic resumed;
    logic [NVP_ELEM_W-1:0] elem;
    logic suppress_fp;
    logic suppress_watch;
  } nvp_resume_t;

  // Instruction as it leaves fetch, with its run-ahead context
  typedef struct packed {
    nvp_resume_t resume;
    nvp_uop_t uop;
    nvp_mode_t mode;
    logic [31:0] addr;
    logic [31:0] base;
    logic [31:0] length;
    logic [NVP_GROUP_W:0] groups;
    logic [NVP_LANES-1:0] last_mask;
  } nvp_dispatch_t;

  typedef logic [NVP_TAG_W-1:0] nvp_tag_t;

  // One element group on its way from issue through nvp_vrf to a unit
  typedef struct packed {
    nvp_tag_t tag;
    logic [NVP_GROUP_W-1:0] group;
    logic first;
    logic last;
    logic [NVP_LANES-1:0] mask;
    nvp_dispatch_t disp;
  } nvp_group_t;

  // Operand read request of one group
  typedef struct packed {
    logic valid;
    nvp_group_t grp;
    logic [2:0] src_en;
    logic [2:0][NVP_VREG_W-1:0] src_reg;
    logic elem_en;
    logic [NVP_VREG_W-1:0] elem_reg;
    logic [NVP_GROUP_W-1:0] elem_group;
    logic [NVP_LANE_W-1:0] elem_lane;
  } nvp_rdreq_t;

  // Register file write request of one group
  typedef struct packed {
    logic valid;
    nvp_tag_t tag;
    logic [NVP_VREG_W-1:0] vreg;
    logic [NVP_GROUP_W-1:0] group;
    logic [NVP_LANES-1:0] mask;
  } nvp_wrreq_t;

  // Write that reached a bank this cycle
  typedef struct packed {
    logic valid;
    logic [NVP_VREG_W-1:0] vreg;
    logic [NVP_GROUP_W-1:0] group;
  } nvp_wrdone_t;

  // Instruction entering the window
  typedef struct packed {
    logic valid;
    nvp_tag_t tag;
    logic [NVP_GROUP_W:0] groups;
    logic may_trap;
    logic whole;
  } nvp_dispatched_t;

  // Group passed its last trap check
  typedef struct packed {
    logic valid;
    nvp_tag_t tag;
    logic [NVP_GROUP_W-1:0] group;
    logic fault;
    nvp_cause_e cause;
    nvp_fault_e detail;
    logic [NVP_LANE_W-1:0] lane;
  } nvp_clear_t;

  // Last group of an instruction finished all its effects
  typedef struct packed {
    logic valid;
    nvp_tag_t tag;
  } nvp_done_t;

  // Oldest uncleared instruction
  typedef struct packed {
    logic valid;
    nvp_tag_t tag;
    logic [NVP_GROUPS-1:0] cleared;
  } nvp_horizon_t;

  typedef struct packed {
    logic valid;
    nvp_tag_t tag;
  } nvp_commit_t;

  // Squash at a trap point. Older instructions keep every group, the trapping
  // instruction keeps its groups below the trap group and, in that group, the
  // lanes in keep. Everything else is dropped.
  typedef struct packed {
    logic valid;
    nvp_tag_t tag;
    logic [NVP_GROUP_W-1:0] group;
    logic [NVP_LANES-1:0] keep;
  } nvp_squash_t;

  // Loop level state
  typedef struct packed {
    logic active;
    logic [NVP_LOOPBUF_W-1:0] start;
    logic [NVP_LOOPBUF_W-1:0] last;
    logic [NVP_COUNT_W-1:0] remaining;
  } nvp_loop_level_t;

  // Address register
  typedef struct packed {
    logic [31:0] addr;
    logic [31:0] base;
    logic [31:0] length;
  } nvp_areg_t;

  // Protection region, [base, limit)
  typedef struct packed {
    logic [31:0] base;
    logic [31:0] limit;
    logic enable;
    logic deny_load;
    logic deny_store;
  } nvp_prot_t;

  // Watchpoint on the address bits selected by mask
  typedef struct packed {
    logic [31:0] addr;
    logic [31:0] mask;
    logic enable;
    logic on_load;
    logic on_store;
  } nvp_watch_t;

  // Functional unit ports
  localparam int unsigned NVP_FU_MAC = 0;
  localparam int unsigned NVP_FU_FMA = 1;
  localparam int unsigned NVP_FU_ROT = 2;
  localparam int unsigned NVP_FU_PERM = 3;
  localparam int unsigned NVP_FU_LSU = 4;
  localparam int unsigned NVP_FUS = 5;

  // Register file write ports
  localparam int unsigned NVP_WP_MAC = 0;
  localparam int unsigned NVP_WP_FMA = 1;
  localparam int unsigned NVP_WP_ROT0 = 2;
  localparam int unsigned NVP_WP_ROT1 = 3;
  localparam int unsigned NVP_WP_PERM = 4;
  localparam int unsigned NVP_WP_LSU = 5;
  localparam int unsigned NVP_WPORTS = 6;

  // Done ports
  localparam int unsigned NVP_DP_MAC = 0;
  localparam int unsigned NVP_DP_FMA = 1;
  localparam int unsigned NVP_DP_ROT = 2;
  localparam int unsigned NVP_DP_PERM = 3;
  localparam int unsigned NVP_DP_LOAD = 4;
  localparam int unsigned NVP_DP_STORE = 5;
  localparam int unsigned NVP_DPORTS = 6;

  // Clear ports
  localparam int unsigned NVP_CP_LSU = 0;
  localparam int unsigned NVP_CP_FMA = 1;
  localparam int unsigned NVP_CP_PERM = 2;
  localparam int unsigned NVP_CPORTS = 3;

  // APB register offsets
  localparam logic [11:0] NVP_REG_ID = 12'h000;
  localparam logic [11:0] NVP_REG_CTRL = 12'h004;
  localparam logic [11:0] NVP_REG_STATUS = 12'h008;
  localparam logic [11:0] NVP_REG_ERROR = 12'h00C;
  localparam logic [11:0] NVP_REG_FLAGS = 12'h010;
  localparam logic [11:0] NVP_REG_IRQ_EN = 12'h014;
  localparam logic [11:0] NVP_REG_IRQ_STATUS = 12'h018;
  localparam logic [11:0] NVP_REG_MODE = 12'h020;
  localparam logic [11:0] NVP_REG_TRAP_CAUSE = 12'h030;
  localparam logic [11:0] NVP_REG_TRAP_POS = 12'h034;
  localparam logic [11:0] NVP_REG_TRAP_SCALAR = 12'h038;
  localparam logic [11:0] NVP_REG_LOOP0 = 12'h040;
  localparam logic [11:0] NVP_REG_FILL = 12'h064;
  localparam logic [11:0] NVP_REG_AREG0 = 12'h100;
  localparam logic [11:0] NVP_REG_PROT0 = 12'h200;
  localparam logic [11:0] NVP_REG_WATCH0 = 12'h240;
  localparam logic [11:0] NVP_REG_COUNT0 = 12'h280;
  localparam logic [11:0] NVP_REG_COUNT_CTRL = 12'h2C0;

  // Utilization counters, COUNTn in this order
  localparam int unsigned NVP_COUNTER_W = 32;
  localparam int unsigned NVP_CNT_CYCLES = 0;
  localparam int unsigned NVP_CNT_MAC_Q31 = 1;
  localparam int unsigned NVP_CNT_MAC_Q15 = 2;
  localparam int unsigned NVP_CNT_FMA = 3;
  localparam int unsigned NVP_CNT_ROT = 4;
  localparam int unsigned NVP_CNT_PERM = 5;
  localparam int unsigned NVP_CNT_LOAD = 6;
  localparam int unsigned NVP_CNT_STORE = 7;
  localparam int unsigned NVP_CNT_STALL_ISSUE = 8;
  localparam int unsigned NVP_CNT_STALL_SYNC = 9;
  localparam int unsigned NVP_CNT_STALL_RESULT = 10;
  localparam int unsigned NVP_COUNTERS = 11;

  localparam logic [15:0] NVP_ID_MAGIC = 16'h4E56;
  localparam logic [3:0] NVP_ID_VERSION = 4'd1;

  // Age order of two tags in the window
  function automatic logic nvp_older(nvp_tag_t a, nvp_tag_t b);
    nvp_tag_t distance;
    distance = b - a;
    return (distance != '0) && !distance[NVP_TAG_W-1];
  endfunction

  // Horizon rule for every architectural write
  function automatic logic nvp_may_write(nvp_horizon_t horizon, nvp_tag_t tag,
                                         logic [NVP_GROUP_W-1:0] group);
    return !horizon.valid || nvp_older(tag, horizon.tag) ||
        ((tag == horizon.tag) && horizon.cleared[group]);
  endfunction

  // Lanes of a group that survive a squash
  function automatic logic [NVP_LANES-1:0] nvp_squash_mask(nvp_squash_t squash, nvp_tag_t tag,
                                                           logic [NVP_GROUP_W-1:0] group,
                                                           logic [NVP_LANES-1:0] mask);
    if (!squash.valid || nvp_older(tag, squash.tag)) begin
      return mask;
    end
    if (tag != squash.tag || group > squash.group) begin
      return '0;
    end
    return (group == squash.group) ? (mask & squash.keep) : mask;
  endfunction

  // Fixed-point readout shift n = F + SHIFT, with SHIFT signed. The top bit
  // is set when n is negative, which makes a readout undefined.
  function automatic logic [NVP_READOUT_SHIFT_W-1:0] nvp_readout_shift(
      logic q15, logic [NVP_SHIFT_W-1:0] shift);
    logic [NVP_READOUT_SHIFT_W-1:0] fraction;
    fraction = q15 ? NVP_READOUT_SHIFT_W'(15) : NVP_READOUT_SHIFT_W'(31);
    return fraction + {shift[NVP_SHIFT_W-1], shift};
  endfunction

  // Dispatch record as functional unit port f sees it. Each port carries
  // only the fields its unit reads, and the rest read as 0, because routing
  // every field to all five ports costs more than the window that holds them.
  function automatic nvp_dispatch_t nvp_unit_view(int unsigned f, nvp_dispatch_t d);
    nvp_dispatch_t v;
    v = '0;
    v.uop.unit = d.uop.unit;
    v.uop.func = d.uop.func;
    v.uop.vd = d.uop.vd;
    v.uop.src = d.uop.src;
    v.uop.q15 = d.uop.q15;
    v.uop.scalar0 = d.uop.scalar0;
    v.uop.wr_vd = d.uop.wr_vd;
    unique case (f)
      NVP_FU_MAC: begin
        v.uop.acc = d.uop.acc;
        v.uop.rnd_en = d.uop.rnd_en;
        v.uop.rnd = d.uop.rnd;
        v.uop.sat_en = d.uop.sat_en;
        v.uop.sat = d.uop.sat;
        v.uop.shift = d.uop.shift;
        v.uop.wb = d.uop.wb;
        v.mode = d.mode;
      end
      NVP_FU_FMA: begin
        v.uop.rnd_en = d.uop.rnd_en;
        v.uop.rnd = d.uop.rnd;
        v.mode = d.mode;
        v.resume = d.resume;
      end
      NVP_FU_ROT: begin
        v.uop.log2n  = d.uop.log2n;
        v.uop.wr_vd1 = d.uop.wr_vd1;
      end
      NVP_FU_PERM: begin
        v.uop.imm = d.uop.imm;
        v.uop.sat_en = d.uop.sat_en;
        v.uop.sat = d.uop.sat;
        v.uop.wr_vd1 = d.uop.wr_vd1;
        v.mode = d.mode;
        v.groups = d.groups;
        v.last_mask = d.last_mask;
      end
      default: begin
        v.uop.amode = d.uop.amode;
        v.uop.circ = d.uop.circ;
        v.addr = d.addr;
        v.base = d.base;
        v.length = d.length;
        v.resume = d.resume;
      end
    endcase
    // element operand address
    if (f == NVP_FU_MAC || f == NVP_FU_FMA) begin
      v.uop.rd_elem = d.uop.rd_elem;
      v.uop.vs2 = d.uop.vs2;
      v.addr[NVP_ELEM_W+1:0] = d.addr[NVP_ELEM_W+1:0];
    end
    return v;
  endfunction

endpackage
