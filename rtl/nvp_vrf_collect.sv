// Operand collector of one functional unit. Read data comes back from the
// banks one cycle after each grant and is written into the entry that the
// request took at its first grant. The entry is handed to the unit once the
// last operand has landed, and we keep two entries so that a unit that takes
// every group still gets one group per cycle.
`include "nvp_assert.svh"

module nvp_vrf_collect
  import nvp_pkg::*;
#(
    parameter  int unsigned Lanes = NVP_LANES,
    localparam int unsigned Opnds = 4,
    localparam int unsigned BankW = $clog2(NVP_BANKS)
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

    input logic [NVP_BANKS-1:0][Lanes-1:0][31:0] bank_data_i,

    // unit side
    output logic                               opnd_valid_o,
    output nvp_group_t                         opnd_grp_o,
    output logic       [ 2:0][Lanes-1:0][31:0] opnd_data_o,
    output logic       [31:0]                  opnd_elem_o,
    input  logic                               opnd_ready_i,
    output logic       [ 1:0]                  held_o
);

  localparam int unsigned Depth = 2;
  localparam int unsigned Elem = Opnds - 1;

  typedef logic [$clog2(Depth)-1:0] entry_t;
  typedef logic [$clog2(Depth+1)-1:0] count_t;

  count_t count_q;
  entry_t fill_q;
  entry_t head_q;
  logic [Depth-1:0] full_q;

  logic [Opnds-1:0] land_q;
  logic [Opnds-1:0][BankW-1:0] land_bank_q;
  entry_t land_entry_q;
  logic [NVP_LANE_W-1:0] land_lane_q;
  logic seal_q;
  entry_t seal_entry_q;

  nvp_group_t [Depth-1:0] grp_q;
  logic [Depth-1:0][2:0][Lanes-1:0][31:0] data_q;
  logic [Depth-1:0][31:0] elem_q;

  logic pop;
  logic drop;
  logic [Depth-1:0] killed_q;
  logic [31:0] elem_data;

  // Entry bookkeeping
  // A pop frees its entry at the clock edge, and read data granted in this
  // cycle lands only after that edge, so the popped entry counts as free now.
  // This puts opnd_ready_i on the path to the grant.
  // Squashed entries stay in order behind the kept ones and leave unseen
  assign pop = opnd_valid_o && opnd_ready_i;
  assign drop = full_q[head_q] && killed_q[head_q];
  assign space_o = (count_q < count_t'(Depth)) || pop || drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      fill_q <= '0;
      head_q <= '0;
      full_q <= '0;
      land_q <= '0;
      land_bank_q <= '0;
      land_entry_q <= '0;
      land_lane_q <= '0;
      seal_q <= 1'b0;
      seal_entry_q <= '0;
      killed_q <= '0;
    end else begin
      count_q <= count_q + count_t'(start_i) - count_t'(pop || drop);
      if (issued_i) begin
        fill_q <= fill_q + 1'b1;
        killed_q[fill_q] <= 1'b0;
      end
      if (pop || drop) begin
        head_q <= head_q + 1'b1;
        full_q[head_q] <= 1'b0;
      end
      if (squash_i.valid) begin
        for (int e = 0; e < Depth; e++) begin
          if (nvp_squash_mask(squash_i, grp_q[e].tag, grp_q[e].group, grp_q[e].mask) == '0) begin
            killed_q[e] <= 1'b1;
          end
        end
      end

      land_q <= grant_i;
      land_bank_q <= bank_i;
      land_entry_q <= fill_q;
      land_lane_q <= elem_lane_i;
      seal_q <= issued_i;
      seal_entry_q <= fill_q;
      if (seal_q) begin
        full_q[seal_entry_q] <= 1'b1;
      end
    end
  end

  // Element lane
  always_comb begin
    elem_data = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (land_lane_q == NVP_LANE_W'(l)) begin
        elem_data = bank_data_i[land_bank_q[Elem]][l];
      end
    end
  end

  // Landing read data
  always_ff @(posedge clk_i) begin
    if (issued_i) begin
      grp_q[fill_q] <= grp_i;
    end
    if (squash_i.valid) begin
      for (int e = 0; e < Depth; e++) begin
        grp_q[e].mask <= nvp_squash_mask(squash_i, grp_q[e].tag, grp_q[e].group, grp_q[e].mask);
      end
    end
    for (int k = 0; k < Elem; k++) begin
      if (land_q[k]) begin
        data_q[land_entry_q][k] <= bank_data_i[land_bank_q[k]];
      end
    end
    if (land_q[Elem]) begin
      elem_q[land_entry_q] <= elem_data;
    end
  end

  assign opnd_valid_o = full_q[head_q] && !killed_q[head_q];
  assign held_o = 2'(count_q);
  assign opnd_grp_o = grp_q[head_q];
  assign opnd_data_o = data_q[head_q];
  assign opnd_elem_o = elem_q[head_q];

  // Checks
  `NVP_ASSERT(NoOverflow, !start_i || space_o)
  `NVP_ASSERT(CountRange, count_q <= count_t'(Depth))
  `NVP_ASSERT(LandOpenEntry, !(|land_q) || !full_q[land_entry_q])
  `NVP_ASSERT(SealOpenEntry, !seal_q || !full_q[seal_entry_q])
  `NVP_ASSERT(NoIssueOnSquash, !(squash_i.valid && (issued_i || start_i)))
  `NVP_ASSERT(OutputStable,
              opnd_valid_o && !opnd_ready_i && !squash_i.valid |=> opnd_valid_o && $stable
              (opnd_grp_o) && $stable(opnd_data_o) && $stable(opnd_elem_o))
  `NVP_ASSERT_KNOWN(ValidKnown, opnd_valid_o)
  `NVP_COVER(FullAndWaiting, (count_q == count_t'(Depth)) && !opnd_ready_i)

endmodule
