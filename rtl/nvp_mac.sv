module nvp_mac
  import nvp_pkg::*;
#(
  parameter int unsigned Lanes = NVP_LANES
) (
  input  logic clk_i,
  input  logic rst_ni,

  // operands
  input  logic                       opnd_valid_i,
  input  nvp_group_t                 opnd_grp_i,
  input  logic [2:0][Lanes-1:0][31:0] opnd_data_i,
  input  logic [31:0]                opnd_elem_i,
  output logic                       opnd_ready_o,

  // register file write
  output nvp_wrreq_t              wrreq_o,
  output logic [Lanes-1:0][31:0]  wr_data_o,
  input  logic                    wr_gnt_i,

  input  nvp_horizon_t horizon_i,
  input  logic         squash_i,
  output nvp_done_t    done_o,
  output logic         sat_set_o,
  output logic         busy_o
);
endmodule
