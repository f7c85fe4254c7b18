// Operand collector of one functional unit. Read data leaves the banks two
// cycles after each grant, one for the bank registers and one for the RAM, and
// is written into the entry that the request took at its first grant. The
// entry is handed to the unit once the last operand has landed, and we keep
// three entries so that a unit that takes every group still gets one group per
// cycle.
`include "nvp_assert.svh"

module nvp_vrf_collect
  import nvp_pkg::*;
#(
    parameter  int unsigned Lanes   = NVP_LANES,
    parameter  int unsigned Unit    = NVP_FU_MAC,
    // source registers the unit's instructions can read, and whether they
    // can read an element operand
    parameter  int unsigned Sources = 3,
    parameter  bit          HasElem = 1'b1,
    localparam int unsigned Opnds   = 4,
    localparam int unsigned BankW   = $clog2(NVP_BANKS)
) (
    input logic clk_i,
    input logic rst_ni,

    // request side
    input  nvp_group_t                              grp_i,
    input  logic        [NVP_LANE_W-1:0]            elem_lane_i,
    input  logic                                    start_i,
    input  logic        [     Opnds-1:0]            grant_i,
    input  logic        [     Opnds-1:0][BankW-1:0] bank_i,
    input  logic                                    issued_i,
    output logic                                    space_o,
    input  nvp_squash_t                             squash_i,
    input  logic                                    cancel_i,

    input logic [NVP_BANKS-1:0][Lanes-1:0][31:0] bank_data_i,

    // unit side
    output logic                               opnd_valid_o,
    output nvp_group_t                         opnd_grp_o,
    output logic       [ 2:0][Lanes-1:0][31:0] opnd_data_o,
    output logic       [31:0]                  opnd_elem_o,
    input  logic                               opnd_ready_i,
    output logic       [ 1:0]                  held_o
);

  localparam int unsigned Depth = 3;
  localparam int unsigned Elem = Opnds - 1;

  typedef logic [$clog2(Depth)-1:0] entry_t;
  typedef logic [$clog2(Depth+1)-1:0] count_t;
  typedef logic [BankW-1:0] bank_t;

  function automatic entry_t next_entry(entry_t entry);
    return (entry == entry_t'(Depth - 1)) ? '0 : entry + 1'b1;
  endfunction

  count_t count_q;
  entry_t fill_q;
  entry_t head_q;
  logic [Depth-1:0] full_q;
  logic [Depth-1:0] killed_q;

  // reads at the bank registers, then landing
  logic [Sources-1:0] read_q;
  bank_t [Sources-1:0] read_bank_q;
  entry_t read_entry_q;
  logic read_seal_q;
  logic [Sources-1:0] land_q;
  bank_t [Sources-1:0] land_bank_q;
  entry_t land_entry_q;
  logic seal_q;

  nvp_group_t grp_in;
  nvp_group_t [Depth-1:0] grp_q;
  logic [Sources-1:0][Lanes-1:0][31:0] landing;
  logic [Depth-1:0][Sources-1:0][Lanes-1:0][31:0] data_q;

  logic pop;
  logic drop;

  // Entry bookkeeping
  // A pop frees its entry at the clock edge, and read data granted in this
  // cycle lands two edges later, so the popped entry counts as free now. This
  // puts opnd_ready_i on the path to the grant. Squashed entries stay in order
  // behind the kept ones and leave unseen.
  assign pop = opnd_valid_o && opnd_ready_i;
  assign drop = full_q[head_q] && killed_q[head_q];
  assign space_o = (count_q < count_t'(Depth)) || pop || drop;

  // A request withdrawn after some of its grants gives its entry back, and
  // whatever of it lands is overwritten by the next request, whose own reads
  // land at least two cycles later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      fill_q <= '0;
      head_q <= '0;
      full_q <= '0;
      killed_q <= '0;
    end else begin
      count_q <= count_q + count_t'(start_i) - count_t'(pop || drop) - count_t'(cancel_i);
      if (issued_i) begin
        fill_q <= next_entry(fill_q);
        killed_q[fill_q] <= 1'b0;
      end
      if (pop || drop) begin
        head_q <= next_entry(head_q);
        full_q[head_q] <= 1'b0;
      end
      if (squash_i.valid) begin
        for (int e = 0; e < Depth; e++) begin
          if (nvp_squash_mask(squash_i, grp_q[e].tag, grp_q[e].group, grp_q[e].mask) == '0) begin
            killed_q[e] <= 1'b1;
          end
        end
      end
      if (seal_q) begin
        full_q[land_entry_q] <= 1'b1;
      end
    end
  end

  // Reads in flight, with their banks and entry. An instruction that reads
  // an element operand has no VS2 operand, so the element's whole bank row
  // lands in the VS2 place and the lane is picked on the way out. The entry
  // is sealed in the cycle its last read lands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      read_bank_q <= '0;
      read_entry_q <= '0;
      read_seal_q <= 1'b0;
      land_q <= '0;
      land_bank_q <= '0;
      land_entry_q <= '0;
      seal_q <= 1'b0;
    end else begin
      read_q <= grant_i[Sources-1:0];
      read_bank_q <= bank_i[Sources-1:0];
      if (HasElem && grant_i[Elem]) begin
        read_q[1] <= 1'b1;
        read_bank_q[1] <= bank_i[Elem];
      end
      read_entry_q <= fill_q;
      read_seal_q <= issued_i;

      land_q <= read_q;
      land_bank_q <= read_bank_q;
      land_entry_q <= read_entry_q;
      seal_q <= read_seal_q;
    end
  end

  // Only the fields of the unit's own view are kept
  always_comb begin
    grp_in = grp_i;
    grp_in.disp = nvp_unit_view(Unit, grp_i.disp);
  end

  // One bank select per operand place, shared by the entries
  always_comb begin
    for (int k = 0; k < Sources; k++) begin
      landing[k] = bank_data_i[land_bank_q[k]];
    end
  end

  // Landing read data
  always_ff @(posedge clk_i) begin
    if (issued_i) begin
      grp_q[fill_q] <= grp_in;
    end
    if (squash_i.valid) begin
      for (int e = 0; e < Depth; e++) begin
        grp_q[e].mask <= nvp_squash_mask(squash_i, grp_q[e].tag, grp_q[e].group, grp_q[e].mask);
      end
    end
    for (int k = 0; k < Sources; k++) begin
      if (land_q[k]) begin
        data_q[land_entry_q][k] <= landing[k];
      end
    end
  end

  // Element lane
  if (HasElem) begin : g_elem
    logic [Depth-1:0][NVP_LANE_W-1:0] elem_lane_q;

    always_ff @(posedge clk_i) begin
      if (issued_i) begin
        elem_lane_q[fill_q] <= elem_lane_i;
      end
    end

    always_comb begin
      opnd_elem_o = '0;
      for (int l = 0; l < Lanes; l++) begin
        if (elem_lane_q[head_q] == NVP_LANE_W'(l)) begin
          opnd_elem_o = data_q[head_q][1][l];
        end
      end
    end
  end else begin : g_no_elem
    logic unused_elem;
    assign unused_elem = ^{elem_lane_i, grant_i[Elem], bank_i[Elem]};
    assign opnd_elem_o = '0;
  end

  assign opnd_valid_o = full_q[head_q] && !killed_q[head_q];
  assign held_o = 2'(count_q);
  assign opnd_grp_o = grp_q[head_q];

  always_comb begin
    opnd_data_o = '0;
    for (int k = 0; k < Sources; k++) begin
      opnd_data_o[k] = data_q[head_q][k];
    end
  end

  // Checks
  `NVP_ASSERT(NoOverflow, !start_i || space_o)
  `NVP_ASSERT(PopHeld, !(pop || drop) || count_q != '0)
  `NVP_ASSERT(LandOpenEntry, !(|land_q) || !full_q[land_entry_q])
  `NVP_ASSERT(SealOpenEntry, !seal_q || !full_q[land_entry_q])
  `NVP_ASSERT(EntryInRange, int'(fill_q) < Depth && int'(head_q) < Depth)
  `NVP_ASSERT(NoIssueOnSquash, !(squash_i.valid && (issued_i || start_i)))
  `NVP_ASSERT(SourcesInSet, Sources == Elem || !grant_i[Elem-1])
  `NVP_ASSERT(ElementInSet, HasElem || !grant_i[Elem])
  `NVP_ASSERT(ElementWithoutSecond, !(grant_i[1] && grant_i[Elem]))
  `NVP_ASSERT(UnitFields, !issued_i || grp_in == grp_i)
  `NVP_ASSERT(CancelHeld, cancel_i |-> count_q != '0 && !issued_i && !start_i)
  `NVP_ASSERT(OutputStable,
              opnd_valid_o && !opnd_ready_i && !squash_i.valid |=> opnd_valid_o && $stable
              (opnd_grp_o) && $stable(opnd_data_o) && $stable(opnd_elem_o))
  `NVP_ASSERT_KNOWN(ValidKnown, opnd_valid_o)
  `NVP_COVER(FullAndWaiting, (count_q == count_t'(Depth)) && !opnd_ready_i)

endmodule
