// Four RAM banks with a few pins each, for the layout of make pnr-drc-test
module drc_banks (
  input  clk_i,
  input  [9:0] addr0_i, addr1_i, addr2_i, addr3_i,
  output [3:0] data0_o, data1_o, data2_o, data3_o
);
  wire [27:0] dout0, dout1, dout2, dout3;

  RM_IHPSG13_1P_1024x32_c2_bm_bist u_bank0 (.A_CLK(clk_i), .A_ADDR(addr0_i), .A_DOUT({dout0, data0_o}));
  RM_IHPSG13_1P_1024x32_c2_bm_bist u_bank1 (.A_CLK(clk_i), .A_ADDR(addr1_i), .A_DOUT({dout1, data1_o}));
  RM_IHPSG13_1P_1024x32_c2_bm_bist u_bank2 (.A_CLK(clk_i), .A_ADDR(addr2_i), .A_DOUT({dout2, data2_o}));
  RM_IHPSG13_1P_1024x32_c2_bm_bist u_bank3 (.A_CLK(clk_i), .A_ADDR(addr3_i), .A_DOUT({dout3, data3_o}));
endmodule
