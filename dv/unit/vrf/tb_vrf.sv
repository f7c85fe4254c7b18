// Unit testbench of nvp_vrf
module tb_vrf;
  import nvp_pkg::*;

  localparam int unsigned Lanes = NVP_LANES;
  localparam int unsigned Regs = NVP_VREGS;
  localparam int unsigned Groups = NVP_GROUPS;
  localparam int unsigned Banks = NVP_BANKS;
  localparam int unsigned Words = Regs * Groups / Banks;
  localparam int unsigned Opnds = 4;
  localparam int unsigned Elem = 3;
  localparam int unsigned MaxCycles = 200_000;
  localparam int unsigned MaxWait = 2_000;

  typedef enum int {
    ModeIdle,
    ModePreload,
    ModeRandom,
    ModeRateThree,
    ModeRatePair,
    ModeRateSameBank,
    ModeWriteBeside
  } mode_e;

  typedef struct {
    nvp_group_t grp;
    bit killed;
    logic [Opnds-1:0] en;
    logic [2:0][Lanes-1:0][31:0] data;
    logic [31:0] elem;
  } expect_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  nvp_rdreq_t [NVP_FUS-1:0] rdreq_i;
  logic [NVP_FUS-1:0] rd_issued_o;
  logic [NVP_FUS-1:0] opnd_valid_o;
  nvp_group_t [NVP_FUS-1:0] opnd_grp_o;
  logic [NVP_FUS-1:0][2:0][Lanes-1:0][31:0] opnd_data_o;
  logic [NVP_FUS-1:0][31:0] opnd_elem_o;
  logic [NVP_FUS-1:0] opnd_ready_i;
  nvp_wrreq_t [NVP_WPORTS-1:0] wrreq_i;
  logic [NVP_WPORTS-1:0][Lanes-1:0][31:0] wr_data_i;
  logic [NVP_WPORTS-1:0] wr_gnt_o;
  nvp_wrdone_t [NVP_BANKS-1:0] wrdone_o;
  nvp_squash_t squash_i;

  always #5 clk_i = ~clk_i;

  nvp_vrf #(
      .Lanes (Lanes),
      .Regs  (Regs),
      .Groups(Groups)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rdreq_i     (rdreq_i),
      .rd_issued_o (rd_issued_o),
      .rd_started_o(),
      .squash_i    (squash_i),
      .opnd_valid_o(opnd_valid_o),
      .opnd_grp_o  (opnd_grp_o),
      .opnd_data_o (opnd_data_o),
      .opnd_elem_o (opnd_elem_o),
      .opnd_ready_i(opnd_ready_i),
      .opnd_held_o (),
      .wrreq_i     (wrreq_i),
      .wr_data_i   (wr_data_i),
      .wr_gnt_o    (wr_gnt_o),
      .wrdone_o    (wrdone_o)
  );

  // Read grants, bank ports and backdoor. The read grants are taken from the
  // arbiter, because the bank ports show them only one cycle later.
  logic [Banks-1:0] grant_rd_en;
  logic [Banks-1:0][5:0] grant_rd_word;
  logic [Lanes-1:0][Banks-1:0] ram_rd_en;
  logic [Lanes-1:0][Banks-1:0][5:0] ram_rd_addr;
  logic [Lanes-1:0][Banks-1:0] ram_wr_en;
  logic [Lanes-1:0][Banks-1:0][5:0] ram_wr_addr;
  logic [Lanes-1:0][Banks-1:0][31:0] ram_wr_data;
  logic [31:0] backdoor[Lanes][Banks][Words];

  assign grant_rd_en   = dut.u_read.rd_en_o;
  assign grant_rd_word = dut.u_read.rd_word_o;

  for (genvar l = 0; l < Lanes; l++) begin : g_peek_lane
    for (genvar b = 0; b < Banks; b++) begin : g_peek_bank
      assign ram_rd_en[l][b]   = dut.g_lane[l].g_bank[b].u_ram.rd_en_i;
      assign ram_rd_addr[l][b] = dut.g_lane[l].g_bank[b].u_ram.rd_addr_i;
      assign ram_wr_en[l][b]   = dut.g_lane[l].g_bank[b].u_ram.wr_en_i;
      assign ram_wr_addr[l][b] = dut.g_lane[l].g_bank[b].u_ram.wr_addr_i;
      assign ram_wr_data[l][b] = dut.g_lane[l].g_bank[b].u_ram.wr_data_i;
      for (genvar w = 0; w < Words; w++) begin : g_peek_word
        assign backdoor[l][b][w] = dut.g_lane[l].g_bank[b].u_ram.mem_q[w];
      end
    end
  end

  // Random numbers on a fixed seed
  int unsigned seed = 32'h2f6e_91c3;
  int unsigned squash_seeds[2] = '{32'h6b1d_0e57, 32'h90c4_a3f1};

  function automatic int unsigned rnd();
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return seed;
  endfunction

  function automatic int unsigned below(int unsigned n);
    return rnd() % n;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // Register file model
  logic [31:0] model[Regs][Groups][Lanes];
  bit reserved[Regs][Groups];
  int pin_count[Regs][Groups];
  int pin_owner[Regs][Groups];

  function automatic int bank_of(int vreg, int group);
    return (vreg + group) % Banks;
  endfunction

  function automatic int word_of(int vreg, int group);
    return 2 * vreg + group / 4;
  endfunction

  // Squash points and withdrawn requests
  int unsigned squash_percent;
  int unsigned withdraw_percent;
  bit squash_now;
  nvp_squash_t squash_point;

  // Requesters
  mode_e mode;
  int unsigned ready_percent;
  int unsigned read_percent;
  int unsigned write_percent;
  nvp_tag_t base;
  int cycle;
  int preload_next;
  int preload_done;

  nvp_rdreq_t rd_req[NVP_FUS];
  logic [Opnds-1:0] pend[NVP_FUS];
  bit partial[NVP_FUS];
  bit has_ops[NVP_FUS];
  int rd_wait[NVP_FUS];
  expect_t exp_q[NVP_FUS][$];

  nvp_wrreq_t wr_req[NVP_WPORTS];
  logic [Lanes-1:0][31:0] wr_data[NVP_WPORTS];
  int wr_wait[NVP_WPORTS];

  // Grants of the last cycle, which reach the banks in this one
  nvp_wrreq_t bank_write[Banks];
  logic [Lanes-1:0][31:0] bank_write_data[Banks];
  int bank_read_word[Banks];

  bit held_valid[NVP_FUS];
  nvp_group_t held_grp[NVP_FUS];
  logic [2:0][Lanes-1:0][31:0] held_data[NVP_FUS];
  logic [31:0] held_elem[NVP_FUS];

  // Counts for the rate and coverage checks
  int issued_count[NVP_FUS];
  int taken_count[NVP_FUS];
  int issued_before[NVP_FUS];
  int taken_before[NVP_FUS];
  int cover_contended;
  int cover_partial;
  int cover_no_ops;
  int cover_elem;
  int cover_same_bank;
  int cover_write_contended;
  int cover_write_masked;
  int cover_write_fma_first;
  int cover_full_stall;
  int cover_squash;
  int cover_dropped;
  int cover_trimmed;
  int cover_withdrawn;
  int checks;

  // Binary32 writes beside an older rotator stream
  int beside_fma_group;
  int beside_rot_group;
  nvp_tag_t beside_rot_tag;
  int fma_requests;
  int fma_grants;

  function automatic void fail(string what);
    $display("%0t cycle %0d: %s", $time, cycle, what);
    $fatal(1, "TEST FAILED");
  endfunction

  function automatic int opnd_reg(nvp_rdreq_t r, int k);
    return (k == Elem) ? int'(r.elem_reg) : int'(r.src_reg[k]);
  endfunction

  function automatic int opnd_group(nvp_rdreq_t r, int k);
    return (k == Elem) ? int'(r.elem_group) : int'(r.grp.group);
  endfunction

  // Only MAC, FMA and the rotator read VS3, only MAC and FMA an element
  function automatic bit has_third(int f);
    return f == NVP_FU_MAC || f == NVP_FU_FMA || f == NVP_FU_ROT;
  endfunction

  function automatic bit has_elem(int f);
    return f == NVP_FU_MAC || f == NVP_FU_FMA;
  endfunction

  function automatic logic [Opnds-1:0] opnd_reads(nvp_rdreq_t r);
    return {r.elem_en && r.grp.first, r.src_en};
  endfunction

  // Lanes of a group left after a squash. Older instructions keep all of
  // theirs, the trapping one keeps its groups below the trap group and the
  // kept lanes of that group, younger ones keep nothing.
  function automatic logic [NVP_LANES-1:0] survives(nvp_squash_t point, nvp_group_t g);
    int ahead;
    ahead = int'(nvp_tag_t'(point.tag - g.tag));
    if (ahead == 0) begin
      if (g.group < point.group) return g.mask;
      if (g.group == point.group) return g.mask & point.keep;
      return '0;
    end
    return (ahead < NVP_WINDOW * 2) ? g.mask : '0;
  endfunction

  function automatic bit any_partial();
    for (int f = 0; f < NVP_FUS; f++) begin
      if (rd_req[f].valid && partial[f]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void withdraw(int f);
    unpin(rd_req[f]);
    rd_req[f] = '0;
    pend[f] = '0;
    partial[f] = 1'b0;
  endfunction

  // Squash drawn at random: no read request holds grants, and every request
  // is withdrawn in the squash cycle, as nvp_issue does
  function automatic void start_squash();
    int lane;
    squash_now = 1'b1;
    lane = below(Lanes);
    squash_point = '0;
    squash_point.valid = 1'b1;
    squash_point.tag = base + nvp_tag_t'(below(NVP_WINDOW));
    squash_point.group = NVP_GROUP_W'(below(Groups));
    squash_point.keep = NVP_LANES'((1 << lane) - 1);
    for (int f = 0; f < NVP_FUS; f++) begin
      if (rd_req[f].valid) withdraw(f);
    end
  endfunction

  // Groups already issued leave their unit's queue from the squash on
  function automatic void apply_squash();
    for (int f = 0; f < NVP_FUS; f++) begin
      foreach (exp_q[f][i]) begin
        logic [NVP_LANES-1:0] kept;
        if (exp_q[f][i].killed) continue;
        kept = survives(squash_point, exp_q[f][i].grp);
        if (kept == '0) begin
          exp_q[f][i].killed = 1'b1;
          cover_dropped++;
        end else if (kept != exp_q[f][i].grp.mask) begin
          exp_q[f][i].grp.mask = kept;
          cover_trimmed++;
        end
      end
      held_valid[f] = 1'b0;
    end
    cover_squash++;
    squash_now = 1'b0;
  endfunction

  function automatic bit tag_held(nvp_tag_t tag);
    for (int f = 0; f < NVP_FUS; f++) begin
      if (rd_req[f].valid && rd_req[f].grp.tag == tag) return 1'b1;
    end
    for (int p = 0; p < NVP_WPORTS; p++) begin
      if (wr_req[p].valid && wr_req[p].tag == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Tags are drawn from the 16 live tags above base, distinct per side
  function automatic bit pick_tag(bit read_side, output nvp_tag_t tag);
    for (int attempt = 0; attempt < 32; attempt++) begin
      bit clash;
      tag   = base + nvp_tag_t'(below(NVP_WINDOW));
      clash = 1'b0;
      if (read_side) begin
        for (int f = 0; f < NVP_FUS; f++) begin
          if (rd_req[f].valid && rd_req[f].grp.tag == tag) clash = 1'b1;
        end
      end else begin
        for (int p = 0; p < NVP_WPORTS; p++) begin
          if (wr_req[p].valid && wr_req[p].tag == tag) clash = 1'b1;
        end
      end
      if (!clash) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic nvp_group_t random_group();
    logic [319:0] bits;
    for (int i = 0; i < 10; i++) begin
      bits[32*i+:32] = rnd();
    end
    return nvp_group_t'(bits[$bits(nvp_group_t)-1:0]);
  endfunction

  // A read may use a word that no writer holds and no other unit has pinned,
  // so that every bank read names exactly one unit.
  function automatic bit readable(int f, int vreg, int group);
    return !reserved[vreg][group] && (pin_count[vreg][group] == 0 || pin_owner[vreg][group] == f);
  endfunction

  function automatic void pin(int f, nvp_rdreq_t r);
    logic [Opnds-1:0] reads;
    reads = opnd_reads(r);
    for (int k = 0; k < Opnds; k++) begin
      if (reads[k]) begin
        pin_count[opnd_reg(r, k)][opnd_group(r, k)]++;
        pin_owner[opnd_reg(r, k)][opnd_group(r, k)] = f;
      end
    end
  endfunction

  function automatic void unpin(nvp_rdreq_t r);
    logic [Opnds-1:0] reads;
    reads = opnd_reads(r);
    for (int k = 0; k < Opnds; k++) begin
      if (reads[k]) pin_count[opnd_reg(r, k)][opnd_group(r, k)]--;
    end
  endfunction

  // Register for operand k of a random request
  function automatic bit pick_source(int f, nvp_rdreq_t r, int k, output int vreg);
    for (int attempt = 0; attempt < 8; attempt++) begin
      if (k > 0 && r.src_en[0] && chance(30)) begin
        vreg = chance(50) ? int'(r.src_reg[0]) : (int'(r.src_reg[0]) + 4) % Regs;
      end else begin
        vreg = below(Regs);
      end
      if (readable(f, vreg, r.grp.group)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void new_random_read(int f);
    nvp_rdreq_t r;
    nvp_tag_t tag;
    int vreg;
    if (!pick_tag(1'b1, tag)) return;
    r = '0;
    r.grp = random_group();
    r.grp.disp = nvp_unit_view(f, r.grp.disp);
    r.grp.tag = tag;
    r.grp.first = chance(30);
    for (int k = 0; k < 3; k++) begin
      if ((k < 2 || has_third(f)) && chance(55) && pick_source(f, r, k, vreg)) begin
        r.src_en[k]  = 1'b1;
        r.src_reg[k] = NVP_VREG_W'(vreg);
      end else begin
        r.src_reg[k] = NVP_VREG_W'(below(Regs));
      end
    end
    r.elem_reg   = NVP_VREG_W'(below(Regs));
    r.elem_group = NVP_GROUP_W'(below(Groups));
    r.elem_lane  = NVP_LANE_W'(below(Lanes));
    // An instruction with an element operand has no VS2 operand
    if (has_elem(f) && chance(40)) begin
      r.elem_en = 1'b1;
      r.src_en[1] = 1'b0;
      if (r.grp.first && !readable(f, int'(r.elem_reg), int'(r.elem_group))) r.elem_en = 1'b0;
    end
    r.valid = 1'b1;
    start_read(f, r);
  endfunction

  // Conflict-free patterns for the rate phases
  function automatic void new_rate_read(int f);
    nvp_rdreq_t r;
    nvp_tag_t tag;
    int vreg;
    int group;
    int bank;
    if (!pick_tag(1'b1, tag)) return;
    for (int attempt = 0; attempt < 64; attempt++) begin
      bit ok;
      group = below(Groups);
      bank = (mode == ModeRatePair && f == NVP_FU_FMA) ? 2 : 0;
      vreg = 4 * below(Regs / 4) + ((bank - group) & 3);
      r = '0;
      r.grp = random_group();
      r.grp.disp = nvp_unit_view(f, r.grp.disp);
      r.grp.tag = tag;
      r.grp.group = NVP_GROUP_W'(group);
      r.grp.first = 1'b0;
      r.elem_en = 1'b0;
      case (mode)
        ModeRateThree: begin
          r.src_en  = 3'b111;
          r.src_reg = {NVP_VREG_W'(vreg + 2), NVP_VREG_W'(vreg + 1), NVP_VREG_W'(vreg)};
        end
        ModeRatePair: begin
          r.src_en  = 3'b011;
          r.src_reg = {NVP_VREG_W'(vreg), NVP_VREG_W'(vreg + 1), NVP_VREG_W'(vreg)};
        end
        default: begin
          r.src_en  = 3'b011;
          r.src_reg = {NVP_VREG_W'(vreg), NVP_VREG_W'(vreg + 4), NVP_VREG_W'(vreg)};
        end
      endcase
      ok = 1'b1;
      for (int k = 0; k < 3; k++) begin
        if (r.src_en[k] && !readable(f, int'(r.src_reg[k]), group)) ok = 1'b0;
      end
      if (ok) begin
        r.valid = 1'b1;
        start_read(f, r);
        return;
      end
    end
  endfunction

  function automatic void start_read(int f, nvp_rdreq_t r);
    rd_req[f] = r;
    pend[f] = opnd_reads(r);
    has_ops[f] = |pend[f];
    partial[f] = 1'b0;
    rd_wait[f] = 0;
    pin(f, r);
  endfunction

  function automatic void new_write(int p);
    nvp_tag_t tag;
    int vreg;
    int group;
    bit found;
    if (!pick_tag(1'b0, tag)) return;
    found = 1'b0;
    if (mode == ModePreload) begin
      if (preload_next >= Regs * Groups) return;
      vreg  = preload_next / Groups;
      group = preload_next % Groups;
      preload_next++;
      found = 1'b1;
    end else begin
      for (int attempt = 0; attempt < 16 && !found; attempt++) begin
        vreg  = below(Regs);
        group = below(Groups);
        found = !reserved[vreg][group] && pin_count[vreg][group] == 0;
      end
    end
    if (!found) return;
    place_write(p, tag, vreg, group, (mode == ModePreload || chance(50)) ? '1 : NVP_LANES'(rnd()));
  endfunction

  // One write request with random data, its tag, word and lanes given
  function automatic void place_write(int p, nvp_tag_t tag, int vreg, int group,
                                      logic [NVP_LANES-1:0] mask = '1);
    nvp_wrreq_t w;
    w = '0;
    w.valid = 1'b1;
    w.tag = tag;
    w.vreg = NVP_VREG_W'(vreg);
    w.group = NVP_GROUP_W'(group);
    w.mask = mask;
    wr_req[p] = w;
    for (int l = 0; l < Lanes; l++) begin
      wr_data[p][l] = rnd();
    end
    wr_wait[p] = 0;
    reserved[vreg][group] = 1'b1;
  endfunction

  // The binary32 port writes v20 a group per cycle. Every other cycle the
  // rotator ports write one group of v24 and v25 with an older tag, starting
  // one bank ahead, so under age order the binary32 stream would lose every
  // second cycle to them and fall to half rate.
  function automatic void beside_writes();
    if (!wr_req[NVP_WP_FMA].valid) begin
      place_write(NVP_WP_FMA, beside_rot_tag + 1'b1, 20, beside_fma_group % Groups);
      beside_fma_group++;
    end
    if (cycle % 2 == 0 && !wr_req[NVP_WP_ROT0].valid && !wr_req[NVP_WP_ROT1].valid) begin
      place_write(NVP_WP_ROT0, beside_rot_tag, 24, beside_rot_group % Groups);
      place_write(NVP_WP_ROT1, beside_rot_tag, 25, beside_rot_group % Groups);
      beside_rot_group++;
    end
  endfunction

  // Drop every request, as the units do in reset
  function automatic void drop_all();
    for (int f = 0; f < NVP_FUS; f++) begin
      if (rd_req[f].valid) unpin(rd_req[f]);
      rd_req[f] = '0;
      pend[f]   = '0;
      exp_q[f].delete();
      held_valid[f] = 1'b0;
    end
    for (int p = 0; p < NVP_WPORTS; p++) begin
      if (wr_req[p].valid) reserved[wr_req[p].vreg][wr_req[p].group] = 1'b0;
      wr_req[p] = '0;
    end
    // A reset drops the writes granted in the last cycle, and with them any
    // reads still on their way to the banks
    for (int b = 0; b < Banks; b++) begin
      bank_write[b] = '0;
      bank_read_word[b] = -1;
    end
    rdreq_i = '0;
    wrreq_i = '0;
  endfunction

  // Inputs for the next cycle
  function automatic void drive();
    bit rate;
    rate = mode inside {ModeRateThree, ModeRatePair, ModeRateSameBank};
    squash_i = '0;
    if (mode == ModeRandom && chance(squash_percent) && !any_partial()) start_squash();
    if (squash_now) squash_i = squash_point;
    if (mode == ModeWriteBeside) beside_writes();
    for (int p = 0; p < NVP_WPORTS; p++) begin
      if (!wr_req[p].valid && mode != ModeIdle && mode != ModeWriteBeside &&
          chance(write_percent)) begin
        new_write(p);
      end
      wrreq_i[p]   = wr_req[p];
      wr_data_i[p] = wr_data[p];
    end
    for (int f = 0; f < NVP_FUS; f++) begin
      if (rd_req[f].valid && partial[f] && mode == ModeRandom && chance(withdraw_percent)) begin
        withdraw(f);
        cover_withdrawn++;
      end else if (!rd_req[f].valid && !squash_now) begin
        if (rate) begin
          if (f == NVP_FU_MAC || (mode == ModeRatePair && f == NVP_FU_FMA)) new_rate_read(f);
        end else if (mode == ModeRandom && chance(read_percent)) begin
          new_random_read(f);
        end
      end
      rdreq_i[f] = rd_req[f];
      opnd_ready_i[f] = rate || chance(ready_percent);
    end
    if (mode != ModeWriteBeside && chance(25) && !tag_held(base)) base++;
  endfunction

  // Write side: the binary32 port, or else the oldest request, is granted per
  // bank in its cycle. The write reaches the bank in the next cycle, with its
  // lanes, word and data, and wrdone_o reports it there. The model takes it in
  // that cycle too.
  function automatic void check_writes();
    logic [NVP_WPORTS-1:0] expected;
    for (int b = 0; b < Banks; b++) begin
      nvp_wrreq_t w;
      w = bank_write[b];
      if (wrdone_o[b].valid !== w.valid ||
          (w.valid && (wrdone_o[b].vreg !== w.vreg || wrdone_o[b].group !== w.group))) begin
        fail($sformatf("wrdone of bank %0d: %0b v%0d group %0d, expected %0b v%0d group %0d", b,
                       wrdone_o[b].valid, wrdone_o[b].vreg, wrdone_o[b].group, w.valid, w.vreg,
                       w.group));
      end
      for (int l = 0; l < Lanes; l++) begin
        if (ram_wr_en[l][b] !== (w.valid && w.mask[l])) begin
          fail($sformatf("lane %0d bank %0d write enable %b one cycle after the grant", l, b,
                         ram_wr_en[l][b]));
        end
        if (w.valid && w.mask[l]) begin
          if (ram_wr_addr[l][b] !== 6'(word_of(w.vreg, w.group)) ||
              ram_wr_data[l][b] !== bank_write_data[b][l]) begin
            fail($sformatf("lane %0d bank %0d writes %h to word %0d, expected %h to word %0d", l,
                           b, ram_wr_data[l][b], ram_wr_addr[l][b], bank_write_data[b][l],
                           word_of(w.vreg, w.group)));
          end
          model[w.vreg][w.group][l] = bank_write_data[b][l];
        end
      end
      bank_write[b] = '0;
    end

    expected = '0;
    for (int b = 0; b < Banks; b++) begin
      int winner;
      int oldest;
      int requests;
      winner   = -1;
      oldest   = -1;
      requests = 0;
      for (int p = 0; p < NVP_WPORTS; p++) begin
        if (wr_req[p].valid && bank_of(wr_req[p].vreg, wr_req[p].group) == b) begin
          requests++;
          if (oldest < 0 || nvp_older(wr_req[p].tag, wr_req[oldest].tag)) oldest = p;
          if (p == NVP_WP_FMA) winner = p;
        end
      end
      if (winner < 0) winner = oldest;
      if (requests > 1) cover_write_contended++;
      if (winner == NVP_WP_FMA && oldest != NVP_WP_FMA) cover_write_fma_first++;
      if (winner >= 0) begin
        expected[winner] = 1'b1;
        bank_write[b] = wr_req[winner];
        bank_write_data[b] = wr_data[winner];
      end
    end
    if (wr_gnt_o !== expected) begin
      fail($sformatf("write grants %b, expected %b", wr_gnt_o, expected));
    end
    checks++;
    if (mode == ModeWriteBeside) begin
      fma_requests += int'(wr_req[NVP_WP_FMA].valid);
      fma_grants += int'(wr_gnt_o[NVP_WP_FMA]);
    end

    for (int p = 0; p < NVP_WPORTS; p++) begin
      if (wr_gnt_o[p]) begin
        if (wr_req[p].mask != '1) cover_write_masked++;
        reserved[wr_req[p].vreg][wr_req[p].group] = 1'b0;
        if (mode == ModePreload) preload_done++;
        wr_req[p] = '0;
      end else if (wr_req[p].valid && ++wr_wait[p] > MaxWait) begin
        fail($sformatf("write port %0d starved", p));
      end
    end
  endfunction

  // Read side: every bank read belongs to the first waiting operand of some
  // request in that bank, and none of the requests that surely have room is
  // older. A request surely has room when it already has grants or its unit
  // holds no group. Each granted read reaches its bank in the next cycle, in
  // every lane.
  function automatic void check_reads();
    bit room[NVP_FUS];
    bit granted[NVP_FUS];
    for (int f = 0; f < NVP_FUS; f++) begin
      room[f] = partial[f] || exp_q[f].size() == 0;
      granted[f] = 1'b0;
    end

    for (int l = 0; l < Lanes; l++) begin
      for (int b = 0; b < Banks; b++) begin
        if (ram_rd_en[l][b] !== (bank_read_word[b] >= 0) ||
            (ram_rd_en[l][b] && ram_rd_addr[l][b] !== 6'(bank_read_word[b]))) begin
          fail($sformatf("lane %0d bank %0d reads %b word %0d, expected the grant of the last cycle",
                         l, b, ram_rd_en[l][b], ram_rd_addr[l][b]));
        end
        if (ram_rd_en[l][b] && ram_wr_en[l][b] && ram_rd_addr[l][b] == ram_wr_addr[l][b]) begin
          fail($sformatf("testbench let lane %0d bank %0d read and write one word", l, b));
        end
      end
    end

    for (int b = 0; b < Banks; b++) begin
      int first_op[NVP_FUS];
      int owner;
      int sure;
      sure = 0;
      for (int f = 0; f < NVP_FUS; f++) begin
        first_op[f] = -1;
        if (rd_req[f].valid) begin
          for (int k = Opnds - 1; k >= 0; k--) begin
            if (pend[f][k] && bank_of(opnd_reg(rd_req[f], k), opnd_group(rd_req[f], k)) == b) begin
              first_op[f] = k;
            end
          end
        end
        if (first_op[f] >= 0 && room[f]) sure++;
      end
      if (sure > 1) cover_contended++;

      bank_read_word[b] = -1;
      if (grant_rd_en[b] !== 1'b1) begin
        if (grant_rd_en[b] !== 1'b0) fail($sformatf("bank %0d read grant unknown", b));
        if (sure > 0) fail($sformatf("bank %0d idle while a request waits for it", b));
        continue;
      end

      owner = -1;
      for (int f = 0; f < NVP_FUS; f++) begin
        if (first_op[f] >= 0 && word_of(
                opnd_reg(rd_req[f], first_op[f]), opnd_group(rd_req[f], first_op[f])
            ) == int'(grant_rd_word[b])) begin
          owner = f;
        end
      end
      if (owner < 0) begin
        fail($sformatf("bank %0d reads word %0d that no request waits for", b, grant_rd_word[b]));
      end
      bank_read_word[b] = word_of(
          opnd_reg(rd_req[owner], first_op[owner]), opnd_group(rd_req[owner], first_op[owner])
      );
      for (int h = 0; h < NVP_FUS; h++) begin
        if (h != owner && first_op[h] >= 0 && room[h] && nvp_older(
                rd_req[h].grp.tag, rd_req[owner].grp.tag
            )) begin
          fail($sformatf("bank %0d granted to unit %0d ahead of older unit %0d", b, owner, h));
        end
      end
      pend[owner][first_op[owner]] = 1'b0;
      granted[owner] = 1'b1;
    end

    for (int f = 0; f < NVP_FUS; f++) begin
      if (!rd_req[f].valid) begin
        if (rd_issued_o[f]) fail($sformatf("unit %0d issued without a request", f));
        continue;
      end
      if (has_ops[f]) begin
        if (rd_issued_o[f] && pend[f] != '0) begin
          fail($sformatf("unit %0d issued with operands %b still waiting", f, pend[f]));
        end
        if (!rd_issued_o[f] && pend[f] == '0) begin
          fail($sformatf("unit %0d did not issue with its last grant", f));
        end
      end else if (room[f] && !rd_issued_o[f]) begin
        fail($sformatf("unit %0d holds a request without reads", f));
      end
      if (granted[f] && !rd_issued_o[f]) partial[f] = 1'b1;
      if (rd_issued_o[f]) begin
        expect_t e;
        logic [Opnds-1:0] reads;
        reads  = opnd_reads(rd_req[f]);
        e.grp  = rd_req[f].grp;
        e.killed = 1'b0;
        e.en   = reads;
        e.data = 'x;
        e.elem = 'x;
        for (int k = 0; k < 3; k++) begin
          for (int l = 0; l < Lanes; l++) begin
            e.data[k][l] = model[rd_req[f].src_reg[k]][rd_req[f].grp.group][l];
          end
        end
        e.elem = model[rd_req[f].elem_reg][rd_req[f].elem_group][rd_req[f].elem_lane];
        exp_q[f].push_back(e);
        if (!has_ops[f]) cover_no_ops++;
        if (partial[f]) cover_partial++;
        if (reads[Elem]) cover_elem++;
        for (int k = 1; k < Opnds; k++) begin
          for (int j = 0; j < k; j++) begin
            if (reads[k] && reads[j] && bank_of(
                    opnd_reg(rd_req[f], k), opnd_group(rd_req[f], k)
                ) == bank_of(
                    opnd_reg(rd_req[f], j), opnd_group(rd_req[f], j)
                )) begin
              cover_same_bank++;
            end
          end
        end
        issued_count[f]++;
        unpin(rd_req[f]);
        rd_req[f] = '0;
      end else if (++rd_wait[f] > MaxWait) begin
        fail($sformatf("read request of unit %0d starved", f));
      end
    end
    checks++;
  endfunction

  // Unit side: groups come out in issue order with the model's data
  function automatic void check_outputs();
    for (int f = 0; f < NVP_FUS; f++) begin
      if (held_valid[f]) begin
        if (!opnd_valid_o[f] || opnd_grp_o[f] !== held_grp[f] || opnd_data_o[f] !== held_data[f] ||
            opnd_elem_o[f] !== held_elem[f]) begin
          fail($sformatf("unit %0d output changed before it was taken", f));
        end
      end
      held_valid[f] = opnd_valid_o[f] && !opnd_ready_i[f];
      held_grp[f]   = opnd_grp_o[f];
      held_data[f]  = opnd_data_o[f];
      held_elem[f]  = opnd_elem_o[f];
      if (opnd_valid_o[f] && !opnd_ready_i[f] && rd_req[f].valid) cover_full_stall++;
      if (opnd_valid_o[f] && exp_q[f].size() == 0) fail($sformatf("unit %0d shows a group", f));

      // A squashed group reaching the head leaves unseen in that cycle
      if (exp_q[f].size() != 0 && exp_q[f][0].killed) begin
        if (opnd_valid_o[f]) fail($sformatf("unit %0d shows a squashed group", f));
        void'(exp_q[f].pop_front());
        checks++;
      end else if (opnd_valid_o[f] && opnd_ready_i[f]) begin
        expect_t e;
        if (exp_q[f].size() == 0) fail($sformatf("unit %0d got a group that never issued", f));
        e = exp_q[f].pop_front();
        if (opnd_grp_o[f] !== e.grp) fail($sformatf("unit %0d group fields differ", f));
        for (int k = 0; k < 3; k++) begin
          if (e.en[k] && opnd_data_o[f][k] !== e.data[k]) begin
            fail($sformatf(
                 "unit %0d operand %0d: got %h, expected %h", f, k, opnd_data_o[f][k], e.data[k]));
          end
        end
        if (e.en[Elem] && opnd_elem_o[f] !== e.elem) begin
          fail($sformatf("unit %0d element operand: got %h, expected %h", f, opnd_elem_o[f], e.elem
               ));
        end
        taken_count[f]++;
        checks++;
      end
    end
  endfunction

  task automatic check_backdoor();
    // Let the writes of the last edge settle
    #2;
    for (int r = 0; r < Regs; r++) begin
      for (int g = 0; g < Groups; g++) begin
        for (int l = 0; l < Lanes; l++) begin
          if (backdoor[l][bank_of(r, g)][word_of(r, g)] !== model[r][g][l]) begin
            fail($sformatf(
                 "backdoor v%0d group %0d lane %0d: %h, expected %h",
                 r,
                 g,
                 l,
                 backdoor[l][bank_of(
                     r, g
                 )][word_of(
                     r, g
                 )],
                 model[r][g][l]
                 ));
          end
        end
      end
    end
    checks++;
  endtask

  // One clock: drive after the edge, check in the middle of the cycle
  always begin
    @(posedge clk_i);
    #1;
    drive();
    #4;
    if (rst_ni) begin
      check_writes();
      check_reads();
      check_outputs();
      if (squash_now) apply_squash();
    end else if (|opnd_valid_o || |wr_gnt_o || |rd_issued_o) begin
      fail("activity in reset");
    end
    cycle++;
    if (cycle > MaxCycles) fail("watchdog");
  end

  function automatic bit busy();
    for (int f = 0; f < NVP_FUS; f++) begin
      if (rd_req[f].valid || exp_q[f].size() != 0) return 1'b1;
    end
    for (int p = 0; p < NVP_WPORTS; p++) begin
      if (wr_req[p].valid) return 1'b1;
    end
    for (int b = 0; b < Banks; b++) begin
      if (bank_write[b].valid) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic run(mode_e new_mode, int cycles, int unsigned reads, int unsigned writes,
                     int unsigned ready);
    mode = new_mode;
    read_percent = reads;
    write_percent = writes;
    ready_percent = ready;
    repeat (cycles) @(posedge clk_i);
  endtask

  // Stop new requests and let everything finish
  task automatic drain();
    int start;
    mode = ModeIdle;
    ready_percent = 100;
    start = cycle;
    while (busy()) begin
      @(posedge clk_i);
      if (cycle - start > MaxWait) fail("drain timed out");
    end
  endtask

  // Rate window: the unit issues every cycle (or every other cycle when two
  // operands share a bank) and takes one group per cycle.
  task automatic run_rate(mode_e new_mode, int cycles);
    run(new_mode, 4, 0, 30, 100);
    for (int f = 0; f < NVP_FUS; f++) begin
      issued_before[f] = issued_count[f];
      taken_before[f]  = taken_count[f];
    end
    run(new_mode, cycles, 0, 30, 100);
    check_rate(new_mode, cycles);
    drain();
  endtask

  // Binary32 writes keep one group per cycle beside the older rotator stream
  task automatic run_beside(int cycles);
    beside_fma_group = 0;
    beside_rot_group = 3;
    beside_rot_tag = base;
    run(ModeWriteBeside, 4, 0, 0, 100);
    fma_requests = 0;
    fma_grants = 0;
    run(ModeWriteBeside, cycles, 0, 0, 100);
    $display("binary32 beside the rotator: %0d writes granted of %0d asked in %0d cycles",
             fma_grants, fma_requests, cycles);
    if (fma_grants != fma_requests || fma_grants < cycles - 1) begin
      fail($sformatf("binary32 port: %0d writes granted of %0d asked in %0d cycles", fma_grants,
                     fma_requests, cycles));
    end
    checks++;
    drain();
  endtask

  function automatic void check_rate(mode_e rate_mode, int cycles);
    int issued;
    int taken;
    int expected;
    for (int f = 0; f < NVP_FUS; f++) begin
      if (!(f == NVP_FU_MAC || (rate_mode == ModeRatePair && f == NVP_FU_FMA))) continue;
      issued = issued_count[f] - issued_before[f];
      taken = taken_count[f] - taken_before[f];
      expected = (rate_mode == ModeRateSameBank) ? cycles / 2 : cycles;
      $display("rate %s unit %0d: %0d issued, %0d taken in %0d cycles", rate_mode.name(), f,
               issued, taken, cycles);
      if (issued < expected - 1 || issued > expected + 1 || taken < expected - 1 ||
          taken > expected + 1) begin
        fail($sformatf(
             "unit %0d rate: %0d issued and %0d taken, expected %0d", f, issued, taken, expected));
      end
      checks++;
    end
  endfunction

  initial begin
    mode = ModeIdle;
    squash_i = '0;
    squash_now = 1'b0;
    squash_percent = 0;
    withdraw_percent = 0;
    base = '0;
    cycle = 0;
    preload_next = 0;
    preload_done = 0;
    for (int r = 0; r < Regs; r++) begin
      for (int g = 0; g < Groups; g++) begin
        reserved[r][g]  = 1'b0;
        pin_count[r][g] = 0;
        pin_owner[r][g] = 0;
      end
    end
    for (int f = 0; f < NVP_FUS; f++) begin
      rd_req[f] = '0;
      pend[f] = '0;
      held_valid[f] = 1'b0;
      issued_count[f] = 0;
      taken_count[f] = 0;
    end
    for (int p = 0; p < NVP_WPORTS; p++) begin
      wr_req[p]  = '0;
      wr_data[p] = '0;
    end
    for (int b = 0; b < Banks; b++) begin
      bank_write[b] = '0;
      bank_read_word[b] = -1;
    end
    rdreq_i = '0;
    wrreq_i = '0;
    wr_data_i = '0;
    opnd_ready_i = '0;

    // Reset, then fill every register through the write ports
    repeat (4) @(posedge clk_i);
    #2;
    rst_ni = 1'b1;
    mode = ModePreload;
    write_percent = 100;
    while (preload_done < Regs * Groups) @(posedge clk_i);
    drain();
    check_backdoor();

    // Random traffic, then heavy contention with slow units
    run(ModeRandom, 20_000, 40, 40, 70);
    drain();
    check_backdoor();
    run(ModeRandom, 10_000, 100, 80, 25);
    drain();
    check_backdoor();

    // Reset in the middle of traffic. Register contents survive it, apart from
    // the writes it drops from the bank registers.
    run(ModeRandom, 500, 100, 80, 50);
    #2;
    rst_ni = 1'b0;
    mode   = ModeIdle;
    drop_all();
    repeat (3) @(posedge clk_i);
    #2;
    rst_ni = 1'b1;
    check_backdoor();
    run(ModeRandom, 5_000, 80, 60, 60);
    drain();
    check_backdoor();

    // Squashes at random points under traffic, with requests withdrawn after
    // some of their grants as at a trap entry, on two fixed seeds
    foreach (squash_seeds[i]) begin
      seed = squash_seeds[i];
      squash_percent = 2;
      withdraw_percent = 3;
      run(ModeRandom, 10_000, 70, 50, 60);
      squash_percent = 0;
      withdraw_percent = 0;
      drain();
      check_backdoor();
    end

    // Full rate when the operands sit in different banks
    run_rate(ModeRateThree, 200);
    run_rate(ModeRatePair, 200);
    run_rate(ModeRateSameBank, 200);
    check_backdoor();
    run_beside(64);
    check_backdoor();

    $display("coverage: contended banks %0d, partial issues %0d, no-read issues %0d",
             cover_contended, cover_partial, cover_no_ops);
    $display("coverage: element reads %0d, same-bank operand pairs %0d, full units %0d",
             cover_elem, cover_same_bank, cover_full_stall);
    $display("coverage: contended write banks %0d, masked writes %0d, binary32 ahead %0d",
             cover_write_contended, cover_write_masked, cover_write_fma_first);
    $display("coverage: squashes %0d, groups dropped %0d, trimmed %0d, requests withdrawn %0d",
             cover_squash, cover_dropped, cover_trimmed, cover_withdrawn);
    if (cover_contended == 0 || cover_partial == 0 || cover_no_ops == 0 || cover_elem == 0 ||
        cover_same_bank == 0 || cover_full_stall == 0 || cover_write_contended == 0 ||
        cover_write_fma_first == 0 ||
        cover_write_masked == 0 || cover_squash == 0 || cover_dropped == 0 ||
        cover_trimmed == 0 || cover_withdrawn == 0) begin
      fail("a coverage goal was not reached");
    end
    $display("%0d checks in %0d cycles", checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
