module nvp_loop
  import nvp_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,

  // command FIFO
  input  logic                  fetch_valid_i,
  input  nvp_uop_t              fetch_uop_i,
  input  logic [NVP_CMDQ_W-1:0] fetch_slot_i,
  output logic                  fetch_ready_o,
  output logic                  release_o,

  // result slots
  input  logic        result_slot_free_i,
  output logic        result_alloc_o,
  output logic        result_wait_o,
  output logic        result_push_o,
  output logic [31:0] result_data_o,

  // dispatch
  output logic          disp_valid_o,
  output nvp_dispatch_t disp_o,
  input  logic          disp_ready_i,

  // commit and squash
  input  nvp_commit_t commit_i,
  input  logic        squash_i,

  // mode write from APB
  input  logic      mode_wr_valid_i,
  input  nvp_mode_t mode_wr_i,

  // committed state
  output nvp_mode_t                             mode_o,
  output nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop_o,
  output logic [NVP_LOOPBUF_W:0]                fill_o,
  output logic                                  filling_o,
  output nvp_areg_t [NVP_AREGS-1:0]             areg_o,
  output logic                                  busy_o
);
endmodule
