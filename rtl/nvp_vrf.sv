// Banked vector register file. Every lane has four two-port banks, and group g
// of register r sits in bank (r+g) mod 4 at word 2r + g/4, so all lanes share
// one read arbiter and one write arbiter. Reads and writes are granted per bank
// by age and reach the RAM one cycle later from a register stage beside the
// banks. Read data is collected per unit until the whole group can be handed over.
`include "nvp_assert.svh"

module nvp_vrf
  import nvp_pkg::*;
#(
    parameter int unsigned Lanes  = NVP_LANES,
    parameter int unsigned Regs   = NVP_VREGS,
    parameter int unsigned Groups = NVP_GROUPS
) (
    input logic clk_i,
    // The assertions sample rst_ni synchronously in their disable clause, which
    // is not logic and needs no synchronizer.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // read side
    input  nvp_rdreq_t  [NVP_FUS-1:0]                        rdreq_i,
    output logic        [NVP_FUS-1:0]                        rd_issued_o,
    output logic        [NVP_FUS-1:0]                        rd_started_o,
    input  nvp_squash_t                                      squash_i,
    output logic        [NVP_FUS-1:0]                        opnd_valid_o,
    output nvp_group_t  [NVP_FUS-1:0]                        opnd_grp_o,
    output logic        [NVP_FUS-1:0][ 2:0][Lanes-1:0][31:0] opnd_data_o,
    output logic        [NVP_FUS-1:0][31:0]                  opnd_elem_o,
    input  logic        [NVP_FUS-1:0]                        opnd_ready_i,
    output logic        [NVP_FUS-1:0][ 1:0]                  opnd_held_o,

    // write side
    input  nvp_wrreq_t  [NVP_WPORTS-1:0]                  wrreq_i,
    input  logic        [NVP_WPORTS-1:0][Lanes-1:0][31:0] wr_data_i,
    output logic        [NVP_WPORTS-1:0]                  wr_gnt_o,
    output nvp_wrdone_t [ NVP_BANKS-1:0]                  wrdone_o,
    output logic                                          wr_busy_o
);

  localparam int unsigned Opnds = 4;
  localparam int unsigned BankW = $clog2(NVP_BANKS);
  localparam int unsigned Words = Regs * Groups / NVP_BANKS;
  localparam int unsigned WordW = $clog2(Words);
  localparam int unsigned RegW = $clog2(Regs);

  // Only MAC, FMA and the rotator read VS3, and only MAC and FMA read an
  // element operand, so the other collectors leave those out.
  localparam logic [NVP_FUS-1:0] ThirdSource = NVP_FUS'((1 << NVP_FU_MAC) | (1 << NVP_FU_FMA) |
                                                         (1 << NVP_FU_ROT));
  localparam logic [NVP_FUS-1:0] ElemRead = NVP_FUS'((1 << NVP_FU_MAC) | (1 << NVP_FU_FMA));

  if (Groups != NVP_GROUPS || Regs < NVP_BANKS || Regs > NVP_VREGS || (Regs & (Regs - 1)) != 0 ||
      Lanes < 1 || Lanes > NVP_LANES) begin : g_bad_size
    $error("nvp_vrf: unsupported size");
  end

  logic [NVP_FUS-1:0] space;
  logic [NVP_FUS-1:0] start;
  logic [NVP_FUS-1:0] cancel;
  logic [NVP_FUS-1:0][Opnds-1:0] grant;
  logic [NVP_FUS-1:0][Opnds-1:0][BankW-1:0] grant_bank;

  logic [NVP_BANKS-1:0] rd_en;
  logic [NVP_BANKS-1:0][WordW-1:0] rd_word;
  logic [NVP_BANKS-1:0][Lanes-1:0][31:0] rd_data;

  logic [NVP_BANKS-1:0] wr_en;
  logic [NVP_BANKS-1:0][WordW-1:0] wr_word;
  logic [NVP_BANKS-1:0][Lanes-1:0] wr_lane_en;
  logic [NVP_BANKS-1:0][Lanes-1:0][31:0] wr_lane_data;

  logic [NVP_BANKS-1:0] rd_en_q;
  logic [NVP_BANKS-1:0][WordW-1:0] rd_word_q;
  logic [NVP_BANKS-1:0] wr_en_q;
  logic [NVP_BANKS-1:0][WordW-1:0] wr_word_q;
  logic [NVP_BANKS-1:0][Lanes-1:0] wr_lane_en_q;
  logic [NVP_BANKS-1:0][Lanes-1:0][31:0] wr_data_q;

  // Read arbitration
  nvp_vrf_read #(
      .Regs       (Regs),
      .Groups     (Groups),
      .ThirdSource(ThirdSource),
      .ElemRead   (ElemRead)
  ) u_read (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rdreq_i  (rdreq_i),
      .space_i  (space),
      .issued_o (rd_issued_o),
      .start_o  (start),
      .started_o(rd_started_o),
      .cancel_o (cancel),
      .grant_o  (grant),
      .bank_o   (grant_bank),
      .rd_en_o  (rd_en),
      .rd_word_o(rd_word)
  );

  // Operand collectors
  for (genvar f = 0; f < NVP_FUS; f++) begin : g_unit
    nvp_vrf_collect #(
        .Lanes  (Lanes),
        .Unit   (f),
        .Sources(ThirdSource[f] ? 3 : 2),
        .HasElem(ElemRead[f])
    ) u_collect (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .grp_i       (rdreq_i[f].grp),
        .elem_lane_i (rdreq_i[f].elem_lane),
        .start_i     (start[f]),
        .grant_i     (grant[f]),
        .bank_i      (grant_bank[f]),
        .issued_i    (rd_issued_o[f]),
        .squash_i    (squash_i),
        .cancel_i    (cancel[f]),
        .space_o     (space[f]),
        .bank_data_i (rd_data),
        .opnd_valid_o(opnd_valid_o[f]),
        .opnd_grp_o  (opnd_grp_o[f]),
        .opnd_data_o (opnd_data_o[f]),
        .opnd_elem_o (opnd_elem_o[f]),
        .opnd_ready_i(opnd_ready_i[f]),
        .held_o      (opnd_held_o[f])
    );
  end

  // Write arbitration
  nvp_vrf_write #(
      .Lanes (Lanes),
      .Regs  (Regs),
      .Groups(Groups)
  ) u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wrreq_i       (wrreq_i),
      .wr_data_i     (wr_data_i),
      .wr_gnt_o      (wr_gnt_o),
      .wr_en_o       (wr_en),
      .wr_word_o     (wr_word),
      .wr_lane_en_o  (wr_lane_en),
      .wr_lane_data_o(wr_lane_data)
  );

  // Bank registers
  // Every macro input comes straight from a flop here, because the macros ask
  // for up to 0.94 ns of hold and a path from an input port would carry the
  // hold repair into same-cycle paths. Reads and writes take the same extra
  // cycle, so the scoreboard's spacing of a read and a write of one word holds
  // at the banks as it does at the grants. A reset drops a write held here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q <= '0;
      wr_en_q <= '0;
      wr_lane_en_q <= '0;
    end else begin
      rd_en_q <= rd_en;
      wr_en_q <= wr_en;
      wr_lane_en_q <= wr_lane_en;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_word_q <= rd_word;
    wr_word_q <= wr_word;
    wr_data_q <= wr_lane_data;
  end

  // Write done
  // The register and group follow from the bank and the word, so the stage
  // keeps only the word.
  always_comb begin
    for (int b = 0; b < NVP_BANKS; b++) begin
      logic [RegW-1:0] vreg;
      vreg = wr_word_q[b][WordW-1-:RegW];
      wrdone_o[b].valid = wr_en_q[b];
      wrdone_o[b].vreg = NVP_VREG_W'(vreg);
      wrdone_o[b].group = {wr_word_q[b][WordW-RegW-1:0], BankW'(BankW'(b) - vreg[BankW-1:0])};
    end
  end

  assign wr_busy_o = |wr_en_q;

  // Banks
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    for (genvar b = 0; b < NVP_BANKS; b++) begin : g_bank
      nvp_ram_2p #(
          .Words(Words),
          .Width(32)
      ) u_ram (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .rd_en_i  (rd_en_q[b]),
          .rd_addr_i(rd_word_q[b]),
          .rd_data_o(rd_data[b][l]),
          .wr_en_i  (wr_lane_en_q[b][l]),
          .wr_addr_i(wr_word_q[b]),
          .wr_data_i(wr_data_q[b][l])
      );
    end
  end

  // Checks
  // The scoreboard never lets a group be read and written in one cycle. The
  // banks have no conflict handling, so we check it here on the bank
  // registers, whatever the write mask.
  for (genvar b = 0; b < NVP_BANKS; b++) begin : g_bank_check
    `NVP_ASSERT(SameWordReadWrite, !(rd_en_q[b] && wr_en_q[b] && (rd_word_q[b] == wr_word_q[b])))
    `NVP_ASSERT_KNOWN(WriteDoneKnown, wrdone_o[b].valid)
  end

  for (genvar f = 0; f < NVP_FUS; f++) begin : g_unit_check
    // A request that holds grants stays unchanged until it issues, unless a
    // trap entry withdraws it.
    `NVP_ASSERT(RequestStable,
                rdreq_i[f].valid && !rd_issued_o[f] && (|grant[f]) |=> !rdreq_i[f].valid || $stable(
                    rdreq_i[f]
                ))
    `NVP_ASSERT(OutputStable,
                opnd_valid_o[f] && !opnd_ready_i[f] && !squash_i.valid |=> opnd_valid_o[f] && $stable(
                    opnd_grp_o[f]
                ) && $stable(
                    opnd_data_o[f]
                ) && $stable(
                    opnd_elem_o[f]
                ))
    `NVP_ASSERT(ElementWithoutSecond,
                rdreq_i[f].valid && rdreq_i[f].elem_en |-> !rdreq_i[f].src_en[1])
    for (genvar h = f + 1; h < NVP_FUS; h++) begin : g_other
      `NVP_ASSERT(
          ReadTagsDistinct,
          !(rdreq_i[f].valid && rdreq_i[h].valid && (rdreq_i[f].grp.tag == rdreq_i[h].grp.tag)))
    end
  end

endmodule
