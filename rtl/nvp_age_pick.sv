// Oldest of several requesters, given their pairwise age order
`include "nvp_assert.svh"

module nvp_age_pick #(
    parameter int unsigned Requesters = 2
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic [Requesters-1:0]                 candidate_i,
    // older_i[a][b] is set when requester a is older than requester b
    input  logic [Requesters-1:0][Requesters-1:0] older_i,
    output logic [Requesters-1:0]                 win_o
);

  always_comb begin
    for (int r = 0; r < Requesters; r++) begin
      win_o[r] = candidate_i[r];
      for (int other = 0; other < Requesters; other++) begin
        if (other != r) begin
          win_o[r] &= !candidate_i[other] || older_i[r][other];
        end
      end
    end
  end

  `NVP_ASSERT(AtMostOneWinner, $onehot0(win_o))
  `NVP_ASSERT(WinnerIsCandidate, (win_o & ~candidate_i) == '0)
  `NVP_ASSERT(SomeoneWins, |candidate_i |-> |win_o)

endmodule
