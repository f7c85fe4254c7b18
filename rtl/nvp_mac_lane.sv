// One fixed-point lane: multiplier, ALU, accumulator entries and readout
//
// Operands enter the OP registers, go through the two multiply stages (the
// ALU result rides beside the partial products) and reach the accumulate stage,
// which reads, adds and writes one of the eight 80-bit entries in one cycle.
// M2 is a queue whose head feeds the accumulate stage, and the round stage
// turns the value into a Q31 element or a Q15 pair. Control and the stage
// enables come from nvp_mac.
`include "nvp_assert.svh"

module nvp_mac_lane
  import nvp_pkg::*;
#(
    parameter int unsigned M2Depth = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // OP stage
    input logic        skid_load_i,
    input logic        skid_take_i,
    input logic        op_load_i,
    input logic [31:0] a_i,
    input logic [31:0] b_i,
    input logic [31:0] c_i,

    // M1 stage
    input logic     m1_load_i,
    input nvp_mac_e m1_func_i,
    input logic     m1_q15_i,

    // M2 queue
    input logic [M2Depth-1:0] m2_load_i,
    input logic [M2Depth-2:0] m2_from_next_i,
    input logic               m2_multiply_i,
    input logic               m2_q15_i,

    // AC stage
    input logic                         ac_load_i,
    input logic                         ac_write_i,
    input logic     [NVP_ACC_IDX_W-1:0] ac_entry_i,
    input nvp_mac_e                     ac_func_i,
    input logic                         ac_q15_i,
    input logic                         ac_readout_i,
    input logic     [              5:0] ac_shift_i,

    // RS stage
    input  logic            rs_load_i,
    input  logic            rs_q15_i,
    input  nvp_rnd_e        rs_rnd_i,
    input  logic            rs_sat_i,
    output logic     [31:0] result_o,
    output logic            saturated_o
);

  localparam int unsigned HalfW = NVP_ACC_W / 2;
  localparam int unsigned ShiftW = 7;

  typedef struct packed {
    logic [NVP_ACC_W-1:0] value;
    logic [4:0]           amount_q31;
    logic [3:0]           amount_low;
    logic [3:0]           amount_high;
    logic [31:0]          c;
  } m2_entry_t;

  // skid and OP registers
  logic      [         31:0] a_skid_q;
  logic      [         31:0] b_skid_q;
  logic      [         31:0] c_skid_q;
  logic      [         31:0] a_q;
  logic      [         31:0] b_q;
  logic      [         31:0] c_op_q;

  // M1 registers
  logic      [NVP_ACC_W-1:0] alu_value_q;
  logic      [          4:0] amount_q31_m1_q;
  logic      [          3:0] amount_low_m1_q;
  logic      [          3:0] amount_high_m1_q;
  logic      [         31:0] c_m1_q;

  // M2 queue
  m2_entry_t                 m2_new;
  m2_entry_t                 m2_in            [ M2Depth];
  m2_entry_t                 m2_q             [ M2Depth];

  // AC registers
  logic      [NVP_ACC_W-1:0] acc_q            [NVP_ACCS];
  logic      [NVP_ACC_W-1:0] value_ac_q;
  logic      [   ShiftW-1:0] shift_q31_ac_q;
  logic      [   ShiftW-1:0] shift_low_ac_q;
  logic      [   ShiftW-1:0] shift_high_ac_q;

  // RS registers
  logic      [         31:0] result_q;
  logic                      saturated_q;

  logic      [NVP_ACC_W-1:0] alu_value_q31;
  logic      [    HalfW-1:0] alu_value_low;
  logic      [    HalfW-1:0] alu_value_high;
  logic      [          4:0] amount_q31;
  logic      [          3:0] amount_low;
  logic      [          3:0] amount_high;
  logic      [NVP_ACC_W-1:0] product;

  logic      [NVP_ACC_W-1:0] acc_entry;
  logic      [NVP_ACC_W-1:0] c_scaled;
  logic      [NVP_ACC_W-1:0] base;
  logic      [NVP_ACC_W-1:0] addend;
  logic                      subtract;
  logic      [      HalfW:0] sum_low;
  logic                      carry_middle;
  logic      [    HalfW-1:0] sum_high;
  logic      [NVP_ACC_W-1:0] sum;

  logic      [   ShiftW-1:0] shift_q31;
  logic      [   ShiftW-1:0] shift_low;
  logic      [   ShiftW-1:0] shift_high;
  logic      [         31:0] round_q31;
  logic      [         15:0] round_low;
  logic      [         15:0] round_high;
  logic                      saturated_q31;
  logic                      saturated_low;
  logic                      saturated_high;

  // OP stage
  always_ff @(posedge clk_i) begin
    if (skid_load_i) begin
      a_skid_q <= a_i;
      b_skid_q <= b_i;
      c_skid_q <= c_i;
    end
    if (op_load_i) begin
      a_q <= skid_take_i ? a_skid_q : a_i;
      b_q <= skid_take_i ? b_skid_q : b_i;
      c_op_q <= skid_take_i ? c_skid_q : c_i;
    end
  end

  // M1 stage
  nvp_mac_mul u_mul (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (m1_load_i),
      .q15_i        (m1_q15_i),
      .a_i          (a_q),
      .b_i          (b_q),
      .q15_product_i(m2_q15_i),
      .product_o    (product)
  );

  nvp_mac_alu #(
      .Width (32),
      .ValueW(NVP_ACC_W)
  ) u_alu_q31 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .func_i  (m1_func_i),
      .a_i     (a_q),
      .b_i     (b_q),
      .value_o (alu_value_q31),
      .amount_o(amount_q31)
  );

  nvp_mac_alu #(
      .Width (16),
      .ValueW(HalfW)
  ) u_alu_low (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .func_i  (m1_func_i),
      .a_i     (a_q[15:0]),
      .b_i     (b_q[15:0]),
      .value_o (alu_value_low),
      .amount_o(amount_low)
  );

  nvp_mac_alu #(
      .Width (16),
      .ValueW(HalfW)
  ) u_alu_high (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .func_i  (m1_func_i),
      .a_i     (a_q[31:16]),
      .b_i     (b_q[31:16]),
      .value_o (alu_value_high),
      .amount_o(amount_high)
  );

  always_ff @(posedge clk_i) begin
    if (m1_load_i) begin
      alu_value_q <= m1_q15_i ? {alu_value_high, alu_value_low} : alu_value_q31;
      amount_q31_m1_q <= amount_q31;
      amount_low_m1_q <= amount_low;
      amount_high_m1_q <= amount_high;
      c_m1_q <= c_op_q;
    end
  end

  // M2 queue
  assign m2_new.value = m2_multiply_i ? product : alu_value_q;
  assign m2_new.amount_q31 = amount_q31_m1_q;
  assign m2_new.amount_low = amount_low_m1_q;
  assign m2_new.amount_high = amount_high_m1_q;
  assign m2_new.c = c_m1_q;

  for (genvar slot = 0; slot < M2Depth - 1; slot++) begin : g_m2_in
    assign m2_in[slot] = m2_from_next_i[slot] ? m2_q[slot+1] : m2_new;
  end
  assign m2_in[M2Depth-1] = m2_new;

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < M2Depth; slot++) begin
      if (m2_load_i[slot]) begin
        m2_q[slot] <= m2_in[slot];
      end
    end
  end

  // AC stage operands
  assign acc_entry = acc_q[ac_entry_i];
  assign c_scaled = ac_q15_i ? {HalfW'($signed(
      m2_q[0].c[31:16]
  )) << 15, HalfW'($signed(
      m2_q[0].c[15:0]
  )) << 15} : NVP_ACC_W'($signed(
      m2_q[0].c
  )) << 31;

  always_comb begin
    base = '0;
    addend = m2_q[0].value;
    subtract = 1'b0;
    unique case (ac_func_i)
      NVP_MAC_VMAC: base = acc_entry;
      NVP_MAC_VMSU: begin
        base = acc_entry;
        subtract = 1'b1;
      end
      NVP_MAC_VMACR: base = c_scaled;
      NVP_MAC_VMSUR: begin
        base = c_scaled;
        subtract = 1'b1;
      end
      NVP_MAC_VRDACC: begin
        base   = acc_entry;
        addend = '0;
      end
      default: ;
    endcase
  end

  // AC stage adder
  // The carry between the halves is cut for a Q15 pair, and the high half
  // takes its own carry-in so that a subtraction stays per half.
  assign sum_low = {1'b0, base[HalfW-1:0]} +
                   {1'b0, addend[HalfW-1:0] ^ {HalfW{subtract}}} +
                   (HalfW + 1)'(subtract);
  assign carry_middle = ac_q15_i ? subtract : sum_low[HalfW];
  assign sum_high = base[NVP_ACC_W-1:HalfW] +
                    (addend[NVP_ACC_W-1:HalfW] ^ {HalfW{subtract}}) +
                    HalfW'(carry_middle);
  assign sum = {sum_high, sum_low[HalfW-1:0]};

  // readout shift amounts
  // We settle them here and register them with the sum, so that the round
  // stage starts its shifter straight from a register.
  always_comb begin
    if (ac_readout_i) begin
      shift_q31  = ShiftW'(31) + ShiftW'(ac_shift_i);
      shift_low  = ShiftW'(15) + ShiftW'(ac_shift_i);
      shift_high = shift_low;
    end else if (ac_func_i == NVP_MAC_VSHR) begin
      shift_q31  = ShiftW'(m2_q[0].amount_q31);
      shift_low  = ShiftW'(m2_q[0].amount_low);
      shift_high = ShiftW'(m2_q[0].amount_high);
    end else begin
      shift_q31  = '0;
      shift_low  = '0;
      shift_high = '0;
    end
  end

  // AC registers and accumulator entries
  // The entries are architectural data and are not reset.
  always_ff @(posedge clk_i) begin
    if (ac_load_i) begin
      value_ac_q <= sum;
      shift_q31_ac_q <= shift_q31;
      shift_low_ac_q <= shift_low;
      shift_high_ac_q <= shift_high;
    end
    if (ac_write_i) begin
      acc_q[ac_entry_i] <= sum;
    end
  end

  // RS stage rounding
  nvp_mac_round #(
      .Width   (NVP_ACC_W),
      .OutWidth(32),
      .ShiftW  (ShiftW)
  ) u_round_q31 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .value_i    (value_ac_q),
      .shift_i    (shift_q31_ac_q),
      .rnd_i      (rs_rnd_i),
      .sat_i      (rs_sat_i),
      .result_o   (round_q31),
      .saturated_o(saturated_q31)
  );

  nvp_mac_round #(
      .Width   (HalfW),
      .OutWidth(16),
      .ShiftW  (ShiftW)
  ) u_round_low (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .value_i    (value_ac_q[HalfW-1:0]),
      .shift_i    (shift_low_ac_q),
      .rnd_i      (rs_rnd_i),
      .sat_i      (rs_sat_i),
      .result_o   (round_low),
      .saturated_o(saturated_low)
  );

  nvp_mac_round #(
      .Width   (HalfW),
      .OutWidth(16),
      .ShiftW  (ShiftW)
  ) u_round_high (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .value_i    (value_ac_q[NVP_ACC_W-1:HalfW]),
      .shift_i    (shift_high_ac_q),
      .rnd_i      (rs_rnd_i),
      .sat_i      (rs_sat_i),
      .result_o   (round_high),
      .saturated_o(saturated_high)
  );

  // RS registers
  always_ff @(posedge clk_i) begin
    if (rs_load_i) begin
      result_q <= rs_q15_i ? {round_high, round_low} : round_q31;
      saturated_q <= rs_q15_i ? (saturated_low || saturated_high) : saturated_q31;
    end
  end

  assign result_o = result_q;
  assign saturated_o = saturated_q;

  `NVP_ASSERT_KNOWN(WriteKnown, ac_write_i)
  `NVP_ASSERT_KNOWN(M2LoadKnown, m2_load_i)
  `NVP_ASSERT(WriteOnlyOnLoad, !ac_write_i || ac_load_i)
  `NVP_ASSERT(SkidTakenBeforeLoad, !(skid_load_i && skid_take_i))

endmodule
