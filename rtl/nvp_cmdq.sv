module nvp_cmdq
  import nvp_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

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

  output logic irq_o,

  // fetch side
  output logic                  fetch_valid_o,
  output nvp_uop_t              fetch_uop_o,
  output logic [NVP_CMDQ_W-1:0] fetch_slot_o,
  input  logic                  fetch_ready_i,
  input  logic                  release_i,
  input  logic                  squash_i,

  // result slots
  output logic        result_slot_free_o,
  input  logic        result_alloc_i,
  input  logic        result_push_i,
  input  logic [31:0] result_data_i,

  // committed state for the register map
  input  nvp_mode_t                               mode_i,
  output logic                                    mode_wr_valid_o,
  output nvp_mode_t                               mode_wr_o,
  input  nvp_loop_level_t [NVP_LOOP_LEVELS-1:0]   loop_i,
  input  logic [NVP_LOOPBUF_W:0]                  fill_i,
  input  logic                                    filling_i,
  input  nvp_areg_t [NVP_AREGS-1:0]               areg_i,
  input  logic [4:0]                              flags_set_i,

  // status
  input  logic        busy_i,
  input  logic        quiescent_i,
  input  logic        result_wait_i,
  input  logic        trapped_i,
  input  logic        halted_i,
  input  logic        trap_event_i,
  input  logic        halt_event_i,
  input  logic [31:0] trap_cause_i,
  input  logic [31:0] trap_pos_i,
  input  logic [31:0] trap_scalar_i,
  output logic        halt_req_o,
  output logic        resume_req_o,
  output logic        abort_req_o,

  // checker configuration
  output nvp_prot_t [NVP_PROT_REGIONS-1:0] prot_o,
  output nvp_watch_t [NVP_WATCHPOINTS-1:0] watch_o
);
endmodule
