// Ready bit of every register group
`include "nvp_assert.svh"

module nvp_issue_scoreboard
  import nvp_pkg::*;
#(
    parameter  int unsigned Regs   = NVP_VREGS,
    parameter  int unsigned Groups = NVP_GROUPS,
    parameter  int unsigned Clears = 2 * NVP_FUS,
    localparam int unsigned RegW   = $clog2(Regs),
    localparam int unsigned GroupW = $clog2(Groups)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Clears-1:0]             clear_i,
    input logic [Clears-1:0][  RegW-1:0] clear_reg_i,
    input logic [Clears-1:0][GroupW-1:0] clear_group_i,

    input nvp_wrdone_t [NVP_BANKS-1:0] wrdone_i,
    input logic                        set_all_i,

    output logic [Regs-1:0][Groups-1:0] ready_o
);

  logic [Regs-1:0][Groups-1:0] ready_q;
  logic [Regs-1:0][Groups-1:0] ready_d;
  logic [Regs-1:0][Groups-1:0] clear_mask;
  logic [Regs-1:0][Groups-1:0] set_mask;

  assign ready_o = ready_q;

  // Issue clears, writes set
  always_comb begin
    clear_mask = '0;
    for (int c = 0; c < Clears; c++) begin
      if (clear_i[c]) begin
        clear_mask[clear_reg_i[c]][clear_group_i[c]] = 1'b1;
      end
    end

    set_mask = '0;
    for (int b = 0; b < NVP_BANKS; b++) begin
      if (wrdone_i[b].valid) begin
        set_mask[wrdone_i[b].vreg[RegW-1:0]][wrdone_i[b].group[GroupW-1:0]] = 1'b1;
      end
    end

    ready_d = (ready_q & ~clear_mask) | set_mask;
    if (set_all_i) begin
      ready_d = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '1;
    end else begin
      ready_q <= ready_d;
    end
  end

  // A write only lands on a group that was cleared by its own issue, and no
  // group is cleared twice in one cycle.
  for (genvar b = 0; b < NVP_BANKS; b++) begin : g_write_check
    `NVP_ASSERT(WriteToPendingGroup,
                wrdone_i[b].valid && !set_all_i |->
                !ready_q[wrdone_i[b].vreg[RegW-1:0]][wrdone_i[b].group[GroupW-1:0]])
  end

  for (genvar c = 0; c < Clears; c++) begin : g_clear_check
    `NVP_ASSERT(ClearReadyGroup, clear_i[c] |-> ready_q[clear_reg_i[c]][clear_group_i[c]])
    `NVP_ASSERT(ClearNotWritten, clear_i[c] |-> !set_mask[clear_reg_i[c]][clear_group_i[c]])
    for (genvar d = c + 1; d < Clears; d++) begin : g_pair
      `NVP_ASSERT(ClearOnce,
                  clear_i[c] && clear_i[d] |->
                  (clear_reg_i[c] != clear_reg_i[d]) || (clear_group_i[c] != clear_group_i[d]))
    end
  end

  `NVP_ASSERT_KNOWN(ReadyKnown, ready_q)

endmodule
