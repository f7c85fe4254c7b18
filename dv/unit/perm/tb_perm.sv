// Unit testbench of nvp_perm against a model of the permute instructions
module tb_perm;
  import nvp_pkg::*;

  localparam int unsigned Lanes = NVP_LANES;
  localparam int unsigned Elems = NVP_ELEMS;
  localparam int unsigned Groups = NVP_GROUPS;
  localparam longint unsigned Seed = 64'h5851_f42d_4c95_7f2d;
  localparam int unsigned RandomInstrs = 3000;
  localparam int unsigned HoldInstrs = 24;
  localparam int unsigned HoldCycles = 12;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned SatLatency = 2;
  localparam int unsigned ReduceLatency = 6;
  // Stale groups of a squashed instruction reach the unit up to three cycles
  // after the squash, as they would from the operand collector.
  localparam int unsigned DrainCycles = 5;

  class instr_c;
    int unsigned seq;
    nvp_dispatch_t disp;
    nvp_perm_e func;
    int vl;
    int groups;
    logic [31:0] vs1[Elems];
    logic [31:0] vs2[Elems];
    logic [31:0] out[2][Elems];
    bit writes[2];
    bit out_seen[2][Groups];
    int writes_left;
    bit is_vmvs;
    logic [31:0] value;
    int elem_group;
    bit clear_seen[Groups];
    int clears;
    int clears_done_cycle;
    bit sat;
    int delivered;
    bit done;
    bit dead;
    bit committed;
    // stimulus knobs
    int offer_pct;
    int gnt_pct;
    int horizon_pct;
    int horizon_hold;
    bit rate;
    int squash_group;
    bit reset_here;
    // measurements
    int first_write;
    int last_write;
    int write_count;
    int first_accept;
    int hold_start;
    int last_accept;
    int stall_mark;
    bit requested;
  endclass

  logic clk;
  logic rst_n;

  logic                        opnd_valid;
  nvp_group_t                  opnd_grp;
  logic [2:0][Lanes-1:0][31:0] opnd_data;
  logic                        opnd_ready;
  nvp_wrreq_t                  wrreq;
  logic [Lanes-1:0][31:0]      wr_data;
  logic                        wr_gnt;
  nvp_horizon_t                horizon;
  nvp_squash_t                 squash;
  nvp_commit_t                 commit;
  nvp_clear_t                  clear;
  nvp_done_t                   done;
  logic                        result_push;
  logic [31:0]                 result_data;
  logic                        sat_set;
  logic                        busy;

  nvp_perm #(
    .Lanes (Lanes)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .opnd_valid_i (opnd_valid),
    .opnd_grp_i   (opnd_grp),
    .opnd_data_i  (opnd_data),
    .opnd_ready_o (opnd_ready),
    .wrreq_o      (wrreq),
    .wr_data_o    (wr_data),
    .wr_gnt_i     (wr_gnt),
    .horizon_i    (horizon),
    .squash_i     (squash),
    .commit_i     (commit),
    .clear_o      (clear),
    .done_o       (done),
    .result_push_o(result_push),
    .result_data_o(result_data),
    .sat_set_o    (sat_set),
    .busy_o       (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "tb_random.svh"

  int unsigned cycle;
  int unsigned errors;
  int unsigned wrapped;

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many mismatches");
  endtask

  // model
  function automatic longint sext(logic [31:0] value, int bits);
    longint wide;
    wide = longint'(value);
    return (wide <<< (64 - bits)) >>> (64 - bits);
  endfunction

  function automatic logic [31:0] fit(longint value, int bits, bit sat, inout bit flag);
    longint high;
    longint low;
    high = (longint'(1) <<< (bits - 1)) - 1;
    low = -(longint'(1) <<< (bits - 1));
    if (!sat && (value > high || value < low)) wrapped++;
    if (sat && value > high) begin
      flag = 1'b1;
      value = high;
    end else if (sat && value < low) begin
      flag = 1'b1;
      value = low;
    end
    return 32'(value) & ((bits == 32) ? 32'hffff_ffff : 32'h0000_ffff);
  endfunction

  // One half (bits 16) or the whole element (bits 32) of a reduction
  function automatic logic [31:0] reduce_part(instr_c x, int shift, int bits, bit sat,
                                              inout bit flag);
    longint total;
    longint element;
    for (int i = 0; i < x.vl; i++) begin
      element = sext(x.vs1[i] >> shift, bits);
      if (i == 0) total = element;
      else if (x.func == NVP_PERM_VREDSUM) total += element;
      else if (x.func == NVP_PERM_VREDMAX) total = (element > total) ? element : total;
      else total = (element < total) ? element : total;
    end
    return fit(total, bits, x.func == NVP_PERM_VREDSUM && sat, flag);
  endfunction

  function automatic void model(instr_c x);
    int s;
    int d;
    int e;
    logic [31:0] sequence_[2*Elems];
    logic [31:0] joined[2*Elems];
    logic [31:0] total;
    bit flag;
    bit sat;
    nvp_uop_t uop;
    uop = x.disp.uop;
    sat = uop.sat_en ? uop.sat : x.disp.mode.sat;
    s = (uop.src == NVP_SRC_SCAL) ? int'(uop.scalar0[6:0]) : int'(uop.imm);
    if (s > x.vl) s = x.vl;
    d = 1 << uop.imm;
    e = int'(uop.imm[5:0]);
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < Elems; i++) x.out[k][i] = 'x;
    end
    x.writes[0] = x.func != NVP_PERM_VMVS;
    x.writes[1] = x.func inside {NVP_PERM_VZIP, NVP_PERM_VUNZIP, NVP_PERM_VBFLY};
    x.sat = 1'b0;
    unique case (x.func)
      NVP_PERM_VSLUP: begin
        for (int i = 0; i < x.vl; i++) x.out[0][i] = (i >= s) ? x.vs1[i-s] : x.vs2[x.vl-s+i];
      end
      NVP_PERM_VSLDN: begin
        for (int i = 0; i < x.vl; i++) begin
          x.out[0][i] = (i + s < x.vl) ? x.vs1[i+s] : x.vs2[i+s-x.vl];
        end
      end
      NVP_PERM_VREDSUM, NVP_PERM_VREDMAX, NVP_PERM_VREDMIN: begin
        flag = 1'b0;
        if (uop.q15) begin
          total[31:16] = reduce_part(x, 16, 16, sat, flag)[15:0];
          total[15:0] = reduce_part(x, 0, 16, sat, flag)[15:0];
        end else begin
          total = reduce_part(x, 0, 32, sat, flag);
        end
        x.sat = flag;
        for (int i = 0; i < x.vl; i++) x.out[0][i] = total;
      end
      NVP_PERM_VZIP: begin
        for (int i = 0; i < x.vl; i++) begin
          sequence_[2*i] = x.vs1[i];
          sequence_[2*i+1] = x.vs2[i];
        end
        for (int i = 0; i < x.vl; i++) begin
          x.out[0][i] = sequence_[i];
          x.out[1][i] = sequence_[i+x.vl];
        end
      end
      NVP_PERM_VUNZIP: begin
        for (int i = 0; i < x.vl; i++) begin
          joined[i] = x.vs1[i];
          joined[i+x.vl] = x.vs2[i];
        end
        for (int i = 0; i < x.vl; i++) begin
          x.out[0][i] = joined[2*i];
          x.out[1][i] = joined[2*i+1];
        end
      end
      NVP_PERM_VBFLY: begin
        // a partner at or above VL reads as zero
        for (int i = 0; i < x.vl; i++) begin
          if ((i & d) != 0) continue;
          x.out[0][i] = x.vs1[i];
          x.out[1][i] = (i + d < x.vl) ? x.vs1[i+d] : 32'h0;
          if (i + d < x.vl) begin
            x.out[0][i+d] = x.vs2[i];
            x.out[1][i+d] = x.vs2[i+d];
          end
        end
      end
      NVP_PERM_VMV: for (int i = 0; i < x.vl; i++) x.out[0][i] = x.vs1[i];
      NVP_PERM_VSPLAT: for (int i = 0; i < x.vl; i++) x.out[0][i] = uop.scalar0;
      NVP_PERM_VMVS: x.value = (e < x.vl) ? x.vs1[e] : 32'h0;
      NVP_PERM_VINS: begin
        for (int i = 0; i < x.vl; i++) x.out[0][i] = (i == e) ? uop.scalar0 : x.vs1[i];
      end
      default: $fatal(1, "model: function %0d", x.func);
    endcase
    x.elem_group = (e < x.vl) ? e / Lanes : x.groups - 1;
    x.writes_left = x.groups * (int'(x.writes[0]) + int'(x.writes[1]));
  endfunction

  // Hand-worked answers that keep the model honest before it judges the design
  function automatic instr_c bare(nvp_perm_e func, int vl);
    instr_c x;
    x = new();
    x.disp = '0;
    x.disp.uop.func = 5'(func);
    x.disp.mode = NVP_MODE_RESET;
    x.func = func;
    x.vl = vl;
    x.groups = (vl + Lanes - 1) / Lanes;
    for (int i = 0; i < Elems; i++) begin
      x.vs1[i] = 32'(i);
      x.vs2[i] = 32'(100 + i);
    end
    return x;
  endfunction

  task automatic expect_word(string name, logic [31:0] got, logic [31:0] expected);
    if (got !== expected) $fatal(1, "model check %s: %08h, expected %08h", name, got, expected);
  endtask

  task automatic model_self_test();
    instr_c x;
    x = bare(NVP_PERM_VSLUP, 4);
    x.disp.uop.imm = 7'd1;
    model(x);
    expect_word("slide up fill", x.out[0][0], 32'd103);
    expect_word("slide up", x.out[0][3], 32'd2);
    x = bare(NVP_PERM_VSLDN, 5);
    x.disp.uop.imm = 7'd2;
    model(x);
    expect_word("slide down", x.out[0][2], 32'd4);
    expect_word("slide down fill", x.out[0][3], 32'd100);
    x = bare(NVP_PERM_VSLDN, 5);
    x.disp.uop.imm = 7'd90;
    model(x);
    expect_word("slide past VL", x.out[0][1], 32'd101);
    x = bare(NVP_PERM_VZIP, 4);
    model(x);
    expect_word("zip", x.out[0][1], 32'd100);
    expect_word("zip second", x.out[1][2], 32'd3);
    x = bare(NVP_PERM_VUNZIP, 4);
    model(x);
    expect_word("unzip", x.out[0][3], 32'd102);
    expect_word("unzip second", x.out[1][1], 32'd3);
    x = bare(NVP_PERM_VZIP, 3);
    model(x);
    expect_word("zip odd VL", x.out[0][2], 32'd1);
    expect_word("zip odd VL second", x.out[1][0], 32'd101);
    expect_word("zip odd VL second last", x.out[1][2], 32'd102);
    x = bare(NVP_PERM_VUNZIP, 3);
    model(x);
    expect_word("unzip odd VL", x.out[0][2], 32'd101);
    expect_word("unzip odd VL second", x.out[1][1], 32'd100);
    expect_word("unzip odd VL second last", x.out[1][2], 32'd102);
    x = bare(NVP_PERM_VBFLY, 8);
    x.disp.uop.imm = 7'd1;
    model(x);
    expect_word("butterfly", x.out[0][2], 32'd100);
    expect_word("butterfly second", x.out[1][1], 32'd3);
    expect_word("butterfly second partner", x.out[1][6], 32'd106);
    x = bare(NVP_PERM_VREDSUM, 2);
    x.vs1[0] = 32'h7fff_ffff;
    x.vs1[1] = 32'h0000_0001;
    model(x);
    expect_word("sum saturates", x.out[0][1], 32'h7fff_ffff);
    if (!x.sat) $fatal(1, "model check: saturation flag");
    x.disp.mode.sat = 1'b0;
    model(x);
    expect_word("sum wraps", x.out[0][0], 32'h8000_0000);
    x = bare(NVP_PERM_VREDMIN, 3);
    x.disp.uop.q15 = 1'b1;
    x.vs1[0] = 32'h8000_0005;
    x.vs1[1] = 32'h7fff_fffe;
    x.vs1[2] = 32'h0001_0003;
    model(x);
    expect_word("q15 min", x.out[0][2], 32'h8000_fffe);
    x.func = NVP_PERM_VREDSUM;
    model(x);
    expect_word("q15 sum", x.out[0][0], 32'h0000_0006);
    x.vs1[1] = 32'h8000_8000;
    model(x);
    expect_word("q15 sum high saturates", x.out[0][0], 32'h8000_8008);
  endtask

  // stimulus
  int unsigned seq_next;
  instr_c schedule[$];

  function automatic logic [31:0] element(int flavour);
    logic [31:0] special[8];
    special = '{32'h7fff_ffff, 32'h8000_0000, 32'h7fff_7fff, 32'h8000_8000, 32'h0000_0000,
                32'hffff_ffff, 32'h4000_4000, 32'hc000_c000};
    unique case (flavour)
      1: return chance(80) ? 32'h7fff_ffff : random32();
      2: return chance(80) ? 32'h8000_0000 : random32();
      3: return chance(80) ? 32'h7fff_7fff : 32'h4000_4000;
      4: return chance(80) ? 32'h8000_8000 : 32'hc000_c000;
      default: return chance(20) ? special[below(8)] : random32();
    endcase
  endfunction

  function automatic instr_c make(nvp_perm_e func, int vl);
    instr_c x;
    int flavour;
    x = new();
    x.func = func;
    x.vl = vl;
    x.groups = (vl + Lanes - 1) / Lanes;
    x.disp = '0;
    x.disp.uop.unit = NVP_UNIT_PERM;
    x.disp.uop.func = 5'(func);
    x.disp.uop.vd = 5'(below(32));
    x.disp.uop.vs1 = 5'(below(32));
    x.disp.uop.vs2 = 5'(below(32));
    x.disp.uop.src = chance(30) ? NVP_SRC_SCAL : NVP_SRC_VEC;
    x.disp.uop.imm = (func == NVP_PERM_VBFLY) ? 7'(below(6)) : 7'(random32());
    x.disp.uop.q15 = chance(50);
    x.disp.uop.sat_en = chance(50);
    x.disp.uop.sat = chance(50);
    x.disp.uop.scalar0 = random32();
    x.disp.uop.scalar1 = random32();
    x.disp.uop.vector = 1'b1;
    x.disp.uop.rd_vs1 = func != NVP_PERM_VSPLAT;
    x.disp.uop.rd_vs2 = func inside {NVP_PERM_VSLUP, NVP_PERM_VSLDN, NVP_PERM_VZIP,
                                     NVP_PERM_VUNZIP, NVP_PERM_VBFLY};
    x.disp.uop.wr_vd = func != NVP_PERM_VMVS;
    x.disp.uop.wr_vd1 = func inside {NVP_PERM_VZIP, NVP_PERM_VUNZIP, NVP_PERM_VBFLY};
    x.disp.uop.result = func == NVP_PERM_VMVS;
    x.disp.mode = NVP_MODE_RESET;
    x.disp.mode.sat = chance(50);
    x.disp.mode.vl = 7'(vl);
    x.disp.groups = 4'(x.groups);
    x.disp.last_mask = 8'((16'(1) << (vl - Lanes * (x.groups - 1))) - 1);
    flavour = chance(30) ? 1 + below(4) : 0;
    for (int i = 0; i < Elems; i++) begin
      x.vs1[i] = element(flavour);
      x.vs2[i] = element(0);
    end
    x.offer_pct = 100;
    x.gnt_pct = 100;
    x.horizon_pct = 100;
    x.horizon_hold = 0;
    x.rate = 1'b0;
    x.squash_group = -1;
    x.reset_here = 1'b0;
    x.first_write = -1;
    x.last_write = -1;
    x.write_count = 0;
    x.first_accept = -1;
    x.hold_start = -1;
    x.last_accept = -1;
    x.requested = 1'b0;
    return x;
  endfunction

  function automatic void set_amount(instr_c x, int amount, bit by_scalar);
    if (by_scalar) begin
      x.disp.uop.src = NVP_SRC_SCAL;
      x.disp.uop.scalar0[6:0] = 7'(amount);
      x.disp.uop.imm = 7'(random32());
    end else begin
      x.disp.uop.src = NVP_SRC_VEC;
      x.disp.uop.imm = 7'(amount);
    end
  endfunction

  function automatic void stress(instr_c x);
    x.offer_pct = 30 + below(71);
    x.gnt_pct = 30 + below(71);
    x.horizon_pct = 20 + below(81);
  endfunction

  function automatic nvp_perm_e random_func();
    return nvp_perm_e'(below(12));
  endfunction

  function automatic int random_vl(nvp_perm_e func);
    int vl;
    unique case (below(4))
      0, 1: vl = 64;
      2: vl = 1 + below(16);
      default: vl = 1 + below(64);
    endcase
    return vl;
  endfunction

  function automatic void add(instr_c x);
    x.seq = seq_next++;
    schedule.push_back(x);
  endfunction

  task automatic build_schedule();
    instr_c x;
    int small_vl[7];
    int even_vl[5];
    int amounts[9];
    small_vl = '{1, 3, 7, 8, 9, 13, 63};
    even_vl = '{2, 6, 10, 40, 62};

    // every function at VL 64 and at small and odd VL
    for (int f = 0; f < 12; f++) begin
      add(make(nvp_perm_e'(f), 64));
      foreach (small_vl[k]) add(make(nvp_perm_e'(f), small_vl[k]));
      if (nvp_perm_e'(f) inside {NVP_PERM_VZIP, NVP_PERM_VUNZIP}) begin
        foreach (even_vl[k]) add(make(nvp_perm_e'(f), even_vl[k]));
      end
    end

    // every butterfly distance
    for (int d = 0; d < 6; d++) begin
      foreach (small_vl[k]) begin
        x = make(NVP_PERM_VBFLY, (k == 0) ? 64 : small_vl[k]);
        x.disp.uop.imm = 7'(d);
        add(x);
      end
    end

    // slide amounts, by IMM and by S0, at VL 64 and at odd VL
    foreach (small_vl[v]) begin
      int vl;
      vl = (v == 0) ? 64 : small_vl[v];
      amounts = '{0, 1, 7, 8, 9, vl - 1, vl, vl + 1 + below(127 - vl), 127};
      for (int up = 0; up < 2; up++) begin
        foreach (amounts[k]) begin
          x = make(up ? NVP_PERM_VSLUP : NVP_PERM_VSLDN, vl);
          set_amount(x, amounts[k], chance(50));
          add(x);
        end
      end
    end

    // element index of VMVS and VINS below, at and above VL
    for (int k = 0; k < 16; k++) begin
      x = make(k < 8 ? NVP_PERM_VMVS : NVP_PERM_VINS, 1 + below(64));
      unique case (k % 4)
        0: x.disp.uop.imm = 7'(x.vl - 1);
        1: x.disp.uop.imm = 7'(x.vl + below(64 - x.vl + 1)) | 7'h40;
        2: x.disp.uop.imm = 7'(below(x.vl));
        default: x.disp.uop.imm = 7'(x.vl);
      endcase
      add(x);
    end

    // reductions that saturate or wrap in both formats
    for (int k = 0; k < 32; k++) begin
      x = make(nvp_perm_e'(NVP_PERM_VREDSUM + below(3)), k < 24 ? 64 : 1 + below(64));
      x.disp.uop.q15 = k[0];
      x.disp.uop.sat_en = 1'b1;
      x.disp.uop.sat = k[1];
      for (int i = 0; i < Elems; i++) x.vs1[i] = element(k[0] ? 3 + k[2] : 1 + k[2]);
      add(x);
    end

    // output rate at VL 64
    for (int k = 0; k < 16; k++) begin
      nvp_perm_e funcs[8];
      funcs = '{NVP_PERM_VMV, NVP_PERM_VSLUP, NVP_PERM_VSLDN, NVP_PERM_VBFLY, NVP_PERM_VBFLY,
                NVP_PERM_VSLUP, NVP_PERM_VZIP, NVP_PERM_VUNZIP};
      x = make(funcs[k % 8], 64);
      if (funcs[k % 8] == NVP_PERM_VBFLY) x.disp.uop.imm = 7'(k % 8 == 3 ? 0 : (k < 8 ? 4 : 5));
      else if (funcs[k % 8] inside {NVP_PERM_VSLUP, NVP_PERM_VSLDN}) set_amount(x, k < 8 ? 1 : 9, 1'b0);
      x.rate = 1'b1;
      add(x);
    end

    // squash of a VMVS at its trap point and of an instruction not yet started
    for (int k = 0; k < 24; k++) begin
      add(make(random_func(), random_vl(NVP_PERM_VMV)));
      x = make(k % 2 ? NVP_PERM_VMVS : random_func(), random_vl(NVP_PERM_VZIP));
      if (k % 2 == 1) begin
        int e;
        e = int'(x.disp.uop.imm[5:0]);
        x.squash_group = below(((e < x.vl) ? e / Lanes : x.groups - 1) + 1);
      end else begin
        x.squash_group = 0;
      end
      add(x);
    end

    // writes held at the horizon
    // Output group 0 of these functions needs input group 0 alone, so it sits
    // in the write stage for nearly all of the hold.
    for (int k = 0; k < HoldInstrs; k++) begin
      nvp_perm_e funcs[5];
      funcs = '{NVP_PERM_VMV, NVP_PERM_VSPLAT, NVP_PERM_VINS, NVP_PERM_VZIP, NVP_PERM_VBFLY};
      x = make(funcs[below(5)], random_vl(NVP_PERM_VMV));
      if (x.func == NVP_PERM_VBFLY) x.disp.uop.imm = 7'(below(3));
      x.horizon_hold = HoldCycles;
      add(x);
    end

    // random programs with gaps, write stalls, horizon holds and one reset
    for (int k = 0; k < RandomInstrs; k++) begin
      nvp_perm_e func;
      func = random_func();
      x = make(func, (k == RandomInstrs / 2) ? 64 : random_vl(func));
      if ((k / 200) % 2 == 1) stress(x);
      if (k == RandomInstrs / 2) x.reset_here = 1'b1;
      add(x);
    end
  endtask


  // driver and checker state
  instr_c      cur;
  instr_c      live[$];
  instr_c      by_seq[int unsigned];
  int          group_index;
  bit          offering;
  int unsigned commit_seq;
  int unsigned horizon_seq;
  int          sat_due[$];
  int          squash_at;
  bit          in_reset;
  int          reset_left;
  bit          after_reset;

  // coverage of the stimulus
  int unsigned hit_func[12];
  int unsigned hit_distance[6];
  int unsigned hit_rate;
  int unsigned hit_squash;
  int unsigned hit_stale;
  int unsigned hit_reset;
  int unsigned hit_gnt_wait;
  int unsigned hit_horizon_wait;
  int unsigned hit_out_of_order;
  int unsigned hit_sat;
  int unsigned hit_results;
  int unsigned hit_gap;
  int          boundary_gap;
  int          boundary_gap_max;

  function automatic instr_c find(nvp_tag_t tag);
    foreach (live[i]) begin
      if (!live[i].dead && nvp_tag_t'(live[i].seq) == tag) return live[i];
    end
    return null;
  endfunction

  function automatic bit finished(instr_c x);
    return x.dead || (x.done && (x.committed || x.func != NVP_PERM_VMVS));
  endfunction

  function automatic bit older_done(instr_c x);
    foreach (live[i]) if (live[i].seq < x.seq && !live[i].dead && !live[i].done) return 1'b0;
    return 1'b1;
  endfunction

  // The horizon stops at a VMVS until the unit has cleared all of its groups,
  // and at a held instruction for its hold time. Other permute instructions
  // clear at dispatch, so such a stop stands for an older load or store that
  // has not cleared, which nvp_may_write treats the same way.
  function automatic bit horizon_stops(int unsigned seq);
    instr_c x;
    if (!by_seq.exists(seq) || by_seq[seq].dead) return 1'b0;
    x = by_seq[seq];
    if (x.is_vmvs && x.clears != x.groups) return 1'b1;
    return x.horizon_hold > 0 && (x.hold_start < 0 || int'(cycle) < x.hold_start + x.horizon_hold);
  endfunction

  function automatic bit all_idle();
    foreach (live[i]) if (!finished(live[i])) return 1'b0;
    return cur == null && schedule.size() == 0 && sat_due.size() == 0 && commit_seq == seq_next;
  endfunction

  task automatic start_next();
    cur = schedule.pop_front();
    model(cur);
    by_seq[cur.seq] = cur;
    live.push_back(cur);
    group_index = 0;
    hit_func[cur.func]++;
    if (cur.func == NVP_PERM_VBFLY) hit_distance[cur.disp.uop.imm]++;
    while (live.size() != 0 && finished(live[0])) void'(live.pop_front());
  endtask

  task automatic offer_group(instr_c x, int g);
    nvp_group_t grp;
    grp.tag = nvp_tag_t'(x.seq);
    grp.group = 3'(g);
    grp.first = g == 0;
    grp.last = g == x.groups - 1;
    grp.mask = grp.last ? x.disp.last_mask : 8'hff;
    grp.disp = x.disp;
    opnd_grp = grp;
    for (int lane = 0; lane < Lanes; lane++) begin
      opnd_data[0][lane] = x.vs1[g*Lanes+lane];
      opnd_data[1][lane] = x.vs2[g*Lanes+lane];
      opnd_data[2][lane] = random32();
    end
    opnd_valid = 1'b1;
  endtask

  // Everything in flight is lost at a reset
  task automatic kill_all();
    foreach (live[i]) live[i].dead = 1'b1;
    live.delete();
    cur = null;
    offering = 1'b0;
    opnd_valid = 1'b0;
    sat_due.delete();
    commit_seq = schedule.size() != 0 ? schedule[0].seq : seq_next;
    horizon_seq = commit_seq;
  endtask

  task automatic check_write();
    instr_c x;
    int k;
    int g;
    logic [7:0] mask;
    x = find(wrreq.tag);
    if (x == null) begin
      fail($sformatf("write of tag %0d, which is not live", wrreq.tag));
      return;
    end
    g = int'(wrreq.group);
    if (wrreq.vreg == x.disp.uop.vd) k = 0;
    else if (wrreq.vreg == x.disp.uop.vd + 5'd1) k = 1;
    else k = -1;
    if (k < 0 || !x.writes[k] || g >= x.groups) begin
      fail($sformatf("seq %0d: write of v%0d group %0d", x.seq, wrreq.vreg, g));
      return;
    end
    if (x.out_seen[k][g]) fail($sformatf("seq %0d: v%0d group %0d written twice", x.seq,
                                         wrreq.vreg, g));
    if (x.delivered <= g) fail($sformatf("seq %0d: group %0d written before it issued", x.seq, g));
    if (!nvp_may_write(horizon, wrreq.tag, wrreq.group)) fail("write ahead of the horizon");
    mask = (g == x.groups - 1) ? x.disp.last_mask : 8'hff;
    if (wrreq.mask != mask) fail($sformatf("seq %0d: mask %02h, expected %02h", x.seq,
                                           wrreq.mask, mask));
    for (int lane = 0; lane < Lanes; lane++) begin
      if (mask[lane] && wr_data[lane] !== x.out[k][g*Lanes+lane]) begin
        fail($sformatf("seq %0d func %0d vl %0d imm %0d: %s element %0d is %08h, expected %08h",
                       x.seq, x.func, x.vl, x.disp.uop.imm, k ? "VD+1" : "VD", g * Lanes + lane,
                       wr_data[lane], x.out[k][g*Lanes+lane]));
      end
    end
    if (g != x.delivered - 1) hit_out_of_order++;
    x.out_seen[k][g] = 1'b1;
    x.writes_left--;
    if (x.first_write < 0) begin
      x.first_write = cycle;
      // idle write cycles between two rate instructions in a row
      if (x.rate && by_seq.exists(x.seq - 1) && by_seq[x.seq-1].rate) begin
        boundary_gap = int'(cycle) - by_seq[x.seq-1].last_write - 1;
        if (boundary_gap > boundary_gap_max) boundary_gap_max = boundary_gap;
      end
    end
    x.last_write = cycle;
    x.write_count++;
    if (x.sat) begin
      sat_due.push_back(cycle);
      hit_sat++;
    end
  endtask

  function automatic bit nvp_perm_reduction_func(nvp_perm_e func);
    return func inside {NVP_PERM_VREDSUM, NVP_PERM_VREDMAX, NVP_PERM_VREDMIN};
  endfunction

  task automatic check_clear();
    instr_c x;
    int g;
    x = find(clear.tag);
    if (x == null || !x.is_vmvs) begin
      fail($sformatf("clear of tag %0d, which is not a live VMVS", clear.tag));
      return;
    end
    g = int'(clear.group);
    if (g >= x.groups || x.clear_seen[g]) fail($sformatf("seq %0d: clear of group %0d", x.seq, g));
    if (g < x.elem_group && x.delivered <= g) fail("clear ahead of its group");
    if (g >= x.elem_group && x.delivered <= x.elem_group) fail("clear ahead of the element");
    if (g == x.elem_group && x.clears != x.groups - 1) fail("element group not cleared last");
    x.clear_seen[g] = 1'b1;
    x.clears++;
    if (x.clears == x.groups) x.clears_done_cycle = cycle;
  endtask

  task automatic check_done();
    instr_c x;
    x = find(done.tag);
    if (x == null) begin
      fail($sformatf("done of tag %0d, which is not live", done.tag));
      return;
    end
    if (x.done) fail($sformatf("seq %0d: done twice", x.seq));
    if (x.writes_left != 0) fail($sformatf("seq %0d: done with %0d writes left", x.seq,
                                           x.writes_left));
    if (x.delivered != x.groups) fail($sformatf("seq %0d: done before its last group", x.seq));
    if (x.is_vmvs && x.clears != x.groups) fail($sformatf("seq %0d: done before its clears", x.seq));
    if (x.rate && x.write_count > 1 && x.last_write - x.first_write + 1 != x.write_count) begin
      fail($sformatf("seq %0d func %0d: %0d writes took %0d cycles", x.seq, x.func,
                     x.write_count, x.last_write - x.first_write + 1));
    end
    if (x.rate) hit_rate++;
    x.done = 1'b1;
  endtask

  task automatic step();
    bit fire_opnd;
    bit fire_wr;
    bit squash_now;
    instr_c committing;
    int unsigned cap;

    // reset in mid-stream
    if (in_reset) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n = 1'b1;
        in_reset = 1'b0;
        after_reset = 1'b1;
      end
      return;
    end
    if (cur != null && cur.reset_here && cur.delivered >= cur.groups / 2) begin
      rst_n = 1'b0;
      in_reset = 1'b1;
      reset_left = 3;
      hit_reset++;
      kill_all();
      squash = '0;
      commit = '0;
      wr_gnt = 1'b0;
      return;
    end
    if (after_reset) begin
      after_reset = 1'b0;
      if (busy || wrreq.valid || done.valid || clear.valid || sat_set) begin
        fail("outputs active after reset");
      end
    end

    // next instruction
    if (cur == null && squash_at < 0 && schedule.size() != 0) start_next();

    // horizon
    // A hold starts once the held instruction's first group is in and every
    // older instruction is done, so that it is not spent behind older writes.
    if (by_seq.exists(horizon_seq)) begin
      instr_c held;
      held = by_seq[horizon_seq];
      if (held.horizon_hold > 0 && held.hold_start < 0 && held.first_accept >= 0 && older_done(held))
      begin
        held.hold_start = int'(cycle);
      end
    end
    cap = (cur == null) ? seq_next : ((cur.squash_group >= 0) ? cur.seq : cur.seq + 1);
    if (horizon_seq < cap && chance(cur == null ? 100 : cur.horizon_pct) &&
        !horizon_stops(horizon_seq)) begin
      horizon_seq++;
    end
    // nothing older holds the rate measurements back
    if (cur != null && cur.rate) horizon_seq = cap;
    horizon = '0;
    horizon.valid = !(cur != null && cur.horizon_pct == 100 && cur.squash_group < 0 &&
                      horizon_seq == cap);
    horizon.tag = nvp_tag_t'(horizon_seq);

    // commit in program order
    commit = '0;
    committing = null;
    while (commit_seq < seq_next && by_seq.exists(commit_seq) && by_seq[commit_seq].dead) begin
      commit_seq++;
    end
    if (commit_seq < seq_next && by_seq.exists(commit_seq) && chance(70) &&
        (commit_seq < horizon_seq || !horizon.valid)) begin
      instr_c c;
      c = by_seq[commit_seq];
      if (c.delivered > 0 && (!c.is_vmvs || (c.clears == c.groups && c.clears_done_cycle < cycle)))
      begin
        commit.valid = 1'b1;
        commit.tag = nvp_tag_t'(c.seq);
        c.committed = 1'b1;
        committing = c;
        commit_seq++;
      end
    end

    // squash at a trap point
    squash = '0;
    squash_now = 1'b0;
    if (squash_at < 0 && cur != null && cur.squash_group >= 0 && !offering &&
        group_index == cur.squash_group && cur.clears >= cur.squash_group && chance(50)) begin
      squash_now = 1'b1;
      squash.valid = 1'b1;
      squash.tag = nvp_tag_t'(cur.seq);
      squash.group = 3'(cur.squash_group);
      squash.keep = 8'(random32());
      squash_at = int'(cycle);
      cur.dead = 1'b1;
      hit_squash++;
    end

    // operands
    if (squash_at >= 0 && !squash_now) begin
      // Stale groups of the squashed instruction, as the collector would still
      // hand them over, each held until it is taken
      if (!offering) begin
        opnd_valid = 1'b0;
        if (int'(cycle) - squash_at <= 3 && group_index < cur.groups && chance(70)) begin
          offer_group(cur, group_index);
          offering = 1'b1;
        end
      end
      if (int'(cycle) - squash_at > int'(DrainCycles) + 1 && !offering) begin
        squash_at = -1;
        cur = null;
      end
    end else if (!offering && cur != null && group_index < cur.groups &&
                 (squash_now || group_index != cur.squash_group)) begin
      if (squash_now ? chance(50) : chance(cur.offer_pct)) begin
        offer_group(cur, group_index);
        offering = 1'b1;
      end else begin
        opnd_valid = 1'b0;
        hit_gap++;
      end
    end else if (!offering) begin
      opnd_valid = 1'b0;
    end

    #1;
    wr_gnt = wrreq.valid && chance(cur == null ? 100 : cur.gnt_pct);
    #1;
    fire_opnd = opnd_valid && opnd_ready;
    fire_wr = wrreq.valid && wr_gnt;

    // A reduction asks for its first write soon after its last group, unless a
    // grant or horizon stall held the write stage in between.
    if (wrreq.valid) begin
      instr_c x;
      x = find(wrreq.tag);
      if (x != null && !x.requested) begin
        x.requested = 1'b1;
        if (nvp_perm_reduction_func(x.func) && x.stall_mark == hit_gnt_wait + hit_horizon_wait &&
            int'(cycle) - x.last_accept > int'(ReduceLatency)) begin
          fail($sformatf("seq %0d: reduction asked to write %0d cycles after its last group",
                         x.seq, int'(cycle) - x.last_accept));
        end
      end
    end
    if (wrreq.valid && !wr_gnt) hit_gnt_wait++;
    if (dut.write_valid_q && !wrreq.valid) hit_horizon_wait++;

    // registered outputs of the last edge
    if (done.valid) check_done();
    if (clear.valid) check_clear();
    if (sat_set) begin
      if (sat_due.size() == 0) fail("saturation flag without a saturated write");
      else void'(sat_due.pop_front());
    end
    if (sat_due.size() != 0 && int'(cycle) - sat_due[0] > int'(SatLatency)) begin
      fail("saturated write without the saturation flag");
      void'(sat_due.pop_front());
    end

    // result of a VMVS at its commit
    if (committing != null && committing.is_vmvs) begin
      hit_results++;
      if (!result_push) fail($sformatf("seq %0d: VMVS committed without a result", committing.seq));
      else if (result_data !== committing.value) begin
        fail($sformatf("seq %0d: VMVS result %08h, expected %08h", committing.seq, result_data,
                       committing.value));
      end
    end else if (result_push) begin
      fail("result without a VMVS commit");
    end

    if (fire_wr) check_write();

    if (fire_opnd) begin
      if (squash_at >= 0 || squash_now) begin
        hit_stale++;
        offering = 1'b0;
        group_index++;
      end else begin
        if (cur.delivered == 0) cur.first_accept = int'(cycle);
        cur.delivered++;
        cur.last_accept = int'(cycle);
        cur.stall_mark = hit_gnt_wait + hit_horizon_wait;
        offering = 1'b0;
        group_index++;
        if (group_index == cur.groups && cur.squash_group < 0) cur = null;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    opnd_valid = 1'b0;
    opnd_grp = '0;
    opnd_data = '0;
    wr_gnt = 1'b0;
    horizon = '0;
    squash = '0;
    commit = '0;
    cycle = 0;
    errors = 0;
    seq_next = 0;
    commit_seq = 0;
    horizon_seq = 0;
    squash_at = -1;
    boundary_gap_max = 0;
    in_reset = 1'b0;
    after_reset = 1'b0;
    offering = 1'b0;
    cur = null;
    void'($value$plusargs("seed=%h", rng_state));
    model_self_test();
    wrapped = 0;
    build_schedule();
    foreach (schedule[i]) schedule[i].is_vmvs = schedule[i].func == NVP_PERM_VMVS;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (busy || wrreq.valid || done.valid || clear.valid || sat_set || result_push) begin
      fail("outputs active after reset");
    end

    while (!all_idle()) begin
      @(negedge clk);
      cycle++;
      if (cycle > Watchdog) begin
        foreach (live[i]) begin
          if (!finished(live[i])) begin
            $display("seq %0d func %0d vl %0d delivered %0d/%0d writes left %0d clears %0d done %0d",
                     live[i].seq, live[i].func, live[i].vl, live[i].delivered, live[i].groups,
                     live[i].writes_left, live[i].clears, live[i].done);
          end
        end
        $display("commit_seq %0d seq_next %0d schedule %0d cur %0d", commit_seq, seq_next,
                 schedule.size(), cur == null ? -1 : int'(cur.seq));
        $fatal(1, "watchdog: stuck at cycle %0d", cycle);
      end
      step();
    end
    repeat (4) begin
      @(negedge clk);
      cycle++;
      step();
    end
    if (busy) fail("busy high when idle");

    for (int f = 0; f < 12; f++) if (hit_func[f] < 100) fail($sformatf("function %0d hit %0d times", f, hit_func[f]));
    for (int d = 0; d < 6; d++) if (hit_distance[d] < 7) fail("butterfly distance missed");
    if (hit_rate != 16) fail($sformatf("%0d of 16 rate measurements", hit_rate));
    if (hit_squash < 20) fail("too few squashes");
    if (hit_stale < 10) fail("too few stale groups dropped");
    if (hit_reset != 1) fail("reset in mid-stream missed");
    if (hit_gnt_wait < 100) fail("write grant never stalled");
    if (hit_horizon_wait < 100) fail("horizon never held a write");
    if (hit_out_of_order < 100) fail("too few writes ahead of later input groups");
    if (hit_sat < 50) fail("too few saturated writes");
    if (wrapped < 20) fail("too few reductions that wrap");
    if (hit_results < 100) fail("too few VMVS results");
    if (hit_gap < 100) fail("too few input gaps");
    if (boundary_gap_max > 1) fail($sformatf("%0d idle write cycles between two rate instructions",
                                             boundary_gap_max));

    $display("cycles %0d, rate checks %0d, squashes %0d, stale groups %0d, results %0d",
             cycle, hit_rate, hit_squash, hit_stale, hit_results);
    $display("grant waits %0d, horizon waits %0d, early writes %0d, saturated writes %0d",
             hit_gnt_wait, hit_horizon_wait, hit_out_of_order, hit_sat);
    $display("at most %0d idle write cycles between two rate instructions, %0d wrapped sums",
             boundary_gap_max, wrapped);
    $display("input gaps %0d, fewest instructions of one function %0d", hit_gap, hit_func.min()[0]);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
