module nvp_trap
  import nvp_pkg::*;
#(
  parameter int unsigned Groups = NVP_GROUPS
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  nvp_dispatched_t                dispatched_i,
  input  nvp_clear_t [NVP_CPORTS-1:0]    clear_i,
  output nvp_horizon_t                   horizon_o,
  output nvp_commit_t                    commit_o,
  output logic                           squash_o,

  // host control
  input  logic        irq_req_i,
  input  logic        halt_req_i,
  input  logic        resume_req_i,
  input  logic        abort_req_i,
  output logic        trapped_o,
  output logic        halted_o,
  output logic        trap_event_o,
  output logic        halt_event_o,
  output logic [31:0] trap_cause_o,
  output logic [31:0] trap_pos_o,
  output logic [31:0] trap_scalar_o,
  output logic        busy_o
);
endmodule
