module nvp_issue
  import nvp_pkg::*;
#(
  parameter int unsigned Lanes = NVP_LANES,
  parameter int unsigned Regs = NVP_VREGS,
  parameter int unsigned Groups = NVP_GROUPS
) (
  input  logic clk_i,
  input  logic rst_ni,

  // dispatch
  input  logic          disp_valid_i,
  input  nvp_dispatch_t disp_i,
  output logic          disp_ready_o,
  output nvp_dispatched_t dispatched_o,

  // group issue through the register file
  output nvp_rdreq_t [NVP_FUS-1:0]     rdreq_o,
  input  logic [NVP_FUS-1:0]           rd_issued_i,
  input  nvp_wrdone_t [NVP_BANKS-1:0]  wrdone_i,

  // completion
  input  nvp_done_t [NVP_DPORTS-1:0] done_i,
  input  nvp_commit_t                commit_i,
  input  logic                       lsu_quiet_i,
  input  logic                       squash_i,
  output logic                       busy_o
);
endmodule
