// Command decode and loop nesting check
//
// Decode is combinational from the command port, so a command is decoded in
// the cycle it is transferred and written into the command FIFO at that edge.
// We follow loop nesting over the accepted command stream with one counter of
// remaining body entries per level and a count of the outermost body's entries
// so far, which is enough to reject a fourth level, an outermost body past 64
// entries and an inner body that overlaps its parent.
`include "nvp_assert.svh"

module nvp_cmdq_decode
  import nvp_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads rst_ni, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic        accept_i,
    input logic        abort_i,
    input logic [63:0] instr_i,
    input logic [31:0] scalar0_i,
    input logic [31:0] scalar1_i,

    output nvp_uop_t uop_o,
    output logic [3:0] error_o
);

  localparam int unsigned BodyW = NVP_LOOPBUF_W + 1;
  localparam logic [BodyW-1:0] MaxBody = BodyW'(NVP_LOOPBUF_DEPTH);

  // ERROR register bit positions
  localparam int unsigned ErrUndefined = 0;
  localparam int unsigned ErrNesting = 1;
  localparam int unsigned ErrBody = 2;
  localparam int unsigned ErrOverlap = 3;

  // Raw fields
  logic [2:0] unit_field;
  logic [4:0] func;
  logic [1:0] src_field;
  logic [1:0] amode_field;
  logic       circ;
  logic       wb;
  logic       q15;
  logic [NVP_SHIFT_W-1:0] shift_field;
  logic [6:0] imm;
  logic [3:0] log2n;
  logic       indexed;

  assign unit_field = instr_i[NVP_F_UNIT_HI:NVP_F_UNIT_LO];
  assign func = instr_i[NVP_F_FUNC_HI:NVP_F_FUNC_LO];
  assign src_field = instr_i[NVP_F_SRC_LO+:2];
  assign amode_field = instr_i[NVP_F_AMODE_LO+:2];
  assign circ = instr_i[NVP_F_CIRC];
  assign wb = instr_i[NVP_F_WB];
  assign q15 = instr_i[NVP_F_Q15];
  assign shift_field = instr_i[NVP_F_SHIFT_LO+:NVP_SHIFT_W];
  assign imm = instr_i[NVP_F_IMM_LO+:7];
  assign log2n = instr_i[NVP_F_LOG2N_LO+:4];
  assign indexed = amode_field == NVP_AMODE_INDEXED;

  // Function table
  logic func_known;
  logic uses_a;
  logic uses_b;
  logic uses_c;
  logic rd_vs2_direct;
  logic rd_vs3_direct;
  logic wr_vd;
  logic wr_vd1;
  logic result;
  logic readout;
  logic table_error;
  logic is_loop;

  always_comb begin
    func_known = 1'b1;
    uses_a = 1'b0;
    uses_b = 1'b0;
    uses_c = 1'b0;
    rd_vs2_direct = 1'b0;
    rd_vs3_direct = 1'b0;
    wr_vd = 1'b0;
    wr_vd1 = 1'b0;
    result = 1'b0;
    readout = 1'b0;
    table_error = 1'b0;
    is_loop = 1'b0;

    unique case (unit_field)
      NVP_UNIT_CTRL: begin
        unique case (func)
          NVP_CTRL_NOP, NVP_CTRL_SETMODE, NVP_CTRL_SETA, NVP_CTRL_SETAB, NVP_CTRL_SYNC,
          NVP_CTRL_ADDA:
          ;
          NVP_CTRL_LOOP: begin
            is_loop = 1'b1;
            table_error = imm == '0 || imm > 7'(NVP_LOOPBUF_DEPTH);
          end
          NVP_CTRL_SETVL: table_error = scalar0_i[6:0] == '0 || scalar0_i[6:0] > 7'(NVP_ELEMS);
          NVP_CTRL_GETA, NVP_CTRL_RET: result = 1'b1;
          default: func_known = 1'b0;
        endcase
      end

      NVP_UNIT_MAC: begin
        unique case (func)
          NVP_MAC_VMUL: begin
            uses_a  = 1'b1;
            uses_b  = 1'b1;
            wr_vd   = 1'b1;
            readout = 1'b1;
          end
          NVP_MAC_VADD, NVP_MAC_VSUB, NVP_MAC_VSHL, NVP_MAC_VSHR, NVP_MAC_VSEQ, NVP_MAC_VSLT,
          NVP_MAC_VSLE, NVP_MAC_VMIN, NVP_MAC_VMAX, NVP_MAC_VAND, NVP_MAC_VOR, NVP_MAC_VXOR: begin
            uses_a = 1'b1;
            uses_b = 1'b1;
            wr_vd  = 1'b1;
          end
          NVP_MAC_VABS: begin
            uses_a = 1'b1;
            wr_vd  = 1'b1;
          end
          NVP_MAC_VMAC, NVP_MAC_VMSU, NVP_MAC_VMACS: begin
            uses_a  = 1'b1;
            uses_b  = 1'b1;
            wr_vd   = wb;
            readout = wb;
          end
          NVP_MAC_VMACR, NVP_MAC_VMSUR: begin
            uses_a  = 1'b1;
            uses_b  = 1'b1;
            uses_c  = 1'b1;
            wr_vd   = wb;
            readout = wb;
          end
          NVP_MAC_VRDACC: begin
            wr_vd   = 1'b1;
            readout = 1'b1;
          end
          default: func_known = 1'b0;
        endcase
      end

      NVP_UNIT_FMA: begin
        unique case (func)
          NVP_FMA_VFADD, NVP_FMA_VFSUB, NVP_FMA_VFMUL, NVP_FMA_VFMIN, NVP_FMA_VFMAX, NVP_FMA_VFEQ,
          NVP_FMA_VFLT, NVP_FMA_VFLE: begin
            uses_a = 1'b1;
            uses_b = 1'b1;
            wr_vd  = 1'b1;
          end
          NVP_FMA_VFMA, NVP_FMA_VFMS, NVP_FMA_VFNMA: begin
            uses_a = 1'b1;
            uses_b = 1'b1;
            uses_c = 1'b1;
            wr_vd  = 1'b1;
          end
          NVP_FMA_VFABS, NVP_FMA_VFNEG, NVP_FMA_VFCVTQ, NVP_FMA_VQCVTF: begin
            uses_a = 1'b1;
            wr_vd  = 1'b1;
          end
          default: func_known = 1'b0;
        endcase
      end

      NVP_UNIT_ROT: begin
        unique case (func)
          NVP_ROT_VROTK, NVP_ROT_VROTA: begin
            uses_a = 1'b1;
            rd_vs2_direct = 1'b1;
            rd_vs3_direct = src_field == NVP_SRC_VEC;
            wr_vd = 1'b1;
            wr_vd1 = 1'b1;
            table_error = func == NVP_ROT_VROTK && (log2n == '0 || log2n > 4'd12);
          end
          NVP_ROT_VMAGPH: begin
            uses_a = 1'b1;
            rd_vs2_direct = 1'b1;
            wr_vd = 1'b1;
            wr_vd1 = 1'b1;
          end
          NVP_ROT_VLN, NVP_ROT_VEXP: begin
            uses_a = 1'b1;
            wr_vd  = 1'b1;
          end
          NVP_ROT_VCROT, NVP_ROT_VCVEC, NVP_ROT_VHROT, NVP_ROT_VHVEC, NVP_ROT_VLROT,
          NVP_ROT_VLVEC: begin
            uses_a = 1'b1;
            rd_vs2_direct = 1'b1;
            rd_vs3_direct = 1'b1;
            wr_vd = 1'b1;
            wr_vd1 = 1'b1;
          end
          default: func_known = 1'b0;
        endcase
      end

      NVP_UNIT_PERM: begin
        unique case (func)
          NVP_PERM_VSLUP, NVP_PERM_VSLDN: begin
            uses_a = 1'b1;
            rd_vs2_direct = 1'b1;
            wr_vd = 1'b1;
          end
          NVP_PERM_VREDSUM, NVP_PERM_VREDMAX, NVP_PERM_VREDMIN, NVP_PERM_VMV, NVP_PERM_VINS: begin
            uses_a = 1'b1;
            wr_vd  = 1'b1;
          end
          NVP_PERM_VZIP, NVP_PERM_VUNZIP, NVP_PERM_VBFLY: begin
            uses_a = 1'b1;
            rd_vs2_direct = 1'b1;
            wr_vd = 1'b1;
            wr_vd1 = 1'b1;
            table_error = func == NVP_PERM_VBFLY && imm > 7'd5;
          end
          NVP_PERM_VSPLAT: wr_vd = 1'b1;
          NVP_PERM_VMVS: begin
            uses_a = 1'b1;
            result = 1'b1;
          end
          default: func_known = 1'b0;
        endcase
      end

      NVP_UNIT_LSU: begin
        unique case (func)
          NVP_LSU_VLD: begin
            rd_vs2_direct = indexed;
            wr_vd = 1'b1;
          end
          NVP_LSU_VST: begin
            uses_a = 1'b1;
            rd_vs2_direct = indexed;
          end
          default: func_known = 1'b0;
        endcase
        table_error = indexed && circ;
      end

      default: func_known = 1'b0;
    endcase
  end

  // Encoding check
  logic elem_allowed;
  logic [NVP_READOUT_SHIFT_W-1:0] readout_shift;
  logic shift_error;
  logic undefined;

  assign elem_allowed = uses_b && (unit_field == NVP_UNIT_MAC || unit_field == NVP_UNIT_FMA);
  assign readout_shift = nvp_readout_shift(q15, shift_field);
  assign shift_error = readout && readout_shift[NVP_READOUT_SHIFT_W-1];
  assign undefined = !func_known || table_error || shift_error || src_field == 2'd3 ||
                     amode_field == 2'd3 || (src_field == NVP_SRC_ELEM && !elem_allowed);

  // Loop nesting
  logic [NVP_LOOP_LEVELS-1:0][BodyW-1:0] remaining_q;
  logic [NVP_LOOP_LEVELS-1:0][BodyW-1:0] remaining_d;
  logic [BodyW-1:0] outer_used_q;
  logic [BodyW-1:0] outer_used_d;
  logic [NVP_LOOP_LEVELS-1:0] open_level;
  logic [BodyW-1:0] inner_remaining;
  logic [BodyW:0] body_last;
  logic nesting_error;
  logic body_error;
  logic overlap_error;

  always_comb begin
    for (int level = 0; level < NVP_LOOP_LEVELS; level++) begin
      open_level[level] = remaining_q[level] != '0;
    end
  end

  always_comb begin
    inner_remaining = '0;
    for (int level = 0; level < NVP_LOOP_LEVELS; level++) begin
      if (open_level[level]) inner_remaining = remaining_q[level];
    end
  end

  // outer_used_q entries of the outermost body come before this LOOP, so its
  // own body would end at entry outer_used_q + IMM, counting from 0.
  assign body_last = {1'b0, outer_used_q} + (BodyW + 1)'(imm);

  assign nesting_error = is_loop && open_level[NVP_LOOP_LEVELS-1];
  assign body_error = is_loop && open_level[0] && body_last >= {1'b0, MaxBody};
  assign overlap_error = is_loop && open_level[0] && imm >= inner_remaining;

  always_comb begin
    error_o = '0;
    if (undefined) begin
      error_o[ErrUndefined] = 1'b1;
    end else if (nesting_error) begin
      error_o[ErrNesting] = 1'b1;
    end else if (body_error) begin
      error_o[ErrBody] = 1'b1;
    end else if (overlap_error) begin
      error_o[ErrOverlap] = 1'b1;
    end
  end

  // Every accepted command, rejected or not, is one entry of each open body.
  always_comb begin
    for (int level = 0; level < NVP_LOOP_LEVELS; level++) begin
      remaining_d[level] = open_level[level] ? remaining_q[level] - 1'b1 : '0;
    end
    outer_used_d = remaining_d[0] != '0 ? outer_used_q + 1'b1 : '0;

    if (is_loop && error_o == '0) begin
      if (!open_level[0]) begin
        remaining_d[0] = BodyW'(imm);
      end else if (!open_level[1]) begin
        remaining_d[1] = BodyW'(imm);
      end else begin
        remaining_d[2] = BodyW'(imm);
      end
    end
  end

  // An abort empties the command FIFO at this edge, and the bodies of the
  // discarded commands close with it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q  <= '0;
      outer_used_q <= '0;
    end else if (abort_i) begin
      remaining_q  <= '0;
      outer_used_q <= '0;
    end else if (accept_i) begin
      remaining_q  <= remaining_d;
      outer_used_q <= outer_used_d;
    end
  end

  // Decoded instruction
  always_comb begin
    uop_o = '0;
    if (error_o == '0) begin
      uop_o.unit = nvp_unit_e'(unit_field);
      uop_o.func = func;
      uop_o.vd = instr_i[NVP_F_VD_LO+:NVP_VREG_W];
      uop_o.vs1 = instr_i[NVP_F_VS1_LO+:NVP_VREG_W];
      uop_o.vs2 = instr_i[NVP_F_VS2_LO+:NVP_VREG_W];
      uop_o.vs3 = instr_i[NVP_F_VS3_LO+:NVP_VREG_W];
      uop_o.ar = instr_i[NVP_F_AR_LO+:NVP_AREG_W];
      uop_o.acc = instr_i[NVP_F_ACC_LO+:NVP_ACC_IDX_W];
      uop_o.src = nvp_src_e'(src_field);
      uop_o.rnd_en = instr_i[NVP_F_RND_EN];
      uop_o.rnd = nvp_rnd_e'(instr_i[NVP_F_RND_LO+:2]);
      uop_o.sat_en = instr_i[NVP_F_SAT_EN];
      uop_o.sat = instr_i[NVP_F_SAT];
      uop_o.postmod = instr_i[NVP_F_POSTMOD];
      uop_o.wb = wb;
      uop_o.shift = shift_field;
      uop_o.q15 = q15;
      uop_o.amode = nvp_amode_e'(amode_field);
      uop_o.circ = circ;
      uop_o.log2n = log2n;
      uop_o.imm = imm;
      uop_o.scalar0 = scalar0_i;
      uop_o.scalar1 = scalar1_i;
      uop_o.rd_vs1 = uses_a;
      uop_o.rd_vs2 = rd_vs2_direct || (uses_b && src_field == NVP_SRC_VEC);
      uop_o.rd_vs3 = rd_vs3_direct || uses_c;
      uop_o.rd_elem = uses_b && src_field == NVP_SRC_ELEM;
      uop_o.wr_vd = wr_vd;
      uop_o.wr_vd1 = wr_vd1;
      uop_o.vector = unit_field != NVP_UNIT_CTRL;
      uop_o.result = result;
    end else begin
      // A rejected command travels as a NOP with every other field cleared, so
      // no unit can take a post-modify or a loop count from it.
      uop_o.unit = NVP_UNIT_CTRL;
      uop_o.func = NVP_CTRL_NOP;
      uop_o.rejected = 1'b1;
    end
  end

  // Assertions
  `NVP_ASSERT(DecodeOneError, $onehot0(error_o))
  `NVP_ASSERT(DecodeNoAcceptOnAbort, !(abort_i && accept_i))
  `NVP_ASSERT(DecodeLevelsNested, !open_level[1] || open_level[0])
  `NVP_ASSERT(DecodeLevelsNested2, !open_level[2] || open_level[1])
  `NVP_ASSERT(DecodeInnerWithinOuter,
              remaining_q[1] <= remaining_q[0] && remaining_q[2] <= remaining_q[1])
  `NVP_ASSERT(DecodeOuterIdle, open_level[0] || outer_used_q == '0)
  `NVP_ASSERT(DecodeOuterFits, {1'b0, outer_used_q} + {1'b0, remaining_q[0]} <= {1'b0, MaxBody})
  `NVP_ASSERT_KNOWN(DecodeErrorKnown, accept_i ? error_o : '0)
  `NVP_COVER(DecodeRejectNesting, accept_i && error_o[ErrNesting])
  `NVP_COVER(DecodeRejectBody, accept_i && error_o[ErrBody])
  `NVP_COVER(DecodeRejectOverlap, accept_i && error_o[ErrOverlap])
  `NVP_COVER(DecodeThreeLevels, &open_level)

endmodule
