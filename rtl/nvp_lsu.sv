module nvp_lsu
  import nvp_pkg::*;
#(
  parameter int unsigned Lanes = NVP_LANES
) (
  input  logic clk_i,
  input  logic rst_ni,

  // operands
  input  logic                        opnd_valid_i,
  input  nvp_group_t                  opnd_grp_i,
  input  logic [2:0][Lanes-1:0][31:0] opnd_data_i,
  output logic                        opnd_ready_o,

  // checks and horizon
  output nvp_clear_t   clear_o,
  input  nvp_horizon_t horizon_i,
  input  logic         squash_i,
  input  nvp_prot_t [NVP_PROT_REGIONS-1:0]  prot_i,
  input  nvp_watch_t [NVP_WATCHPOINTS-1:0] watch_i,

  // register file write
  output nvp_wrreq_t             wrreq_o,
  output logic [Lanes-1:0][31:0] wr_data_o,
  input  logic                   wr_gnt_i,

  output nvp_done_t load_done_o,
  output nvp_done_t store_done_o,

  // TCM core port, one request per bank
  output logic [NVP_TCM_BANKS-1:0]                    tcm_req_o,
  output logic [NVP_TCM_BANKS-1:0]                    tcm_we_o,
  output logic [NVP_TCM_BANKS-1:0][NVP_TCM_ROW_W-1:0] tcm_row_o,
  output logic [NVP_TCM_BANKS-1:0][31:0]              tcm_wdata_o,
  input  logic [NVP_TCM_BANKS-1:0]                    tcm_gnt_i,
  input  logic [NVP_TCM_BANKS-1:0]                    tcm_rvalid_i,
  input  logic [NVP_TCM_BANKS-1:0][31:0]              tcm_rdata_i,

  output logic quiet_o,
  output logic busy_o
);
endmodule
