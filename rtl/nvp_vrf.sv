module nvp_vrf
  import nvp_pkg::*;
#(
  parameter int unsigned Lanes = NVP_LANES,
  parameter int unsigned Regs = NVP_VREGS,
  parameter int unsigned Groups = NVP_GROUPS
) (
  input  logic clk_i,
  input  logic rst_ni,

  // read side
  input  nvp_rdreq_t [NVP_FUS-1:0]              rdreq_i,
  output logic [NVP_FUS-1:0]                    rd_issued_o,
  output logic [NVP_FUS-1:0]                    opnd_valid_o,
  output nvp_group_t [NVP_FUS-1:0]              opnd_grp_o,
  output logic [NVP_FUS-1:0][2:0][Lanes-1:0][31:0] opnd_data_o,
  output logic [NVP_FUS-1:0][31:0]              opnd_elem_o,
  input  logic [NVP_FUS-1:0]                    opnd_ready_i,

  // write side
  input  nvp_wrreq_t [NVP_WPORTS-1:0]           wrreq_i,
  input  logic [NVP_WPORTS-1:0][Lanes-1:0][31:0] wr_data_i,
  output logic [NVP_WPORTS-1:0]                 wr_gnt_o,
  output nvp_wrdone_t [NVP_BANKS-1:0]           wrdone_o
);
endmodule
