// Tightly coupled memory
//
// 128 KiB in 16 word-interleaved banks, each built from two 1024x32 macros,
// with word w in bank w mod 16 at row w / 16. A free-running phase counter
// gives phase 0 of every four cycles on every bank to the AXI slave, used or
// not, and the other three to the core, so core timing never depends on DMA.
// Every macro pin comes from a flop of this unit, through one select at most:
// a core access is granted a cycle ahead of its phase and held in a register
// stage, and the slave plans its slot in phase 3 and takes its read data in
// phase 1. The reset reaches the macros through their enables alone.
`include "nvp_assert.svh"

module nvp_tcm
  import nvp_pkg::*;
  import nvp_tcm_pkg::*;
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

  localparam int unsigned Macros = NVP_TCM_MACROS;
  localparam int unsigned MacroAddrW = NVP_TCM_MACRO_W;
  localparam int unsigned SelectW = NVP_TCM_SELECT_W;
  localparam int unsigned Beats = NVP_AXI_BEATS;

  if (Beats != 8) begin : g_bad_beats
    $error("nvp_tcm: the write data select is written out for eight ring entries");
  end

  // Bank slot phase
  logic [1:0] phase_q;
  logic       grant_phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // A granted access reaches its bank in the next cycle, so phase 3, the
  // cycle ahead of the AXI slot, grants nothing.
  assign grant_phase = phase_q != 2'd3;
  assign core_gnt_o  = grant_phase ? core_req_i : '0;

  // AXI slave
  logic [NVP_TCM_BANKS-1:0][        Macros-1:0] axi_en;
  logic [NVP_TCM_BANKS-1:0]                     axi_we;
  logic [NVP_TCM_BANKS-1:0]                     axi_re;
  logic [NVP_TCM_BANKS-1:0][ NVP_TCM_ROW_W-1:0] axi_row;
  logic [NVP_TCM_BANKS-1:0][              31:0] axi_rdata;
  logic [NVP_TCM_BANKS-1:0][         Beats-1:0] axi_entry;

  // ring entries, one 64-bit word and its strobes each
  logic [        Beats-1:0][NVP_AXI_DATA_W-1:0] entry_data;
  logic [        Beats-1:0][NVP_AXI_STRB_W-1:0] entry_strb;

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
      .bank_re_o      (axi_re),
      .bank_row_o     (axi_row),
      .bank_rdata_i   (axi_rdata),
      .bank_entry_o   (axi_entry),
      .entry_data_o   (entry_data),
      .entry_strb_o   (entry_strb)
  );

  // Banks
  for (genvar b = 0; b < NVP_TCM_BANKS; b++) begin : g_bank
    localparam int unsigned Half = b % 2;
    logic                        core_slot_q;
    logic [    Macros-1:0]       core_en_q;
    logic                        core_we_q;
    logic                        core_re_q;
    logic [   SelectW-1:0]       core_macro_q;
    logic [MacroAddrW-1:0]       core_addr_q;
    logic [          31:0]       core_wdata_q;
    logic                        read_q;
    logic [   SelectW-1:0]       macro_q;
    logic [    Macros-1:0][31:0] macro_rdata;
    logic                        write;
    logic                        read;
    logic [MacroAddrW-1:0]       addr;
    logic [          31:0]       wdata;
    logic [           3:0]       strobes;
    logic [          31:0]       wmask;
    logic [     Beats-1:0][35:0] entry_half;

    // Each bank has its own copy of the slot select, which drives fourteen
    // selects. The keep stops synthesis from merging the sixteen copies back
    // into one flop.
    //
    // The select has no reset, because its clear would land with the skew of
    // the reset tree and could switch the address, write and read pins while
    // a macro is still enabled.
    (* keep *)
    always_ff @(posedge clk_i) begin
      core_slot_q <= grant_phase;
    end

    // Core access stage, enables
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        core_en_q <= '0;
        read_q    <= 1'b0;
        macro_q   <= '0;
      end else begin
        for (int m = 0; m < Macros; m++) begin
          core_en_q[m] <= core_gnt_o[b] && (core_row_i[b][NVP_TCM_ROW_W-1-:SelectW] == SelectW'(m));
        end
        read_q <= core_en_q != '0 && !core_we_q;
        if (core_en_q != '0 && !core_we_q) begin
          macro_q <= core_macro_q;
        end
      end
    end

    // Core access stage, other pins, no reset like the slot select. Nothing
    // reads them but with core_en_q.
    always_ff @(posedge clk_i) begin
      core_we_q    <= core_we_i[b];
      core_re_q    <= !core_we_i[b];
      core_macro_q <= core_row_i[b][NVP_TCM_ROW_W-1-:SelectW];
      core_addr_q  <= core_row_i[b][MacroAddrW-1:0];
      core_wdata_q <= core_wdata_i[b];
    end

    // Core or AXI slot
    assign write = core_slot_q ? core_we_q : axi_we[b];
    assign read  = core_slot_q ? core_re_q : axi_re[b];
    assign addr  = core_slot_q ? core_addr_q : axi_row[b][MacroAddrW-1:0];

    // Write data and strobes. A ring entry is selected in the AXI slot alone,
    // so the core's word is the default and needs no select of its own. The
    // case is parallel, because a priority chain would put eight levels of
    // multiplexer in front of the pins, and that is safe only because the
    // entry mask is one-hot (OneEntryPerBank in nvp_tcm_axi). unique0 would
    // say the same, but Verilator checks it on the random flops before reset.
    for (genvar e = 0; e < Beats; e++) begin : g_entry
      assign entry_half[e] = {entry_data[e][32*Half+:32], entry_strb[e][4*Half+:4]};
    end

    always_comb begin
      {wdata, strobes} = {core_wdata_q, 4'hf};
      (* parallel_case *)
      case (1'b1)
        axi_entry[b][0]: {wdata, strobes} = entry_half[0];
        axi_entry[b][1]: {wdata, strobes} = entry_half[1];
        axi_entry[b][2]: {wdata, strobes} = entry_half[2];
        axi_entry[b][3]: {wdata, strobes} = entry_half[3];
        axi_entry[b][4]: {wdata, strobes} = entry_half[4];
        axi_entry[b][5]: {wdata, strobes} = entry_half[5];
        axi_entry[b][6]: {wdata, strobes} = entry_half[6];
        axi_entry[b][7]: {wdata, strobes} = entry_half[7];
        default: ;
      endcase
    end

    for (genvar k = 0; k < 4; k++) begin : g_byte
      assign wmask[8*k+:8] = {8{strobes[k]}};
    end

    for (genvar m = 0; m < Macros; m++) begin : g_macro
      nvp_ram_1p #(
          .Words(NVP_TCM_MACRO_WORDS),
          .Width(32)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (core_slot_q ? core_en_q[m] : axi_en[b][m]),
          .we_i   (write),
          .re_i   (read),
          .addr_i (addr),
          .wdata_i(wdata),
          .wmask_i(wmask),
          .rdata_o(macro_rdata[m])
      );
    end

    assign core_rvalid_o[b] = read_q;
    assign core_rdata_o[b] = macro_rdata[macro_q];

    // The AXI plan holds its row from phase 0 through the capture in phase 1
    assign axi_rdata[b] = macro_rdata[axi_row[b][NVP_TCM_ROW_W-1-:SelectW]];

    // The first cycle after reset is a phase 0 with the core slot selected
    // and both enables clear
    `NVP_ASSERT(SlotFollowsPhase,
                phase_q != 2'd0 || $past(phase_q) == 2'd3 |-> core_slot_q == (phase_q != 2'd0))
    `NVP_ASSERT(FirstSlotUnused,
                phase_q == 2'd0 && $past(phase_q) != 2'd3 |-> core_en_q == '0 && axi_en[b] == '0)
    `NVP_ASSERT(CoreStageInCoreSlot, core_en_q != '0 |-> core_slot_q)
    `NVP_ASSERT(EntryInAxiSlot, axi_entry[b] != '0 |-> !core_slot_q)
  end

  // The checks sample rst_ni through disable iff, beside the asynchronous
  // resets of the flops, which is intended.
  /* verilator lint_off SYNCASYNCNET */
  `NVP_ASSERT(NoGrantBeforeAxiSlot, !grant_phase |-> core_gnt_o == '0)
  `NVP_ASSERT(GrantsInOtherPhases, grant_phase |-> core_gnt_o == core_req_i)
  `NVP_ASSERT_KNOWN(RequestKnown, core_req_i)
  `NVP_ASSERT_KNOWN(GrantKnown, core_gnt_o)
  `NVP_COVER(RequestBeforeAxiSlot, !grant_phase && core_req_i != '0)
  `NVP_COVER(AxiBankInSlot, phase_q == 2'd0 && axi_en != '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
