// One-port RAM wrapper with bit mask for RM_IHPSG13_1P_1024x32_c2_bm_bist (TCM) and
// RM_IHPSG13_1P_64x64_c2_bm_bist (loop buffer, in 64-bit slices)
//
// Read data appears in the cycle after the read and holds until the next read.
// en_i, we_i and re_i go straight to A_MEN, A_WEN and A_REN, so that a caller
// can drive each pin from a flop of its own. The macro ignores we_i and re_i
// while en_i is low, and a write with re_i set (write-through) is not used.
`include "nvp_assert.svh"

module nvp_ram_1p #(
    parameter  int unsigned Words = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    // only the model's assertions use the reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             en_i,
    input  logic             we_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i,
    output logic [Width-1:0] rdata_o
);

`ifdef NVP_USE_MACROS
  if (Words == 1024 && Width == 32) begin : g_macro
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (en_i),
        .A_WEN      (we_i),
        .A_REN      (re_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       (wmask_i),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Words == 64) begin : g_tiles
    // 64-bit slices, the top slice padded with zeros
    localparam int unsigned Tiles = (Width + 63) / 64;
    localparam int unsigned PaddedW = Tiles * 64;

    logic [PaddedW-1:0] wdata_pad;
    logic [PaddedW-1:0] wmask_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedW-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_pad = PaddedW'(wdata_i);
    assign wmask_pad = PaddedW'(wmask_i);
    assign rdata_o   = rdata_pad[Width-1:0];

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (en_i),
          .A_WEN      (we_i),
          .A_REN      (re_i),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata_pad[tile*64+:64]),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata_pad[tile*64+:64]),
          .A_BM       (wmask_pad[tile*64+:64]),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end
  end else begin : g_bad_size
    $error("nvp_ram_1p: no macro of this size");
  end
`else
  logic [Width-1:0] mem_q[Words]  /* verilator public_flat_rw */;
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && re_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  `NVP_ASSERT_KNOWN(ControlKnown, {en_i, we_i, re_i})
  `NVP_ASSERT(NoWriteThrough, !(en_i && we_i && re_i))
`endif

endmodule
