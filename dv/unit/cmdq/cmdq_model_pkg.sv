// Reference model of command decode and loop nesting for the nvp_cmdq testbench
package cmdq_model_pkg;
  import nvp_pkg::*;

  // ERROR register bits
  localparam int ErrNone = -1;
  localparam int ErrUndefined = 0;
  localparam int ErrNesting = 1;
  localparam int ErrBody = 2;
  localparam int ErrOverlap = 3;

  // Operand use, one bit per column of the operand table
  typedef struct packed {
    bit a;       // VS1 element
    bit b;       // second operand chosen by SRC
    bit c;       // VS3 element
    bit vs2;     // VS2 read whatever SRC says
    bit vs3;     // VS3 read whatever SRC says
    bit vd;
    bit vd1;
    bit result;
  } use_t;

  // Loop bodies seen so far, as the stream index of each open body's last entry
  class nest_model;
    int index;
    int outer_loop;
    int body_end[$];

    function void reset();
      index = 0;
      outer_loop = 0;
      body_end.delete();
    endfunction

    function void close_bodies();
      while (body_end.size() > 0 && body_end[$] < index) void'(body_end.pop_back());
    endfunction

    function int depth();
      close_bodies();
      return body_end.size();
    endfunction

    // Rejection of a LOOP with a legal body length at the current position
    function int check_loop(int body);
      close_bodies();
      if (body_end.size() == NVP_LOOP_LEVELS) return ErrNesting;
      if (body_end.size() > 0) begin
        if (index + body - outer_loop > NVP_LOOPBUF_DEPTH) return ErrBody;
        if (index + body > body_end[$]) return ErrOverlap;
      end
      return ErrNone;
    endfunction

    // An abort discards every queued command, and with them every open body
    function void discard();
      body_end.delete();
    endfunction

    function void accept(bit opens_loop, int body);
      close_bodies();
      if (opens_loop) begin
        if (body_end.size() == 0) outer_loop = index;
        body_end.push_back(index + body);
      end
      index++;
    endfunction
  endclass

  // Operand use of one instruction, or 0 in known when FUNC is not defined
  function automatic use_t operand_use(int unit_code, int func, int src, int amode, bit wb,
                                       output bit known);
    use_t u;
    u = '0;
    known = 1'b1;
    case (unit_code)
      0: begin
        if (func > 9) known = 1'b0;
        u.result = func == 6 || func == 7;
      end
      1: begin
        case (func)
          0, 8, 9, 10, 11, 12, 13, 14, 15, 16, 18, 19, 20: begin
            u.a = 1;
            u.b = 1;
            u.vd = 1;
          end
          17: begin
            u.a = 1;
            u.vd = 1;
          end
          1, 2, 3: begin
            u.a = 1;
            u.b = 1;
            u.vd = wb;
          end
          4, 5: begin
            u.a = 1;
            u.b = 1;
            u.c = 1;
            u.vd = wb;
          end
          6: u.vd = 1;
          default: known = 1'b0;
        endcase
      end
      2: begin
        case (func)
          0, 1, 2, 6, 7, 8, 9, 10: begin
            u.a = 1;
            u.b = 1;
            u.vd = 1;
          end
          3, 4, 5: begin
            u.a = 1;
            u.b = 1;
            u.c = 1;
            u.vd = 1;
          end
          11, 12, 13, 14: begin
            u.a = 1;
            u.vd = 1;
          end
          default: known = 1'b0;
        endcase
      end
      3: begin
        case (func)
          0, 1: begin
            u.a = 1;
            u.vs2 = 1;
            u.vs3 = src == 0;
            u.vd = 1;
            u.vd1 = 1;
          end
          2: begin
            u.a = 1;
            u.vs2 = 1;
            u.vd = 1;
            u.vd1 = 1;
          end
          3, 4: begin
            u.a = 1;
            u.vd = 1;
          end
          5, 6, 7, 8, 9, 10: begin
            u.a = 1;
            u.vs2 = 1;
            u.vs3 = 1;
            u.vd = 1;
            u.vd1 = 1;
          end
          default: known = 1'b0;
        endcase
      end
      4: begin
        case (func)
          0, 1: begin
            u.a = 1;
            u.vs2 = 1;
            u.vd = 1;
          end
          2, 3, 4, 8, 11: begin
            u.a = 1;
            u.vd = 1;
          end
          5, 6, 7: begin
            u.a = 1;
            u.vs2 = 1;
            u.vd = 1;
            u.vd1 = 1;
          end
          9: u.vd = 1;
          10: begin
            u.a = 1;
            u.result = 1;
          end
          default: known = 1'b0;
        endcase
      end
      5: begin
        case (func)
          0: begin
            u.vs2 = amode == 2;
            u.vd = 1;
          end
          1: begin
            u.a = 1;
            u.vs2 = amode == 2;
          end
          default: known = 1'b0;
        endcase
      end
      default: known = 1'b0;
    endcase
    return u;
  endfunction

  // A fixed-point readout (VMUL, VRDACC, or a MAC form with WB) shifts right by
  // F + SHIFT, with F 31 for Q31 or 15 for Q15 and SHIFT a signed field, and a
  // negative sum is undefined.
  function automatic bit readout_shift_undefined(logic [63:0] word);
    int unit_code = int'(word[63:61]);
    int func = int'(word[60:56]);
    int shift = int'($signed(word[20:15]));
    int fraction = word[14] ? 15 : 31;
    bit readout;
    readout = unit_code == 1 && (func == 0 || func == 6 || (func >= 1 && func <= 5 && word[21]));
    return readout && fraction + shift < 0;
  endfunction

  // Expected FIFO entry and ERROR bit of one command; advances the nest model
  function automatic nvp_uop_t model_decode(logic [63:0] word, logic [31:0] s0, logic [31:0] s1,
                                            nest_model nest, output int error);
    nvp_uop_t uop;
    use_t u;
    bit known;
    int unit_code = int'(word[63:61]);
    int func = int'(word[60:56]);
    int src = int'(word[29:28]);
    int amode = int'(word[13:12]);
    bit circ = word[11];
    int imm = int'(word[6:0]);
    int vl = int'(s0[6:0]);
    bit is_loop = unit_code == 0 && func == 1;
    bit undefined;

    u = operand_use(unit_code, func, src, amode, word[21], known);
    undefined = !known || src == 3 || amode == 3;
    if (src == 2 && !((unit_code == 1 || unit_code == 2) && u.b)) undefined = 1;
    if (is_loop && (imm == 0 || imm > 64)) undefined = 1;
    if (unit_code == 0 && func == 2 && (vl == 0 || vl > 64)) undefined = 1;
    if (unit_code == 5 && circ && amode == 2) undefined = 1;
    if (unit_code == 3 && func == 0 && (word[10:7] == 0 || word[10:7] > 12)) undefined = 1;
    if (unit_code == 4 && func == 7 && imm > 5) undefined = 1;
    if (readout_shift_undefined(word)) undefined = 1;

    if (undefined) error = ErrUndefined;
    else if (is_loop) error = nest.check_loop(imm);
    else error = ErrNone;
    nest.accept(is_loop && error == ErrNone, imm);

    uop = '0;
    if (error != ErrNone) begin
      uop.rejected = 1'b1;
      return uop;
    end
    uop.unit = nvp_unit_e'(word[63:61]);
    uop.func = word[60:56];
    uop.vd = word[55:51];
    uop.vs1 = word[50:46];
    uop.vs2 = word[45:41];
    uop.vs3 = word[40:36];
    uop.ar = word[35:33];
    uop.acc = word[32:30];
    uop.src = nvp_src_e'(word[29:28]);
    uop.rnd_en = word[27];
    uop.rnd = nvp_rnd_e'(word[26:25]);
    uop.sat_en = word[24];
    uop.sat = word[23];
    uop.postmod = word[22];
    uop.wb = word[21];
    uop.shift = word[20:15];
    uop.q15 = word[14];
    uop.amode = nvp_amode_e'(word[13:12]);
    uop.circ = word[11];
    uop.log2n = word[10:7];
    uop.imm = word[6:0];
    uop.scalar0 = s0;
    uop.scalar1 = s1;
    uop.rd_vs1 = u.a;
    uop.rd_vs2 = u.vs2 || (u.b && src == 0);
    uop.rd_vs3 = u.vs3 || u.c;
    uop.rd_elem = u.b && src == 2;
    uop.wr_vd = u.vd;
    uop.wr_vd1 = u.vd1;
    uop.vector = unit_code != 0;
    uop.result = u.result;
    return uop;
  endfunction

  // Instruction word builder
  function automatic logic [63:0] encode(int unit_code, int func, int src = 0, int amode = 0,
                                         int imm = 0, bit wb = 0, bit circ = 0, int log2n = 0,
                                         int shift = 0, bit q15 = 0);
    logic [63:0] word;
    word = '0;
    word[63:61] = 3'(unit_code);
    word[60:56] = 5'(func);
    word[29:28] = 2'(src);
    word[21] = wb;
    word[20:15] = 6'(shift);
    word[14] = q15;
    word[13:12] = 2'(amode);
    word[11] = circ;
    word[10:7] = 4'(log2n);
    word[6:0] = 7'(imm);
    return word;
  endfunction

endpackage
