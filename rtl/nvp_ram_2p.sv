// Two-port RAM wrapper (one read, one write port) for RM_IHPSG13_2P_64x32_c2
//
// Read data appears in the cycle after the read. The macro has no conflict
// handling, so the model returns X for a read of the word written in the same
// cycle; the assertion flags it as well.
`include "nvp_assert.svh"

module nvp_ram_2p #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    // only the model's assertions use the reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i
);

`ifdef NVP_USE_MACROS
  if (Words == 64 && Width == 32) begin : g_macro
    // the write port's read data is not used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Width-1:0] write_port_dout;
    /* verilator lint_on UNUSEDSIGNAL */

    RM_IHPSG13_2P_64x32_c2 u_macro (
        .A_CLK (clk_i),
        .A_MEN (rd_en_i),
        .A_WEN (1'b0),
        .A_REN (rd_en_i),
        .A_ADDR(rd_addr_i),
        .A_DIN ('0),
        .A_DLY (1'b1),
        .A_DOUT(rd_data_o),
        .B_CLK (clk_i),
        .B_MEN (wr_en_i),
        .B_WEN (wr_en_i),
        .B_REN (1'b0),
        .B_ADDR(wr_addr_i),
        .B_DIN (wr_data_i),
        .B_DLY (1'b1),
        .B_DOUT(write_port_dout)
    );
  end else begin : g_bad_size
    $error("nvp_ram_2p: no macro of this size");
  end
`else
  logic [Width-1:0] mem_q[Words]  /* verilator public_flat_rw */;
  logic [Width-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      if (wr_en_i && (wr_addr_i == rd_addr_i)) begin
        rd_data_q <= 'x;
      end else begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end
  end

  assign rd_data_o = rd_data_q;

  `NVP_ASSERT(SameWordReadWrite, !(rd_en_i && wr_en_i && (rd_addr_i == wr_addr_i)))
`endif

endmodule
