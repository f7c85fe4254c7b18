// Tightly coupled memory
//
// 128 KiB in 16 word-interleaved banks, each built from two 1024x32 macros,
// with word w in bank w mod 16 at row w / 16. A free-running phase counter
// gives phase 0 of every four cycles on every bank to the AXI slave, used or
// not, and the other three to the core, so core timing never depends on DMA.
// The slave plans each slot in phase 3 and takes its read data in phase 1.
`include "nvp_assert.svh"

module nvp_tcm
  import nvp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // core port
    input  logic [NVP_TCM_BANKS-1:0]                    core_req_i,
    input  logic [NVP_TCM_BANKS-1:0]                    core_we_i,
    input  logic [NVP_TCM_BANKS-1:0][NVP_TCM_ROW_W-1:0] core_row_i,
    input  logic [NVP_TCM_BANKS-1:0][             31:0] core_wdata_i,
    output logic [NVP_TCM_BANKS-1:0]                    core_gnt_o,
    output logic [NVP_TCM_BANKS-1:0]                    core_rvalid_o,
    output logic [NVP_TCM_BANKS-1:0][             31:0] core_rdata_o,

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
    input  logic                        s_axi_rready_i
);

  localparam int unsigned Macros = NVP_TCM_BANK_WORDS / NVP_TCM_MACRO_WORDS;
  localparam int unsigned MacroAddrW = $clog2(NVP_TCM_MACRO_WORDS);

  // Bank slot phase
  logic [1:0] phase_q;
  logic       core_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign core_slot  = phase_q != 2'd0;
  assign core_gnt_o = core_slot ? core_req_i : '0;

  // AXI slave
  logic [NVP_TCM_BANKS-1:0]                    axi_en;
  logic [NVP_TCM_BANKS-1:0]                    axi_we;
  logic [NVP_TCM_BANKS-1:0][NVP_TCM_ROW_W-1:0] axi_row;
  logic [NVP_TCM_BANKS-1:0][             31:0] axi_wdata;
  logic [NVP_TCM_BANKS-1:0][             31:0] axi_wmask;
  logic [NVP_TCM_BANKS-1:0][             31:0] axi_rdata;

  nvp_tcm_axi u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .phase_i        (phase_q),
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
      .bank_en_o      (axi_en),
      .bank_we_o      (axi_we),
      .bank_row_o     (axi_row),
      .bank_wdata_o   (axi_wdata),
      .bank_wmask_o   (axi_wmask),
      .bank_rdata_i   (axi_rdata)
  );

  // Banks
  for (genvar b = 0; b < NVP_TCM_BANKS; b++) begin : g_bank
    logic                           read_q;
    logic                           macro_q;
    logic [       Macros-1:0][31:0] macro_rdata;
    logic                           enable;
    logic                           write;
    logic [NVP_TCM_ROW_W-1:0]       row;
    logic [             31:0]       wdata;
    logic [             31:0]       wmask;

    assign enable = core_gnt_o[b] || axi_en[b];
    assign write = core_slot ? core_we_i[b] : axi_we[b];
    assign row = core_slot ? core_row_i[b] : axi_row[b];
    assign wdata = core_slot ? core_wdata_i[b] : axi_wdata[b];
    assign wmask = core_slot ? '1 : axi_wmask[b];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q  <= 1'b0;
        macro_q <= 1'b0;
      end else begin
        read_q <= core_gnt_o[b] && !core_we_i[b];
        if (core_gnt_o[b] && !core_we_i[b]) begin
          macro_q <= core_row_i[b][NVP_TCM_ROW_W-1];
        end
      end
    end

    for (genvar m = 0; m < Macros; m++) begin : g_macro
      nvp_ram_1p #(
          .Words(NVP_TCM_MACRO_WORDS),
          .Width(32)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (enable && (row[NVP_TCM_ROW_W-1] == 1'(m))),
          .we_i   (write),
          .addr_i (row[MacroAddrW-1:0]),
          .wdata_i(wdata),
          .wmask_i(wmask),
          .rdata_o(macro_rdata[m])
      );
    end

    assign core_rvalid_o[b] = read_q;
    assign core_rdata_o[b] = macro_rdata[macro_q];

    // The AXI plan holds its row from phase 0 through the capture in phase 1
    assign axi_rdata[b] = macro_rdata[axi_row[b][NVP_TCM_ROW_W-1]];
  end

  // The checks sample rst_ni through disable iff, beside the asynchronous
  // resets of the flops, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  `NVP_ASSERT(AxiSlotIdle, !core_slot |-> core_gnt_o == '0)
  `NVP_ASSERT(CoreSlotGrants, core_slot |-> core_gnt_o == core_req_i)
  `NVP_ASSERT_KNOWN(RequestKnown, core_req_i)
  `NVP_ASSERT_KNOWN(GrantKnown, core_gnt_o)
  `NVP_ASSERT(AxiOnlyInSlot, core_slot |-> axi_en == '0)
  `NVP_COVER(RequestInAxiSlot, !core_slot && core_req_i != '0)
  `NVP_COVER(AxiBankInSlot, axi_en != '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
