// Functional cover points of the top-level harness, read from nvp_top's ports and the commit probe
module tb_cover
  import nvp_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic        cmd_valid_i,
  input logic        cmd_ready_i,
  input logic [63:0] cmd_instr_i,
  input logic [31:0] cmd_scalar0_i,

  input logic res_valid_i,
  input logic res_ready_i,

  input logic                      psel_i,
  input logic                      penable_i,
  input logic                      pwrite_i,
  input logic [NVP_APB_ADDR_W-1:0] paddr_i,
  input logic [31:0]               pwdata_i,
  input logic [31:0]               prdata_i,
  input logic                      pready_i,
  input logic                      pslverr_i,

  input logic [7:0] awlen_i,
  input logic [2:0] awsize_i,
  input logic [1:0] awburst_i,
  input logic       awvalid_i,
  input logic       awready_i,
  input logic       wvalid_i,
  input logic       wready_i,
  input logic       bvalid_i,
  input logic       bready_i,
  input logic [7:0] arlen_i,
  input logic [2:0] arsize_i,
  input logic [1:0] arburst_i,
  input logic       arvalid_i,
  input logic       arready_i,
  input logic       rvalid_i,
  input logic       rready_i,

  input logic                       irq_i,
  input logic [NVP_LOOP_LEVELS-1:0] loop_active_i
);

  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegFlags = 12'h010;
  localparam logic [11:0] RegMode = 12'h020;
  localparam logic [11:0] RegTrapCause = 12'h030;
  localparam int CtrlAbortBit = 2;
  localparam logic [7:0] ModeReset = 8'b0000_0110;  // MODE[14:7]: RND half even, SAT on

  // Command fields
  logic       cmd_fire;
  logic [2:0] unit;
  logic [4:0] func;
  logic [1:0] src;
  logic       rnd_en;
  logic [1:0] rnd;
  logic       wb;
  logic       q15;
  logic [1:0] amode;
  logic [3:0] log2n;
  logic [6:0] imm;
  logic       defined;

  assign cmd_fire = cmd_valid_i && cmd_ready_i;
  assign unit     = cmd_instr_i[63:61];
  assign func     = cmd_instr_i[60:56];
  assign src      = cmd_instr_i[29:28];
  assign rnd_en   = cmd_instr_i[27];
  assign rnd      = cmd_instr_i[26:25];
  assign wb       = cmd_instr_i[21];
  assign q15      = cmd_instr_i[14];
  assign amode    = cmd_instr_i[13:12];
  assign log2n    = cmd_instr_i[10:7];
  assign imm      = cmd_instr_i[6:0];
  assign defined  = (src != 2'd3) && (amode != 2'd3);

  // APB accesses
  logic apb_done;
  logic apb_write;
  logic apb_read;

  assign apb_done  = psel_i && penable_i && pready_i;
  assign apb_write = apb_done && pwrite_i && !pslverr_i;
  assign apb_read  = apb_done && !pwrite_i;

  // MODE as sent
  // We follow MODE from SETMODE commands and APB writes in the order they arrive. This is the
  // committed MODE except after a SETMODE in a skipped body or one discarded by an abort, which
  // this tracking still takes.
  logic [7:0] mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ModeReset;
    end else if (cmd_fire && defined && unit == 3'd0 && func == 5'd3) begin
      mode_q <= cmd_scalar0_i[14:7];
    end else if (apb_write && paddr_i == RegMode) begin
      mode_q <= pwdata_i[14:7];
    end
  end

  // Open loop bodies as decode sees them
  logic abort_write;
  assign abort_write = apb_write && paddr_i == RegCtrl && pwdata_i[CtrlAbortBit];

  logic [NVP_LOOP_LEVELS-1:0][6:0] body_left_q;
  logic [1:0]                      depth_q;
  logic                            loop_fire;
  logic                            loop_taken;
  logic [1:0]                      loop_level;
  logic [15:0]                     loop_count;

  assign loop_fire  = cmd_fire && defined && unit == 3'd0 && func == 5'd1;
  assign loop_level = depth_q;
  assign loop_count = cmd_scalar0_i[15:0];

  // A nested LOOP must end inside the body around it, after its own entry there
  always_comb begin
    loop_taken = loop_fire && imm != '0 && imm <= 7'd64 && depth_q != 2'(NVP_LOOP_LEVELS);
    if (depth_q != '0 && imm >= body_left_q[depth_q-1'b1]) loop_taken = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_left_q <= '0;
      depth_q     <= '0;
    end else if (abort_write) begin
      body_left_q <= '0;
      depth_q     <= '0;
    end else if (cmd_fire) begin
      logic [1:0] depth;
      depth = depth_q;
      for (int level = NVP_LOOP_LEVELS - 1; level >= 0; level--) begin
        if (level < int'(depth_q)) begin
          body_left_q[level] <= body_left_q[level] - 7'd1;
          if (body_left_q[level] == 7'd1) depth = 2'(level);
        end
      end
      if (loop_taken) begin
        body_left_q[depth] <= imm;
        depth = depth + 2'd1;
      end
      depth_q <= depth;
    end
  end

  // Loop level at a trap
  // An abort clears the loop state before its record can be read, so for cause 6 we keep the
  // level committed in the cycle of the ABORT write.
  logic [1:0] committed_depth;
  logic [1:0] abort_depth_q;
  logic       abort_pending_q;
  logic [2:0] cause;
  logic       trap_read;

  always_comb begin
    committed_depth = '0;
    for (int level = 0; level < NVP_LOOP_LEVELS; level++) begin
      if (loop_active_i[level]) committed_depth = 2'(level + 1);
    end
  end

  assign cause     = prdata_i[2:0];
  assign trap_read = apb_read && paddr_i == RegTrapCause &&
      ((cause inside {[3'd1 : 3'd5]} && irq_i && !abort_pending_q) ||
       (cause == 3'd6 && abort_pending_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_depth_q   <= '0;
      abort_pending_q <= 1'b0;
    end else if (abort_write) begin
      abort_depth_q   <= committed_depth;
      abort_pending_q <= 1'b1;
    end else if (apb_read && paddr_i == RegTrapCause) begin
      abort_pending_q <= 1'b0;
    end
  end

  // Formats
  logic [1:0] format;
  assign format = (unit == 3'd2) ? 2'd2 : {1'b0, q15};

  covergroup cg_format;
    cp_format: coverpoint format {bins q31 = {0}; bins q15 = {1}; bins binary32 = {2};}
  endgroup

  // Fixed-point readout rounding
  logic [1:0] fixed_rounding;
  logic       rounds_fixed;

  assign fixed_rounding = rnd_en ? rnd : mode_q[1:0];
  assign rounds_fixed = cmd_fire && defined && unit == 3'd1 &&
      (func inside {5'd0, 5'd6, 5'd11} || (func inside {[5'd1 : 5'd5]} && wb));

  covergroup cg_fixed_rounding;
    cp_format: coverpoint q15 {bins q31 = {0}; bins q15 = {1};}
    cp_rounding: coverpoint fixed_rounding {
      bins floor = {0};
      bins half_up = {1};
      bins half_even = {2};
      bins toward_zero = {3};
    }
    cp_source: coverpoint rnd_en {bins mode = {0}; bins instruction = {1};}
    x_format_rounding: cross cp_format, cp_rounding;
    x_rounding_source: cross cp_rounding, cp_source;
  endgroup

  // binary32 rounding
  logic [1:0] float_rounding;
  logic       rounds_float;

  assign float_rounding = rnd_en ? rnd : mode_q[4:3];
  assign rounds_float = cmd_fire && defined && unit == 3'd2 &&
      func inside {[5'd0 : 5'd5], 5'd13, 5'd14};

  covergroup cg_float_rounding;
    cp_rounding: coverpoint float_rounding {
      bins nearest_even = {0};
      bins toward_zero = {1};
      bins down = {2};
      bins up = {3};
    }
    cp_source: coverpoint rnd_en {bins mode = {0}; bins instruction = {1};}
    cp_ftz: coverpoint mode_q[5] {bins off = {0}; bins on = {1};}
    x_rounding_source: cross cp_rounding, cp_source;
    x_rounding_ftz: cross cp_rounding, cp_ftz;
  endgroup

  // Rotator functions, z from VS3 or S0, twiddle sizes
  logic rotator_fire;
  logic rotator_z;

  assign rotator_fire = cmd_fire && defined && unit == 3'd3 && func <= 5'd10 && src <= 2'd1;
  assign rotator_z = rotator_fire && !(func inside {5'd2, 5'd3, 5'd4});

  covergroup cg_rotator;
    cp_function: coverpoint func {
      bins vrotk = {0};
      bins vrota = {1};
      bins vmagph = {2};
      bins vln = {3};
      bins vexp = {4};
      bins vcrot = {5};
      bins vcvec = {6};
      bins vhrot = {7};
      bins vhvec = {8};
      bins vlrot = {9};
      bins vlvec = {10};
    }
  endgroup

  covergroup cg_rotator_z;
    cp_function: coverpoint func {
      bins vrotk = {0};
      bins vrota = {1};
      bins vcrot = {5};
      bins vcvec = {6};
      bins vhrot = {7};
      bins vhvec = {8};
      bins vlrot = {9};
      bins vlvec = {10};
    }
    cp_z: coverpoint src {bins register = {0}; bins scalar = {1};}
    x_function_z: cross cp_function, cp_z;
  endgroup

  covergroup cg_twiddle;
    cp_log2n: coverpoint log2n {bins size[] = {[1 : 12]};}
  endgroup

  // Loop levels and counts
  covergroup cg_loop;
    cp_level: coverpoint loop_level {bins level[] = {[0 : 2]};}
    cp_count: coverpoint loop_count {
      bins zero = {0};
      bins one = {1};
      bins middle = {[2 : 65534]};
      bins most = {65535};
    }
    x_level_count: cross cp_level, cp_count;
  endgroup

  // Trap causes against the innermost active level (0 for none)
  logic [1:0] trap_depth;
  assign trap_depth = (cause == 3'd6) ? abort_depth_q : committed_depth;

  covergroup cg_trap;
    cp_cause: coverpoint cause {
      bins protection = {1};
      bins binary32 = {2};
      bins watchpoint = {3};
      bins interrupt = {4};
      bins halt = {5};
      bins abort = {6};
    }
    cp_depth: coverpoint trap_depth {
      bins outside = {0};
      bins level0 = {1};
      bins level1 = {2};
      bins level2 = {3};
    }
    x_cause_depth: cross cp_cause, cp_depth;
  endgroup

  // Sticky flags at every APB read of FLAGS
  // A flag counts as raised when a read shows it set and the last read before showed it clear,
  // which a W1C write followed by a new exception gives.
  localparam int Flags = 5;

  logic             flags_read;
  logic [Flags-1:0] flags_clear_q;
  int               flag_index;
  logic             flag_value;
  logic             flag_raised;

  assign flags_read = apb_read && paddr_i == RegFlags && !pslverr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_clear_q <= '0;
    end else if (flags_read) begin
      flags_clear_q <= ~prdata_i[Flags-1:0];
    end
  end

  covergroup cg_flags;
    cp_flag: coverpoint flag_index {
      bins invalid = {0};
      bins overflow = {1};
      bins underflow = {2};
      bins inexact = {3};
      bins saturation = {4};
    }
    cp_value: coverpoint flag_value {bins clear = {0}; bins set = {1};}
    cp_raised: coverpoint flag_raised {bins raised = {1};}
    x_flag_value: cross cp_flag, cp_value;
    x_flag_raised: cross cp_flag, cp_raised;
  endgroup

  // AXI bursts at their address handshakes
  logic       axi_write;
  logic [1:0] axi_burst;
  logic [2:0] axi_size;
  logic [7:0] axi_len;

  covergroup cg_axi_burst;
    cp_direction: coverpoint axi_write {bins read = {0}; bins write = {1};}
    cp_burst: coverpoint axi_burst {
      bins fixed = {0};
      bins incr = {1};
      bins wrap = {2};
      bins reserved = {3};
    }
    cp_size: coverpoint axi_size {bins size[] = {[0 : 3]}; bins too_wide = {[4 : 7]};}
    cp_length: coverpoint axi_len {
      bins one = {0};
      bins two_to_fifteen = {[1 : 14]};
      bins sixteen = {15};
      bins long = {[16 : 254]};
      bins most = {255};
    }
    x_direction_burst: cross cp_direction, cp_burst;
    x_direction_size: cross cp_direction, cp_size;
    x_direction_length: cross cp_direction, cp_length;
  endgroup

  // Served shapes only: FIXED, INCR and WRAP in sizes of 1 to 8 bytes
  covergroup cg_axi_shape;
    cp_direction: coverpoint axi_write {bins read = {0}; bins write = {1};}
    cp_burst: coverpoint axi_burst {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_size: coverpoint axi_size {bins size[] = {[0 : 3]};}
    x_shape: cross cp_direction, cp_burst, cp_size;
  endgroup

  cg_format         format_cover = new;
  cg_fixed_rounding fixed_rounding_cover = new;
  cg_float_rounding float_rounding_cover = new;
  cg_rotator        rotator_cover = new;
  cg_rotator_z      rotator_z_cover = new;
  cg_twiddle        twiddle_cover = new;
  cg_loop           loop_cover = new;
  cg_trap           trap_cover = new;
  cg_flags          flags_cover = new;
  cg_axi_burst      axi_burst_cover = new;
  cg_axi_shape      axi_shape_cover = new;

  // Sampling
  // The AXI groups are sampled twice in a cycle with both handshakes and the flag group once
  // per flag, so their variables are set with blocking assignments just before each sample.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (cmd_fire && defined && unit inside {3'd1, 3'd2}) format_cover.sample();
      if (rounds_fixed) fixed_rounding_cover.sample();
      if (rounds_float) float_rounding_cover.sample();
      if (rotator_fire) rotator_cover.sample();
      if (rotator_z) rotator_z_cover.sample();
      if (rotator_fire && func == 5'd0 && log2n != '0) twiddle_cover.sample();
      if (loop_taken) loop_cover.sample();
      if (trap_read) trap_cover.sample();
      if (flags_read) begin
        for (int flag = 0; flag < Flags; flag++) begin
          flag_index  = flag;
          flag_value  = prdata_i[flag];
          flag_raised = prdata_i[flag] && flags_clear_q[flag];
          flags_cover.sample();
        end
      end
      if (awvalid_i && awready_i) begin
        axi_write = 1'b1;
        axi_burst = awburst_i;
        axi_size  = awsize_i;
        axi_len   = awlen_i;
        axi_burst_cover.sample();
        if (axi_burst != 2'd3 && !axi_size[2]) axi_shape_cover.sample();
      end
      if (arvalid_i && arready_i) begin
        axi_write = 1'b0;
        axi_burst = arburst_i;
        axi_size  = arsize_i;
        axi_len   = arlen_i;
        axi_burst_cover.sample();
        if (axi_burst != 2'd3 && !axi_size[2]) axi_shape_cover.sample();
      end
    end
  end

  // Backpressure on every port
  // The APB completer has no wait states beyond the access phase, so it has no point here.
  CommandStall: cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i && !cmd_ready_i);
  ResultStall: cover property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i && !res_ready_i);
  AwStall: cover property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i && !awready_i);
  WStall: cover property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i && !wready_i);
  BStall: cover property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i && !bready_i);
  ArStall: cover property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i && !arready_i);
  RStall: cover property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i && !rready_i);

endmodule
