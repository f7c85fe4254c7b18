// nvp_count netlist in lockstep with its RTL under random inputs
`timescale 1ns / 1ps

module tb_gate_count;
  import nvp_pkg::*;

  localparam int Cycles = 20000;
  localparam int ErrorLimit = 10;
  localparam int GroupBits = NVP_FUS * $bits(nvp_group_t);
  localparam int CountBits = NVP_COUNTERS * NVP_COUNTER_W;

  logic clk;
  logic rst_ni;
  logic [NVP_FUS-1:0] opnd_valid;
  logic [NVP_FUS-1:0] opnd_ready;
  logic [GroupBits-1:0] opnd_grp;
  logic disp_valid;
  logic disp_ready;
  logic [$bits(nvp_uop_t)-1:0] disp_uop;
  logic result_wait;
  logic ctrl_write;
  logic ctrl_clear;
  logic ctrl_freeze;

  logic rtl_frozen;
  logic [CountBits-1:0] rtl_count;
  wire gate_frozen;
  wire [CountBits-1:0] gate_count;

  nvp_count u_rtl (
    .clk_i        (clk),
    .rst_ni       (rst_ni),
    .opnd_valid_i (opnd_valid),
    .opnd_ready_i (opnd_ready),
    .opnd_grp_i   (opnd_grp),
    .disp_valid_i (disp_valid),
    .disp_ready_i (disp_ready),
    .disp_uop_i   (disp_uop),
    .result_wait_i(result_wait),
    .ctrl_write_i (ctrl_write),
    .ctrl_clear_i (ctrl_clear),
    .ctrl_freeze_i(ctrl_freeze),
    .frozen_o     (rtl_frozen),
    .count_o      (rtl_count)
  );

  nvp_count_netlist u_gate (
    .clk_i        (clk),
    .rst_ni       (rst_ni),
    .opnd_valid_i (opnd_valid),
    .opnd_ready_i (opnd_ready),
    .opnd_grp_i   (opnd_grp),
    .disp_valid_i (disp_valid),
    .disp_ready_i (disp_ready),
    .disp_uop_i   (disp_uop),
    .result_wait_i(result_wait),
    .ctrl_write_i (ctrl_write),
    .ctrl_clear_i (ctrl_clear),
    .ctrl_freeze_i(ctrl_freeze),
    .frozen_o     (gate_frozen),
    .count_o      (gate_count)
  );

  integer cycle;
  integer errors;
  integer moved;

  task automatic randomize_inputs;
    opnd_valid = NVP_FUS'($urandom);
    opnd_ready = NVP_FUS'($urandom);
    for (int word = 0; word < GroupBits; word += 32) opnd_grp[word+:32] = $urandom;
    disp_valid = $urandom_range(1);
    disp_ready = $urandom_range(1);
    for (int word = 0; word < $bits(disp_uop); word += 32) disp_uop[word+:32] = $urandom;

    // Dispatch holds for one cause at a time (CountStallOneCause)
    result_wait = !(disp_valid && !disp_ready) && $urandom_range(1) == 0;

    // Rare APB writes, so the counters run long between clears
    ctrl_write = $urandom_range(199) == 0;
    ctrl_clear = $urandom_range(1);
    ctrl_freeze = $urandom_range(3) == 0;
  endtask

  task automatic compare;
    if (gate_frozen !== rtl_frozen || gate_count !== rtl_count) begin
      errors++;
      if (errors <= ErrorLimit) begin
        for (int n = 0; n < NVP_COUNTERS; n++) begin
          if (gate_count[n*NVP_COUNTER_W+:NVP_COUNTER_W] !== rtl_count[n*NVP_COUNTER_W+:NVP_COUNTER_W]) begin
            $display("ERROR cycle %0d: counter %0d netlist 0x%08h RTL 0x%08h", cycle, n,
                     gate_count[n*NVP_COUNTER_W+:NVP_COUNTER_W],
                     rtl_count[n*NVP_COUNTER_W+:NVP_COUNTER_W]);
          end
        end
        if (gate_frozen !== rtl_frozen) begin
          $display("ERROR cycle %0d: frozen_o netlist %b RTL %b", cycle, gate_frozen, rtl_frozen);
        end
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    rst_ni = 1'b1;
    cycle = 0;
    errors = 0;
    moved = 0;
    randomize_inputs();

    #1 rst_ni = 1'b0;
    repeat (3) begin
      #4 clk = 1'b1;
      #5 clk = 1'b0;
    end
    rst_ni = 1'b1;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      #4 compare();
      if (rtl_count != '0) moved++;
      #1 clk = 1'b1;
      #5 clk = 1'b0;
      randomize_inputs();
    end

    // A run in which every counter stays at zero would compare nothing
    if (moved < Cycles / 2) begin
      $display("ERROR counters moved in only %0d of %0d cycles", moved, Cycles);
      errors++;
    end
    $display("tb_gate_count: %0d cycles, %0d with a counter above zero", Cycles, moved);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
