// Beat addresses of one AXI burst
//
// The generator holds the address phase of one burst and steps one beat per
// cycle through FIXED, INCR or WRAP addresses. The next burst may be loaded in
// the cycle of the last step. A burst that the slave cannot serve (a size
// above 8 bytes, the reserved burst type, a FIXED burst of more than 16 beats,
// or a WRAP of the wrong length or alignment) marks every beat as an error,
// and so does any beat whose address is at or above the end of the TCM or
// follows a carry out of bit 31. With NextBeat set it also shows the beat it
// will hold after the edge, from which the write side sets its ready flop.
// The read side has no use for it and leaves it out.
`include "nvp_assert.svh"

module nvp_tcm_axi_addr
  import nvp_pkg::*;
  import nvp_tcm_pkg::*;
#(
    parameter bit NextBeat = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                               start_i,
    input  logic          [NVP_AXI_ADDR_W-1:0] addr_i,
    input  logic          [               7:0] len_i,
    input  logic          [               2:0] size_i,
    input  logic          [               1:0] burst_i,
    input  logic                               step_i,
    output nvp_axi_beat_t                      beat_o,
    output nvp_axi_beat_t                      next_beat_o
);

  localparam int unsigned WrapW = 8;

  logic [NVP_AXI_ADDR_W-1:0] addr_q;
  logic [               7:0] len_q;
  logic [               7:0] count_q;
  logic [               1:0] size_q;
  logic [               1:0] burst_q;
  logic                      bad_burst_q;
  logic                      carried_q;

  // Burst checks
  logic [               2:0] start_mask;
  logic                      wrap_length_ok;
  logic                      bad_burst;

  assign start_mask = 3'((4'b0001 << size_i[1:0]) - 4'b0001);
  assign wrap_length_ok = len_i[7:4] == '0 &&
                          (len_i[3:0] == 4'd1 || len_i[3:0] == 4'd3 ||
                           len_i[3:0] == 4'd7 || len_i[3:0] == 4'd15);
  assign bad_burst = size_i > 3'd3 || burst_i == 2'b11 ||
                     (burst_i == NVP_AXI_FIXED && len_i[7:4] != '0) ||
                     (burst_i == NVP_AXI_WRAP &&
                      (!wrap_length_ok || (addr_i[2:0] & start_mask) != '0));

  // Next address
  logic [               2:0] size_mask;
  logic [NVP_AXI_ADDR_W-1:0] aligned;
  logic [NVP_AXI_ADDR_W-1:0] incremented;
  logic                      carry;
  logic [         WrapW-1:0] wrap_mask;
  logic [NVP_AXI_ADDR_W-1:0] next_addr;

  assign size_mask = 3'((4'b0001 << size_q) - 4'b0001);
  assign aligned = addr_q & ~NVP_AXI_ADDR_W'(size_mask);
  assign {carry, incremented} = {1'b0, aligned} + ((NVP_AXI_ADDR_W + 1)'(1) << size_q);
  assign wrap_mask = ((WrapW'(len_q[3:0]) + 1'b1) << size_q) - 1'b1;

  always_comb begin
    unique case (burst_q)
      NVP_AXI_FIXED: next_addr = addr_q;
      NVP_AXI_WRAP: begin
        next_addr = (addr_q & ~NVP_AXI_ADDR_W'(wrap_mask)) |
                    (incremented & NVP_AXI_ADDR_W'(wrap_mask));
      end
      default: next_addr = incremented;
    endcase
  end

  // Burst state after the edge
  logic [NVP_AXI_ADDR_W-1:0] addr_d;
  logic [               7:0] len_d;
  logic [               7:0] count_d;
  logic [               1:0] size_d;
  logic [               1:0] burst_d;
  logic                      bad_burst_d;
  logic                      carried_d;

  always_comb begin
    addr_d = addr_q;
    len_d = len_q;
    count_d = count_q;
    size_d = size_q;
    burst_d = burst_q;
    bad_burst_d = bad_burst_q;
    carried_d = carried_q;
    if (start_i) begin
      addr_d = addr_i;
      len_d = len_i;
      count_d = '0;
      size_d = size_i[1:0];
      burst_d = burst_i;
      bad_burst_d = bad_burst;
      carried_d = 1'b0;
    end else if (step_i) begin
      addr_d = next_addr;
      count_d = count_q + 1'b1;
      // Only INCR can carry: a WRAP window is aligned, and the carry out of
      // its increment is masked off with the high bits.
      carried_d = carried_q || (burst_q == NVP_AXI_INCR && carry);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      len_q <= '0;
      count_q <= '0;
      size_q <= '0;
      burst_q <= NVP_AXI_INCR;
      bad_burst_q <= 1'b0;
      carried_q <= 1'b0;
    end else begin
      addr_q <= addr_d;
      len_q <= len_d;
      count_q <= count_d;
      size_q <= size_d;
      burst_q <= burst_d;
      bad_burst_q <= bad_burst_d;
      carried_q <= carried_d;
    end
  end

  // Beat from the burst state
  function automatic nvp_axi_beat_t beat_of(logic [NVP_AXI_ADDR_W-1:0] addr, logic [1:0] size,
                                            logic refused, logic last);
    nvp_axi_beat_t beat;
    logic [2:0] mask;
    logic [NVP_AXI_STRB_W-1:0] size_lanes;
    mask = 3'((4'b0001 << size) - 4'b0001);
    unique case (size)
      2'd0: size_lanes = 8'h01;
      2'd1: size_lanes = 8'h03;
      2'd2: size_lanes = 8'h0F;
      default: size_lanes = 8'hFF;
    endcase
    beat.dword = addr[NVP_TCM_ADDR_W-1:3];
    beat.lanes = (8'hFF << addr[2:0]) & (size_lanes << (addr[2:0] & ~mask));
    beat.words = {|beat.lanes[7:4], |beat.lanes[3:0]};
    beat.error = refused || addr[NVP_AXI_ADDR_W-1:NVP_TCM_ADDR_W] != '0;
    beat.last = last;
    return beat;
  endfunction

  assign beat_o = beat_of(addr_q, size_q, bad_burst_q || carried_q, count_q == len_q);

  if (NextBeat) begin : g_next_beat
    assign next_beat_o = beat_of(addr_d, size_d, bad_burst_d || carried_d, count_d == len_d);
    `NVP_ASSERT(AddrNextBeat, 1'b1 |=> beat_o == $past(next_beat_o))
  end else begin : g_no_next_beat
    assign next_beat_o = '0;
  end

  `NVP_ASSERT(AddrStartAfterLast, start_i && step_i |-> beat_o.last)
  `NVP_ASSERT(AddrStepsWithinBurst, step_i |-> count_q <= len_q)
  `NVP_ASSERT(AddrLanesSet, beat_o.lanes != '0)
  `NVP_COVER(AddrCarry, step_i && burst_q == NVP_AXI_INCR && carry)

endmodule
