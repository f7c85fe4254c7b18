// Write arbiter of the register file. Each bank takes one group write per
// cycle, from the binary32 port when it asks for the bank and otherwise from
// the oldest requesting port. The grant goes back to the port in the same
// cycle, and the granted write leaves here for the bank registers in nvp_vrf,
// which hand it to the RAM in the next cycle. Lanes outside the request mask
// keep their old contents.
`include "nvp_assert.svh"

module nvp_vrf_write
  import nvp_pkg::*;
#(
    parameter  int unsigned Lanes  = NVP_LANES,
    parameter  int unsigned Regs   = NVP_VREGS,
    parameter  int unsigned Groups = NVP_GROUPS,
    localparam int unsigned BankW  = $clog2(NVP_BANKS),
    localparam int unsigned RegW   = $clog2(Regs),
    localparam int unsigned WordW  = RegW + $clog2(Groups) - BankW
) (
    input logic clk_i,
    input logic rst_ni,

    input  nvp_wrreq_t  [NVP_WPORTS-1:0]                  wrreq_i,
    input  logic        [NVP_WPORTS-1:0][Lanes-1:0][31:0] wr_data_i,
    output logic        [NVP_WPORTS-1:0]                  wr_gnt_o,

    output logic [NVP_BANKS-1:0]                  wr_en_o,
    output logic [NVP_BANKS-1:0][WordW-1:0]       wr_word_o,
    output logic [NVP_BANKS-1:0][Lanes-1:0]       wr_lane_en_o,
    output logic [NVP_BANKS-1:0][Lanes-1:0][31:0] wr_lane_data_o
);

  logic [NVP_WPORTS-1:0][BankW-1:0] bank;
  logic [NVP_WPORTS-1:0][NVP_WPORTS-1:0] beats;
  logic [NVP_BANKS-1:0][NVP_WPORTS-1:0] candidate;
  logic [NVP_BANKS-1:0][NVP_WPORTS-1:0] win;

  // Target banks
  always_comb begin
    for (int p = 0; p < NVP_WPORTS; p++) begin
      bank[p] = wrreq_i[p].vreg[BankW-1:0] + wrreq_i[p].group[BankW-1:0];
      for (int b = 0; b < NVP_BANKS; b++) begin
        candidate[b][p] = wrreq_i[p].valid && (bank[p] == BankW'(b));
      end
    end
  end

  // Age order between ports
  // The two rotator ports carry the same tag but always write neighbouring
  // registers of one group, which sit in different banks. Any other tie goes
  // to the lower port.
  // The binary32 port goes ahead of older ports. A trapping binary32 group
  // clears only when it enters the WR queue of nvp_fma, so write stalls there
  // would hold back the clears that a trap entry waits for.
  always_comb begin
    beats = '0;
    for (int p = 0; p < NVP_WPORTS; p++) begin
      for (int q = p + 1; q < NVP_WPORTS; q++) begin
        beats[p][q] = nvp_older(wrreq_i[p].tag, wrreq_i[q].tag) ||
            (wrreq_i[p].tag == wrreq_i[q].tag);
        if (p == NVP_WP_FMA) begin
          beats[p][q] = 1'b1;
        end
        if (q == NVP_WP_FMA) begin
          beats[p][q] = 1'b0;
        end
        beats[q][p] = !beats[p][q];
      end
    end
  end

  // Oldest port per bank
  for (genvar b = 0; b < NVP_BANKS; b++) begin : g_pick
    nvp_age_pick #(
        .Requesters(NVP_WPORTS)
    ) u_pick (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .candidate_i(candidate[b]),
        .older_i    (beats),
        .win_o      (win[b])
    );
  end

  // Bank write ports
  always_comb begin
    wr_gnt_o = '0;
    for (int b = 0; b < NVP_BANKS; b++) begin
      wr_en_o[b] = |win[b];
      wr_word_o[b] = '0;
      wr_lane_en_o[b] = '0;
      wr_lane_data_o[b] = '0;
      for (int p = 0; p < NVP_WPORTS; p++) begin
        if (win[b][p]) begin
          wr_gnt_o[p] = 1'b1;
          wr_word_o[b] |= {wrreq_i[p].vreg[RegW-1:0], wrreq_i[p].group[NVP_GROUP_W-1:BankW]};
          wr_lane_en_o[b] |= wrreq_i[p].mask[Lanes-1:0];
          wr_lane_data_o[b] |= wr_data_i[p];
        end
      end
    end
  end

  // Checks
  for (genvar p = 0; p < NVP_WPORTS; p++) begin : g_check
    `NVP_ASSERT(GrantValid, !wr_gnt_o[p] || wrreq_i[p].valid)
    `NVP_ASSERT(RequestStable,
                wrreq_i[p].valid && !wr_gnt_o[p] |=> wrreq_i[p].valid && $stable(
                    wrreq_i[p]
                ) && $stable(
                    wr_data_i[p]
                ))
    `NVP_ASSERT_KNOWN(GrantKnown, wr_gnt_o[p])
  end

  `NVP_ASSERT(FmaNeverWaits, !wrreq_i[NVP_WP_FMA].valid || wr_gnt_o[NVP_WP_FMA])

  for (genvar b = 0; b < NVP_BANKS; b++) begin : g_bank_check
    `NVP_ASSERT(OneWritePerBank, $onehot0(win[b]))
    `NVP_COVER(BankContended, $countones(candidate[b]) > 1)
  end

endmodule
