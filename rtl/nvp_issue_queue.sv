// Window slots of one functional unit in program order
`include "nvp_assert.svh"

module nvp_issue_queue
  import nvp_pkg::*;
#(
    parameter  int unsigned Depth = NVP_WINDOW,
    localparam int unsigned SlotW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             push_i,
    input  logic [SlotW-1:0] slot_i,
    input  logic             pop_i,
    output logic             valid_o,
    output logic [SlotW-1:0] slot_o
);

  logic [Depth-1:0][SlotW-1:0] slots_q;
  logic [SlotW:0] read_q;
  logic [SlotW:0] write_q;
  logic [SlotW:0] fill;

  assign fill = write_q - read_q;
  assign valid_o = fill != '0;
  assign slot_o = slots_q[read_q[SlotW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q <= '0;
      read_q  <= '0;
      write_q <= '0;
    end else if (flush_i) begin
      read_q <= write_q;
    end else begin
      if (push_i) begin
        slots_q[write_q[SlotW-1:0]] <= slot_i;
        write_q <= write_q + 1'b1;
      end
      if (pop_i) begin
        read_q <= read_q + 1'b1;
      end
    end
  end

  `NVP_ASSERT(QueueNoOverflow, push_i && !pop_i |-> fill < (SlotW + 1)'(Depth))
  `NVP_ASSERT(QueueNoUnderflow, pop_i |-> valid_o)
  `NVP_ASSERT(QueueNoPushOnFlush, flush_i |-> !push_i)
  `NVP_ASSERT_KNOWN(QueueValidKnown, valid_o)

endmodule
