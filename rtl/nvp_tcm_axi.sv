// AXI4 slave of the TCM
//
// The read and write sides each run their bursts in order through an
// eight-beat ring. One cycle ahead of the AXI slot (phase 3) we plan the slot:
// the side that has priority takes every waiting beat it can, the other side
// takes the longest run of its waiting beats that needs none of those banks,
// and priority alternates from slot to slot. The plan is registered, so in
// phase 0 the banks are driven from flops through selects alone, and read
// data is taken from the banks in phase 1.
`include "nvp_assert.svh"

module nvp_tcm_axi
  import nvp_pkg::*;
  import nvp_tcm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [1:0] phase_i,

    // AXI4 slave
    input  logic [  NVP_AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [NVP_AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [               7:0] s_axi_awlen_i,
    input  logic [               2:0] s_axi_awsize_i,
    input  logic [               1:0] s_axi_awburst_i,
    input  logic                      s_axi_awlock_i,
    input  logic [               3:0] s_axi_awcache_i,
    input  logic [               2:0] s_axi_awprot_i,
    input  logic [               3:0] s_axi_awqos_i,
    input  logic                      s_axi_awvalid_i,
    output logic                      s_axi_awready_o,
    input  logic [NVP_AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [NVP_AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                      s_axi_wlast_i,
    input  logic                      s_axi_wvalid_i,
    output logic                      s_axi_wready_o,
    output logic [  NVP_AXI_ID_W-1:0] s_axi_bid_o,
    output logic [               1:0] s_axi_bresp_o,
    output logic                      s_axi_bvalid_o,
    input  logic                      s_axi_bready_i,
    input  logic [  NVP_AXI_ID_W-1:0] s_axi_arid_i,
    input  logic [NVP_AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [               7:0] s_axi_arlen_i,
    input  logic [               2:0] s_axi_arsize_i,
    input  logic [               1:0] s_axi_arburst_i,
    input  logic                      s_axi_arlock_i,
    input  logic [               3:0] s_axi_arcache_i,
    input  logic [               2:0] s_axi_arprot_i,
    input  logic [               3:0] s_axi_arqos_i,
    input  logic                      s_axi_arvalid_i,
    output logic                      s_axi_arready_o,
    output logic [  NVP_AXI_ID_W-1:0] s_axi_rid_o,
    output logic [NVP_AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [               1:0] s_axi_rresp_o,
    output logic                      s_axi_rlast_o,
    output logic                      s_axi_rvalid_o,
    input  logic                      s_axi_rready_i,

    // banks in the AXI slot, held from the plan to the next plan
    output logic [NVP_TCM_BANKS-1:0][NVP_TCM_MACROS-1:0] bank_en_o,
    output logic [NVP_TCM_BANKS-1:0]                     bank_we_o,
    output logic [NVP_TCM_BANKS-1:0]                     bank_re_o,
    output logic [NVP_TCM_BANKS-1:0][ NVP_TCM_ROW_W-1:0] bank_row_o,
    input  logic [NVP_TCM_BANKS-1:0][              31:0] bank_rdata_i,

    // ring entry that each bank writes, set in the slot alone
    output logic [NVP_TCM_BANKS-1:0][ NVP_AXI_BEATS-1:0] bank_entry_o,
    output logic [NVP_AXI_BEATS-1:0][NVP_AXI_DATA_W-1:0] entry_data_o,
    output logic [NVP_AXI_BEATS-1:0][NVP_AXI_STRB_W-1:0] entry_strb_o
);

  localparam int unsigned Beats = NVP_AXI_BEATS;
  localparam int unsigned Banks = NVP_TCM_BANKS;
  localparam logic [1:0] PhaseSlot = 2'd0;
  localparam logic [1:0] PhaseCapture = 2'd1;
  localparam logic [1:0] PhasePlan = 2'd3;

  logic plan;
  logic slot;
  logic capture;

  assign plan = phase_i == PhasePlan;
  assign slot = phase_i == PhaseSlot;
  assign capture = phase_i == PhaseCapture;

  // Cache, protection and QoS carry no meaning here, and an exclusive access
  // is served as a normal one.
  logic unused_attributes;
  assign unused_attributes = ^{s_axi_awlock_i, s_axi_awcache_i, s_axi_awprot_i, s_axi_awqos_i,
                               s_axi_arlock_i, s_axi_arcache_i, s_axi_arprot_i, s_axi_arqos_i};

  nvp_axi_addr_t ar;
  nvp_axi_addr_t aw;

  assign ar = '{
          id: s_axi_arid_i,
          addr: s_axi_araddr_i,
          len: s_axi_arlen_i,
          size: s_axi_arsize_i,
          burst: s_axi_arburst_i
      };
  assign aw = '{
          id: s_axi_awid_i,
          addr: s_axi_awaddr_i,
          len: s_axi_awlen_i,
          size: s_axi_awsize_i,
          burst: s_axi_awburst_i
      };

  // Read and write sides
  logic          [       Beats-1:0]                     read_valid;
  nvp_axi_beat_t [       Beats-1:0]                     read_beat;
  logic          [       Beats-1:0]                     write_valid;
  nvp_axi_beat_t [       Beats-1:0]                     write_beat;
  logic          [       Beats-1:0][NVP_AXI_BEAT_W-1:0] write_entry;
  logic          [NVP_AXI_BEAT_W:0]                     read_count;
  logic          [NVP_AXI_BEAT_W:0]                     write_count;
  logic                                                 write_all_planned;

  nvp_tcm_axi_read u_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ar_i             (ar),
      .arvalid_i        (s_axi_arvalid_i),
      .arready_o        (s_axi_arready_o),
      .rid_o            (s_axi_rid_o),
      .rdata_o          (s_axi_rdata_o),
      .rresp_o          (s_axi_rresp_o),
      .rlast_o          (s_axi_rlast_o),
      .rvalid_o         (s_axi_rvalid_o),
      .rready_i         (s_axi_rready_i),
      .candidate_valid_o(read_valid),
      .candidate_o      (read_beat),
      .plan_i           (plan),
      .plan_count_i     (read_count),
      .capture_i        (capture),
      .bank_rdata_i     (bank_rdata_i)
  );

  nvp_tcm_axi_write u_write (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .aw_i             (aw),
      .awvalid_i        (s_axi_awvalid_i),
      .awready_o        (s_axi_awready_o),
      .wdata_i          (s_axi_wdata_i),
      .wstrb_i          (s_axi_wstrb_i),
      .wlast_i          (s_axi_wlast_i),
      .wvalid_i         (s_axi_wvalid_i),
      .wready_o         (s_axi_wready_o),
      .bid_o            (s_axi_bid_o),
      .bresp_o          (s_axi_bresp_o),
      .bvalid_o         (s_axi_bvalid_o),
      .bready_i         (s_axi_bready_i),
      .candidate_valid_o(write_valid),
      .candidate_o      (write_beat),
      .candidate_entry_o(write_entry),
      .plan_i           (plan),
      .plan_count_i     (write_count),
      .all_planned_i    (write_all_planned),
      .slot_i           (slot),
      .entry_data_o     (entry_data_o),
      .entry_strb_o     (entry_strb_o)
  );

  // Slot plan
  logic                                write_first_q;
  logic [Beats-1:0][        Banks-1:0] read_banks;
  logic [Beats-1:0][        Banks-1:0] write_banks;
  logic [Beats-1:0][NVP_TCM_ROW_W-1:0] read_rows;
  logic [Beats-1:0][NVP_TCM_ROW_W-1:0] write_rows;
  logic [Banks-1:0]                    read_all;
  logic [Banks-1:0]                    write_all;
  logic [Beats-1:0]                    read_take;
  logic [Beats-1:0]                    write_take;

  always_comb begin
    read_all  = '0;
    write_all = '0;
    for (int i = 0; i < Beats; i++) begin
      read_banks[i]  = '0;
      write_banks[i] = '0;
      read_rows[i]   = read_beat[i].dword[NVP_AXI_DWORD_W-1-:NVP_TCM_ROW_W];
      write_rows[i]  = write_beat[i].dword[NVP_AXI_DWORD_W-1-:NVP_TCM_ROW_W];
      if (!read_beat[i].error) begin
        read_banks[i] = nvp_axi_banks(read_beat[i].dword[NVP_TCM_BANK_W-2:0], read_beat[i].words);
      end
      if (!write_beat[i].error) begin
        write_banks[i] =
            nvp_axi_banks(write_beat[i].dword[NVP_TCM_BANK_W-2:0], write_beat[i].words);
      end
      if (read_valid[i]) read_all = read_all | read_banks[i];
      if (write_valid[i]) write_all = write_all | write_banks[i];
    end
  end

  // Beats of one read burst within a plan never need one bank at two rows,
  // but beats of two bursts can, so the read run stops at a beat whose bank
  // pair an earlier beat uses at another row. Several beats may share a read.
  // Two write beats in one bank would need a byte merge, so the write run
  // stops at any bank it already uses (a narrow WRAP that comes back to a
  // word it has not written yet, or a later burst on the same banks).
  logic [Beats-1:0] read_clash;

  always_comb begin
    for (int i = 0; i < Beats; i++) begin
      read_clash[i] = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (!read_beat[i].error && !read_beat[j].error &&
            read_beat[i].dword[NVP_TCM_BANK_W-2:0] == read_beat[j].dword[NVP_TCM_BANK_W-2:0] &&
            read_rows[i] != read_rows[j]) begin
          read_clash[i] = 1'b1;
        end
      end
    end
  end

  // A beat is taken only with every beat before it, so the banks of all
  // earlier beats count as used. Each beat's own test then needs no result of
  // the beats before it, and only the final AND runs along the ring.
  logic [Beats-1:0] read_fits;
  logic [Beats-1:0] write_fits;

  always_comb begin
    logic [Banks-1:0] write_before;
    write_before = '0;
    for (int i = 0; i < Beats; i++) begin
      read_fits[i] = read_valid[i] && !read_clash[i] &&
                     (!write_first_q || (read_banks[i] & write_all) == '0);
      write_fits[i] = write_valid[i] && (write_banks[i] & write_before) == '0 &&
                      (write_first_q || (write_banks[i] & read_all) == '0);
      write_before = write_before | write_banks[i];
    end
  end

  always_comb begin
    logic read_run;
    logic write_run;
    read_run    = 1'b1;
    write_run   = 1'b1;
    read_count  = '0;
    write_count = '0;
    for (int i = 0; i < Beats; i++) begin
      read_run      = read_run && read_fits[i];
      write_run     = write_run && write_fits[i];
      read_take[i]  = read_run;
      write_take[i] = write_run;
      read_count    = read_count + (NVP_AXI_BEAT_W + 1)'(read_run);
      write_count   = write_count + (NVP_AXI_BEAT_W + 1)'(write_run);
    end
  end

  assign write_all_planned = write_take == write_valid;

  // Bank settings for the slot. A written bank gets its ring entry one-hot,
  // so that each flop drives the data and strobe select of one entry alone.
  logic [Banks-1:0]                     read_en_d;
  logic [Banks-1:0]                     write_en_d;
  logic [Banks-1:0][ NVP_TCM_ROW_W-1:0] row_d;
  logic [Banks-1:0][         Beats-1:0] entry_d;
  logic [Banks-1:0][NVP_TCM_MACROS-1:0] enable_d;
  logic [Banks-1:0]                     read_en_q;
  logic [Banks-1:0]                     write_en_q;
  logic [Banks-1:0][ NVP_TCM_ROW_W-1:0] row_q;
  logic [Banks-1:0][         Beats-1:0] entry_q;
  logic [Banks-1:0][NVP_TCM_MACROS-1:0] enable_q;

  always_comb begin
    read_en_d = '0;
    write_en_d = '0;
    row_d = '0;
    entry_d = '0;
    for (int b = 0; b < Banks; b++) begin
      for (int i = 0; i < Beats; i++) begin
        if (read_take[i] && read_banks[i][b]) begin
          read_en_d[b] = 1'b1;
          row_d[b] = row_d[b] | read_rows[i];
        end
        if (write_take[i] && write_banks[i][b]) begin
          write_en_d[b] = 1'b1;
          row_d[b] = row_d[b] | write_rows[i];
          entry_d[b][write_entry[i]] = 1'b1;
        end
      end
      for (int m = 0; m < NVP_TCM_MACROS; m++) begin
        enable_d[b][m] = (read_en_d[b] || write_en_d[b]) &&
            row_d[b][NVP_TCM_ROW_W-1-:NVP_TCM_SELECT_W] == NVP_TCM_SELECT_W'(m);
      end
    end
  end

  // Plan state and macro enables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_first_q <= 1'b0;
      enable_q <= '0;
    end else if (plan) begin
      write_first_q <= !write_first_q;
      enable_q <= enable_d;
    end
  end

  // Other bank pins, no reset, because only A_MEN may follow the reset's
  // assertion. They matter only while enable_q is set, which the same plan
  // loads. The entries clear after the slot, so that nvp_tcm can use them as
  // the write data selects with the core's word as default.
  always_ff @(posedge clk_i) begin
    entry_q <= '0;
    if (plan) begin
      read_en_q <= read_en_d;
      write_en_q <= write_en_d;
      row_q <= row_d;
      entry_q <= entry_d;
    end
  end

  // Banks in phase 0. nvp_tcm passes these on in the slot alone.
  assign bank_en_o = enable_q;
  assign bank_we_o = write_en_q;
  assign bank_re_o = read_en_q;
  assign bank_row_o = row_q;
  assign bank_entry_o = entry_q;

`ifndef SYNTHESIS
  logic row_clash;

  always_comb begin
    row_clash = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      logic writer;
      writer = 1'b0;
      for (int i = 0; i < Beats; i++) begin
        if (write_take[i] && write_banks[i][b]) begin
          row_clash = row_clash || writer;
          writer = 1'b1;
        end
        if (read_take[i] && read_banks[i][b] && row_d[b] != read_rows[i]) begin
          row_clash = 1'b1;
        end
        if (write_take[i] && write_banks[i][b] && row_d[b] != write_rows[i]) begin
          row_clash = 1'b1;
        end
      end
    end
  end

  `NVP_ASSERT(OneRowPerBank, plan |-> !row_clash)
`endif
  // Checked through reset as well, from the edge after a reset edge on, so
  // that the random flops of a simulation started in reset are not sampled.
  // The edge at which the reset ends is included.
  `NVP_ASSERT(NoReadyInReset, !rst_ni |=> !(s_axi_awready_o || s_axi_wready_o || s_axi_arready_o),
              clk_i, 1'b1)
  `NVP_ASSERT(NoBankInReset, !rst_ni |=> bank_en_o == '0, clk_i, 1'b1)
  `NVP_ASSERT(BankReadOrWrite, (read_en_d & write_en_d) == '0)
  for (genvar b = 0; b < Banks; b++) begin : g_check
    `NVP_ASSERT(OneEntryPerBank, $onehot0(entry_q[b]))
    `NVP_ASSERT(EntryOnWrite, slot && enable_q[b] != '0 |-> write_en_q[b] == (entry_q[b] != '0))
    `NVP_ASSERT(EntryOnEnabledBank, entry_q[b] != '0 |-> enable_q[b] != '0)
    `NVP_ASSERT(EntryInSlotOnly, !slot |-> entry_q[b] == '0)
    `NVP_ASSERT(OneMacroPerBank, $onehot0(enable_q[b]))
    `NVP_ASSERT(ReadEnableOnRead, enable_q[b] != '0 |-> read_en_q[b] == !write_en_q[b])
    `NVP_ASSERT(ReadEnablePlanned, plan |-> read_en_d[b] == (enable_d[b] != '0 && !write_en_d[b]))
  end
  `NVP_ASSERT(ReadPriorityTakesAll,
              plan && !write_first_q && (read_clash & read_valid) == '0 |-> read_take == read_valid)
  `NVP_COVER(BothInOneSlot, plan && read_count != '0 && write_count != '0)
  `NVP_COVER(ReadCutShort, plan && write_first_q && read_take != read_valid)
  `NVP_COVER(WriteCutShort, plan && !write_first_q && write_take != write_valid)
  `NVP_COVER(WriteStopsAtOwnBank, plan && write_first_q && write_take != write_valid)
  `NVP_COVER(ReadStopsAtRowClash, plan && (read_clash & read_valid) != '0)

endmodule
