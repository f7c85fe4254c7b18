// Load-store unit and TCM against a memory model

module tb_lsu;
  import nvp_pkg::*;
  import nvp_lsu_pkg::NVP_LSU_QUEUE_DEPTH;

  localparam int unsigned Lanes = NVP_LANES;
  localparam int unsigned Words = NVP_TCM_WORDS;
  localparam int unsigned Banks = NVP_TCM_BANKS;
  localparam int unsigned Window = NVP_WINDOW;
  localparam longint TcmBytes = longint'(NVP_TCM_BYTES);
  localparam longint MaxCycles = 3_000_000;
  localparam int unsigned PhaseTimeout = 40_000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = ~clk_i;

  // Unit under test
  logic                                                         opnd_valid;
  nvp_group_t                                                   opnd_grp;
  logic         [                 2:0][        Lanes-1:0][31:0] opnd_data;
  logic                                                         opnd_ready;
  nvp_clear_t                                                   clear;
  nvp_horizon_t                                                 horizon;
  nvp_prot_t    [NVP_PROT_REGIONS-1:0]                          prot;
  nvp_watch_t   [ NVP_WATCHPOINTS-1:0]                          watch;
  nvp_wrreq_t                                                   wrreq;
  logic         [           Lanes-1:0][             31:0]       wr_data;
  logic                                                         wr_gnt;
  logic                                                         gnt_enable;
  nvp_done_t                                                    load_done;
  nvp_done_t                                                    store_done;
  logic         [           Banks-1:0]                          tcm_req;
  logic         [           Banks-1:0]                          tcm_we;
  logic         [           Banks-1:0][NVP_TCM_ROW_W-1:0]       tcm_row;
  logic         [           Banks-1:0][             31:0]       tcm_wdata;
  logic         [           Banks-1:0]                          tcm_gnt;
  logic         [           Banks-1:0]                          tcm_rvalid;
  logic         [           Banks-1:0][             31:0]       tcm_rdata;
  logic                                                         quiet;
  logic                                                         busy;
  nvp_squash_t                                                  squash;
  logic         [                 1:0]                          opnd_held;
  logic                                                         issue_space;

  assign wr_gnt = wrreq.valid && gnt_enable;

  nvp_lsu u_lsu (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .opnd_valid_i(opnd_valid),
      .opnd_grp_i  (opnd_grp),
      .opnd_data_i (opnd_data),
      .opnd_ready_o(opnd_ready),
      .opnd_held_i (opnd_held),
      .issue_space_o(issue_space),
      .clear_o     (clear),
      .horizon_i   (horizon),
      .squash_i    (squash),
      .prot_i      (prot),
      .watch_i     (watch),
      .wrreq_o     (wrreq),
      .wr_data_o   (wr_data),
      .wr_gnt_i    (wr_gnt),
      .load_done_o (load_done),
      .store_done_o(store_done),
      .tcm_req_o   (tcm_req),
      .tcm_we_o    (tcm_we),
      .tcm_row_o   (tcm_row),
      .tcm_wdata_o (tcm_wdata),
      .tcm_gnt_i   (tcm_gnt),
      .tcm_rvalid_i(tcm_rvalid),
      .tcm_rdata_i (tcm_rdata),
      .quiet_o     (quiet),
      .busy_o      (busy)
  );

  nvp_tcm u_tcm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_req_i     (tcm_req),
      .core_we_i      (tcm_we),
      .core_row_i     (tcm_row),
      .core_wdata_i   (tcm_wdata),
      .core_gnt_o     (tcm_gnt),
      .core_rvalid_o  (tcm_rvalid),
      .core_rdata_o   (tcm_rdata),
      .s_axi_awid_i   ('0),
      .s_axi_awaddr_i ('0),
      .s_axi_awlen_i  ('0),
      .s_axi_awsize_i ('0),
      .s_axi_awburst_i('0),
      .s_axi_awlock_i ('0),
      .s_axi_awcache_i('0),
      .s_axi_awprot_i ('0),
      .s_axi_awqos_i  ('0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(),
      .s_axi_wdata_i  ('0),
      .s_axi_wstrb_i  ('0),
      .s_axi_wlast_i  (1'b0),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (),
      .s_axi_bid_o    (),
      .s_axi_bresp_o  (),
      .s_axi_bvalid_o (),
      .s_axi_bready_i (1'b0),
      .s_axi_arid_i   ('0),
      .s_axi_araddr_i ('0),
      .s_axi_arlen_i  ('0),
      .s_axi_arsize_i ('0),
      .s_axi_arburst_i('0),
      .s_axi_arlock_i ('0),
      .s_axi_arcache_i('0),
      .s_axi_arprot_i ('0),
      .s_axi_arqos_i  ('0),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(),
      .s_axi_rid_o    (),
      .s_axi_rdata_o  (),
      .s_axi_rresp_o  (),
      .s_axi_rlast_o  (),
      .s_axi_rvalid_o (),
      .s_axi_rready_i (1'b0)
  );







  // Instructions as the model sees them
  class Instr;
    int unsigned seq;
    nvp_tag_t tag;
    bit store;
    nvp_amode_e amode;
    bit circ;
    logic [31:0] x;
    logic [31:0] base;
    logic [31:0] length;
    logic [31:0] stride;
    int vl;
    int groups;
    logic [4:0] vd;
    logic [31:0] data[64];
    logic [31:0] index[64];
    longint addr[64];
    logic [7:0] cleared;
    bit done_seen;
    bit hold_clears;
    bit expect_done;
    int fault_group;
    bit younger;
    bit report_required[8];
    bit report_allowed[8];
    bit reported[8];
    nvp_clear_t expect_clear[8];
    int words;
    // memory writes in program order, so that a squash can take them back
    int undo_elem[$];
    int undo_word[$];
    logic [31:0] undo_old[$];
  endclass

  typedef struct {
    nvp_tag_t tag;
    logic [4:0] vd;
    logic [2:0] group;
    logic [7:0] mask;
    logic [7:0][31:0] data;
  } write_t;

  typedef struct {
    Instr in;
    int group;
    longint release_cycle;
  } held_clear_t;

  // Directed fault scenarios
  typedef enum int {
    FAULT_ALIGN,
    FAULT_RANGE,
    FAULT_REGION,
    FAULT_WATCH,
    FAULT_BOTH,
    FAULT_WATCH_LOWER,
    FAULT_CIRCULAR,
    FAULT_REGION_ABOVE,
    FAULT_WATCH_HIGH,
    FAULT_STRIDE_RANGE,
    FAULT_KINDS
  } fault_kind_e;

  // Reference model, written from the specification
  class Model;
    longint unsigned rng_q = 64'h5DEECE66D1234567;
    int errors = 0;
    logic [31:0] mem[Words];
    int last_store_seq[Words];
    write_t expect_writes[$];
    nvp_prot_t [NVP_PROT_REGIONS-1:0] prot = '0;
    nvp_watch_t [NVP_WATCHPOINTS-1:0] watch = '0;
    int hot_percent = 50;

    // Coverage counts
    int cov_bank_conflict = 0;
    int cov_one_bank = 0;
    int cov_index_repeat = 0;
    int cov_wrap_up = 0;
    int cov_wrap_down = 0;
    int cov_store_load = 0;
    int cov_detail[5] = '{default: 0};
    int cov_watch = 0;
    int cov_fault_lane = 0;
    int cov_fault_group = 0;
    int cov_prot_over_watch = 0;
    int cov_watch_lower_lane = 0;
    int cov_axi_slot_wait = 0;
    int cov_write_stall = 0;
    int cov_held_clear = 0;
    int cov_region_ignored = 0;
    int cov_detail_order = 0;
    int cov_squash = 0;
    int cov_squash_partial = 0;
    int cov_squash_load = 0;
    int cov_squash_store = 0;
    int cov_dropped = 0;

    function int unsigned rnd();
      rng_q = rng_q ^ (rng_q >> 12);
      rng_q = rng_q ^ (rng_q << 25);
      rng_q = rng_q ^ (rng_q >> 27);
      return 32'((rng_q * 64'h2545F4914F6CDD1D) >> 32);
    endfunction

    function int unsigned below(int unsigned n);
      return rnd() % n;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function void fail(string msg);
      $display("ERROR at %0t: %s", $time, msg);
      errors++;
      if (errors >= 10) begin
        $fatal(1, "too many errors");
      end
    endfunction

    // Checks of one address, as the specification lists them
    function void check_lane(longint addr, bit store, bit bound_ok, output bit prot_fail,
                             output nvp_fault_e detail, output bit watch_hit,
                             output bit region_ignored, output bit several);
      bit misaligned;
      bit outside;
      bit refused;
      logic [31:0] a;
      a = addr[31:0];
      misaligned = (addr % 4) != 0;
      outside = (addr < 0) || (addr >= TcmBytes);
      refused = 1'b0;
      region_ignored = 1'b0;
      for (int r = 0; r < NVP_PROT_REGIONS; r++) begin
        if (prot[r].enable && a >= prot[r].base && a < prot[r].limit) begin
          if (store ? prot[r].deny_store : prot[r].deny_load) refused = 1'b1;
          else region_ignored = 1'b1;
        end
      end
      watch_hit = 1'b0;
      for (int w = 0; w < NVP_WATCHPOINTS; w++) begin
        if (watch[w].enable && ((a ^ watch[w].addr) & watch[w].mask) == 0 &&
            (store ? watch[w].on_store : watch[w].on_load)) begin
          watch_hit = 1'b1;
        end
      end
      prot_fail = misaligned || outside || refused || !bound_ok;
      several   = int'(misaligned) + int'(outside) + int'(refused) + int'(!bound_ok) > 1;
      if (misaligned) detail = NVP_FAULT_ALIGN;
      else if (outside) detail = NVP_FAULT_RANGE;
      else if (refused) detail = NVP_FAULT_REGION;
      else if (!bound_ok) detail = NVP_FAULT_CIRCULAR;
      else detail = NVP_FAULT_NONE;
    endfunction

    function longint signed32(logic [31:0] value);
      return longint'($signed(value));
    endfunction

    // Element addresses
    function void compute_addresses(Instr in);
      longint step;
      step = (in.amode == NVP_AMODE_STRIDE) ? signed32(in.stride) : 4;
      for (int i = 0; i < 64; i++) begin
        if (in.amode == NVP_AMODE_INDEXED) begin
          in.addr[i] = (longint'(in.x) + signed32(in.index[i])) & 64'hFFFF_FFFF;
        end else if (in.circ && in.length != 0) begin
          longint offset;
          offset = (longint'(in.x) - longint'(in.base) + i * step) % longint'(in.length);
          if (offset < 0) offset += longint'(in.length);
          in.addr[i] = longint'(in.base) + offset;
        end else begin
          in.addr[i] = (longint'(in.x) + i * step) & 64'hFFFF_FFFF;
        end
      end
    endfunction

    function bit bound_holds(Instr in);
      longint step;
      longint magnitude;
      if (!in.circ || in.amode == NVP_AMODE_INDEXED) return 1'b1;
      step = (in.amode == NVP_AMODE_STRIDE) ? signed32(in.stride) : 4;
      magnitude = step < 0 ? -step : step;
      return (8 * magnitude <= longint'(in.length)) && (in.x >= in.base) &&
          (longint'(in.x) < longint'(in.base) + longint'(in.length));
    endfunction

    function logic [7:0] group_mask(Instr in, int g);
      logic [7:0] mask;
      for (int l = 0; l < 8; l++) mask[l] = (8 * g + l) < in.vl;
      return mask;
    endfunction

    // Group by group as the specification runs them. With apply set, the effects
    // go into the memory model and the expected register writes.
    function void evaluate(Instr in, bit apply);
      bit bound_ok;
      bound_ok = bound_holds(in);
      in.fault_group = -1;
      in.words = 0;
      for (int g = 0; g < 8; g++) begin
        in.report_required[g] = 1'b0;
        in.report_allowed[g] = 1'b0;
        in.reported[g] = 1'b0;
      end
      for (int g = 0; g < in.groups; g++) begin
        logic [7:0] mask;
        nvp_clear_t expected;
        bit prot_lane[8];
        bit watch_lane[8];
        bit several_lane[8];
        mask = group_mask(in, g);
        expected = '0;
        expected.valid = 1'b1;
        expected.tag = in.tag;
        expected.group = 3'(g);
        for (int l = 7; l >= 0; l--) begin
          bit prot_fail;
          bit watch_hit;
          bit ignored;
          bit several;
          nvp_fault_e detail;
          check_lane(in.addr[8*g+l], in.store, bound_ok, prot_fail, detail, watch_hit, ignored,
                     several);
          several_lane[l] = mask[l] && several;
          prot_lane[l] = mask[l] && prot_fail;
          watch_lane[l] = mask[l] && watch_hit;
          if (mask[l] && ignored && apply) cov_region_ignored++;
          if (prot_lane[l]) begin
            expected.fault  = 1'b1;
            expected.cause  = NVP_CAUSE_PROT;
            expected.detail = detail;
            expected.lane   = 3'(l);
          end else if (watch_lane[l]) begin
            expected.fault  = 1'b1;
            expected.cause  = NVP_CAUSE_WATCH;
            expected.detail = NVP_FAULT_NONE;
            expected.lane   = 3'(l);
          end
        end
        in.expect_clear[g] = expected;
        in.report_allowed[g] = 1'b1;
        in.report_required[g] = !in.younger;
        if (expected.fault) begin
          in.fault_group = g;
          if (apply) begin
            int lane;
            lane = int'(expected.lane);
            if (expected.cause == NVP_CAUSE_PROT && watch_lane[lane]) cov_prot_over_watch++;
            if (expected.cause == NVP_CAUSE_PROT && several_lane[lane]) cov_detail_order++;
            if (expected.cause == NVP_CAUSE_WATCH) begin
              for (int l = lane + 1; l < 8; l++) if (prot_lane[l]) cov_watch_lower_lane++;
            end
          end
          break;
        end
        if (apply) apply_group(in, g, mask);
      end
      in.expect_done = apply && (in.fault_group < 0);
    endfunction

    function void apply_group(Instr in, int g, logic [7:0] mask);
      int bank_count[16];
      int active;
      write_t write;
      bit repeat_seen;
      foreach (bank_count[b]) bank_count[b] = 0;
      active = 0;
      repeat_seen = 1'b0;
      write.tag = in.tag;
      write.vd = in.vd;
      write.group = 3'(g);
      write.mask = mask;
      write.data = '0;
      for (int l = 0; l < 8; l++) begin
        int word;
        if (!mask[l]) continue;
        word = int'(in.addr[8*g+l] / 4);
        bank_count[word%16]++;
        active++;
        for (int k = 0; k < l; k++) begin
          if (mask[k] && in.addr[8*g+k] == in.addr[8*g+l]) repeat_seen = 1'b1;
        end
        if (in.store) begin
          in.undo_elem.push_back(8 * g + l);
          in.undo_word.push_back(word);
          in.undo_old.push_back(mem[word]);
          mem[word] = in.data[8*g+l];
          last_store_seq[word] = int'(in.seq);
          in.words++;
        end else begin
          write.data[l] = mem[word];
          if (last_store_seq[word] >= 0 && int'(in.seq) - last_store_seq[word] <= 3)
            cov_store_load++;
        end
      end
      if (!in.store) expect_writes.push_back(write);
      foreach (bank_count[b]) begin
        if (bank_count[b] > 1) begin
          cov_bank_conflict++;
          break;
        end
      end
      foreach (bank_count[b]) if (bank_count[b] == 8) cov_one_bank++;
      if (repeat_seen && in.amode == NVP_AMODE_INDEXED) cov_index_repeat++;
      if (in.circ) begin
        longint step;
        step = (in.amode == NVP_AMODE_STRIDE) ? signed32(in.stride) : 4;
        for (int l = 1; l < 8; l++) begin
          if (!mask[l]) continue;
          if (step > 0 && in.addr[8*g+l] < in.addr[8*g+l-1]) cov_wrap_up++;
          if (step < 0 && in.addr[8*g+l] > in.addr[8*g+l-1]) cov_wrap_down++;
        end
      end
    endfunction

    // Instruction generation
    function Instr new_instr(bit store, nvp_amode_e amode);
      Instr in;
      in = new();
      in.store = store;
      in.amode = amode;
      in.circ = 1'b0;
      in.vl = chance(50) ? 64 : 1 + int'(below(64));
      in.groups = (in.vl + 7) / 8;
      in.vd = 5'(below(32));
      in.base = '0;
      in.length = '0;
      in.stride = 32'd4;
      in.done_seen = 1'b0;
      in.younger = 1'b0;
      for (int i = 0; i < 64; i++) begin
        in.data[i]  = rnd();
        in.index[i] = '0;
      end
      return in;
    endfunction

    function logic [31:0] pick_base(longint span);
      longint limit;
      if (chance(hot_percent)) limit = 2048;
      else limit = TcmBytes;
      if (span >= limit) limit = TcmBytes;
      return 32'(4 * longint'(below(32'((limit - span) / 4 + 1))));
    endfunction

    function logic [31:0] pick_stride();
      int choice;
      choice = int'(below(10));
      case (choice)
        0: return 32'd64;
        1: return -32'sd64;
        2: return 32'd0;
        3: return 32'd128;
        4: return -32'sd4;
        default: return 32'(4 * (int'(below(65)) - 32));
      endcase
    endfunction

    // A random instruction with no fault under the current regions
    function Instr gen_clean();
      Instr in;
      for (int attempt = 0; attempt < 200; attempt++) begin
        nvp_amode_e amode;
        int kind;
        kind = int'(below(100));
        amode = kind < 40 ? NVP_AMODE_UNIT : (kind < 75 ? NVP_AMODE_STRIDE : NVP_AMODE_INDEXED);
        in = new_instr(chance(50), amode);
        if (amode == NVP_AMODE_STRIDE) in.stride = pick_stride();
        if (amode != NVP_AMODE_INDEXED && chance(30)) begin
          longint magnitude;
          in.circ   = 1'b1;
          magnitude = signed32(in.stride) < 0 ? -signed32(in.stride) : signed32(in.stride);
          in.length = 32'(8 * magnitude + 4 * longint'(below(64)));
          if (in.length == 0) in.length = 32'd4 * (1 + below(16));
          in.base = pick_base(longint'(in.length));
          in.x = in.base + 32'(4 * below(in.length / 4));
        end else if (amode == NVP_AMODE_INDEXED) begin
          int pool;
          pool = chance(30) ? 4 : 256;
          in.x = pick_base(1024);
          for (int i = 0; i < 64; i++) in.index[i] = 32'(4 * longint'(below(pool)));
          if (chance(30)) begin
            in.x = in.x + 32'd512;
            for (int i = 0; i < 64; i++) in.index[i] = in.index[i] - 32'd512;
          end
        end else begin
          longint step;
          longint low;
          longint high;
          step = (amode == NVP_AMODE_STRIDE) ? signed32(in.stride) : 4;
          low  = step < 0 ? 63 * step : 0;
          high = step < 0 ? 0 : 63 * step;
          in.x = 32'(longint'(pick_base(high - low + 4)) - low);
        end
        compute_addresses(in);
        evaluate(in, 1'b0);
        if (in.fault_group < 0) return in;
      end
      $fatal(1, "could not generate a clean instruction");
      return in;
    endfunction

    // One word refused to loads and stores
    function nvp_prot_t word_region(logic [31:0] addr);
      return '{base: addr, limit: addr + 4, enable: 1'b1, deny_load: 1'b1, deny_store: 1'b1};
    endfunction

    // One word watched on loads and stores
    function nvp_watch_t word_watch(logic [31:0] addr);
      return '{addr: addr, mask: 32'hFFFF_FFFF, enable: 1'b1, on_load: 1'b1, on_store: 1'b1};
    endfunction

    // With several set, the alignment and range cases always add a refusing
    // region over the failing word
    function Instr make_fault(fault_kind_e kind, bit several = 1'b0);
      Instr in;
      int   g;
      int   lane;
      int   target;
      in = new_instr(chance(50), NVP_AMODE_INDEXED);
      in.vl = 64;
      g = int'(below(8));
      lane = int'(below(8));
      target = 8 * g + lane;
      in.x = 32'h400;
      // distinct aligned words so that only the target element can match
      for (int i = 0; i < 64; i++) in.index[i] = 32'(4 * i);
      case (kind)
        FAULT_ALIGN: begin
          in.index[target] = in.index[target] + 32'(1 + below(3));
          if (chance(50) || several) begin
            prot[below(
                4
            )] =
            '{
                base: in.x + in.index[target] - 4,
                limit: in.x + in.index[target] + 4,
                enable: 1'b1,
                deny_load: 1'b1,
                deny_store: 1'b1
            };
          end
        end
        FAULT_RANGE: begin
          in.index[target] = 32'(TcmBytes) - in.x + 32'(4 * below(4));
          // a refusing region there as well, since range comes first
          if (chance(50) || several) begin
            prot[below(
                4
            )] =
            '{
                base: 32'(TcmBytes),
                limit: 32'hFFFF_FFFF,
                enable: 1'b1,
                deny_load: 1'b1,
                deny_store: 1'b1
            };
          end
        end
        FAULT_REGION: begin
          prot[below(
              4
          )] =
          '{
              base: in.x + in.index[target],
              limit: in.x + in.index[target] + 4,
              enable: 1'b1,
              deny_load: !in.store,
              deny_store: in.store
          };
        end
        FAULT_WATCH: begin
          watch[below(
              2
          )] =
          '{
              addr: in.x + in.index[target],
              mask: 32'hFFFF_FFFC,
              enable: 1'b1,
              on_load: !in.store,
              on_store: in.store
          };
        end
        FAULT_BOTH: begin
          prot[below(4)] = word_region(in.x + in.index[target]);
          watch[below(2)] = word_watch(in.x + in.index[target]);
        end
        FAULT_WATCH_LOWER: begin
          int low;
          lane = 1 + int'(below(7));
          target = 8 * g + lane;
          low = 8 * g + int'(below(lane));
          prot[below(4)] = word_region(in.x + in.index[target]);
          watch[below(2)] = word_watch(in.x + in.index[low]);
        end
        FAULT_CIRCULAR: begin
          in.amode = chance(50) ? NVP_AMODE_UNIT : NVP_AMODE_STRIDE;
          in.circ = 1'b1;
          in.stride = chance(50) ? 32'd8 : -32'sd8;
          in.base = 32'h1000;
          in.length = chance(50) ? 32'd60 : 32'd128;
          in.x = (in.length == 32'd60) ? 32'h1010 : (chance(50) ? 32'h1080 : 32'h0FFC);
          if (in.length == 32'd60) in.amode = NVP_AMODE_STRIDE;
        end
        FAULT_REGION_ABOVE: begin
          int r;
          // A region that runs past the TCM, and one wholly above it that
          // must never refuse a word. The low bits of the first limit and of
          // the second base lie below the target, so that a compare of the
          // word bits alone would go wrong.
          r = int'(below(4));
          prot[r] = '{
              base: in.x + in.index[target],
              limit: 32'(TcmBytes) * (1 + below(1000)) + 32'(4 * below(64)),
              enable: 1'b1,
              deny_load: 1'b1,
              deny_store: 1'b1
          };
          prot[(r+1)%4] = '{
              base: 32'(TcmBytes) + 32'(4 * below(4)),
              limit: 32'hFFFF_FFFF,
              enable: 1'b1,
              deny_load: 1'b1,
              deny_store: 1'b1
          };
        end
        FAULT_WATCH_HIGH: begin
          int w;
          int low;
          // One watchpoint ignores the address bits above the TCM, and one
          // that compares them never hits a word of the TCM
          w = int'(below(2));
          low = 8 * g + int'(below(lane + 1));
          watch[w] = '{
              addr: (rnd() & 32'hFFFE_0003) | (in.x + in.index[target]),
              mask: 32'h0001_FFFC,
              enable: 1'b1,
              on_load: !in.store,
              on_store: in.store
          };
          watch[1-w] = '{
              addr: 32'h8000_0000 | (in.x + in.index[low]),
              mask: 32'hFFFF_FFFC,
              enable: 1'b1,
              on_load: 1'b1,
              on_store: 1'b1
          };
        end
        default: begin
          // strided run that leaves the TCM partway through
          in.amode = NVP_AMODE_STRIDE;
          in.stride = 32'd64;
          in.x = 32'(TcmBytes - 64 * target);
        end
      endcase
      return in;
    endfunction

  endclass

  Model m = new();

  // TCM backdoor
  logic [31:0] dump_mem[Words];
  event backdoor_load;
  event backdoor_dump;

  for (genvar b = 0; b < Banks; b++) begin : g_backdoor
    for (genvar macro = 0; macro < 2; macro++) begin : g_macro
      always @(backdoor_load) begin
        for (int row = 0; row < 1024; row++) begin
          u_tcm.g_bank[b].g_macro[macro].u_ram.mem_q[row] = m.mem[(macro*1024+row)*Banks+b];
        end
      end
      always @(backdoor_dump) begin
        for (int row = 0; row < 1024; row++) begin
          dump_mem[(macro*1024+row)*Banks+b] = u_tcm.g_bank[b].g_macro[macro].u_ram.mem_q[row];
        end
      end
    end
  end

  Instr window[$];
  Instr issue_queue[$];
  Instr all_instrs[$];
  nvp_tag_t expect_load_done[$];
  held_clear_t held_clears[$];
  int unsigned next_seq = 0;
  nvp_tag_t next_tag = '0;
  longint cycle = 0;
  longint landed_store_words = 0;
  longint done_store_words = 0;

  // Work handed in and not yet finished
  int pending_loads = 0;
  longint pending_store_words = 0;
  int pending_stores = 0;
  int stuck_groups = 0;
  int settled = 0;
  localparam int unsigned QuietDelay = 4;
  // Interface specification, section Load and store instructions: a load
  // group that is never stalled asks for its register write this many cycles
  // after its operands are taken, and none asks earlier
  localparam int unsigned LoadLatency = 7;
  // Squashed load words leave each bank queue at one per cycle
  localparam int unsigned SquashQuietDelay = QuietDelay + NVP_LSU_QUEUE_DEPTH;

  // Cycle of the last core read and write of every word
  longint last_read[Words];
  longint last_write[Words];

  // Knobs of the running phase
  int gap_percent = 20;
  int hold_percent = 20;
  int stall_percent = 20;

  // Squash at a random point at the horizon, then no new work until the unit
  // has settled and the squashed loads are checked
  bit squash_enable = 1'b0;
  bit squash_armed = 1'b0;
  bit squash_hold = 1'b0;
  bit drop_offer = 1'b0;
  int squash_percent = 3;
  longint squash_cycle = -1;
  int squashed_words[$];

  // Directed squash, driven at the next falling edge
  nvp_squash_t squash_request = '0;













  // Dispatch into the window and queue the groups
  task automatic dispatch(Instr in, bit apply);
    while (window.size() >= Window || squash_hold) @(posedge clk_i);
    in.seq = next_seq++;
    in.tag = next_tag;
    next_tag = next_tag + 1'b1;
    in.groups = (in.vl + 7) / 8;
    in.cleared = 8'hFF << in.groups;
    m.compute_addresses(in);
    m.evaluate(in, apply);
    window.push_back(in);
    all_instrs.push_back(in);
    issue_queue.push_back(in);
    if (!in.store && in.expect_done) expect_load_done.push_back(in.tag);
  endtask

  // Horizon rule, by window position
  function automatic int window_index(nvp_tag_t tag);
    foreach (window[i]) if (window[i].tag == tag) return i;
    return -1;
  endfunction

  function automatic bit model_may_write(nvp_tag_t tag, logic [2:0] group);
    int horizon_index;
    int index;
    if (!horizon.valid) return 1'b1;
    horizon_index = window_index(horizon.tag);
    index = window_index(tag);
    if (index < 0 || horizon_index < 0) return 1'b0;
    if (index < horizon_index) return 1'b1;
    return (index == horizon_index) && horizon.cleared[group];
  endfunction

  // Operand driver and horizon, changed on the falling edge. With the credit
  // honoured, a group goes out only while the unit has room for it, and the
  // group waiting at the port counts as held in the collector until the edge
  // that takes it. The offers are counted on the falling edge and the takes
  // on the rising one, so that the unit sees the count of before the edge.
  int issue_group = 0;
  bit opnd_taken = 1'b0;
  bit honour_credit = 1'b0;
  int unsigned offers = 0;
  int unsigned takes = 0;

  assign opnd_held = honour_credit ? 2'(offers - takes) : 2'd0;

  always @(negedge clk_i) begin
    prot  = m.prot;
    watch = m.watch;
    squash = '0;
    if (!rst_ni) begin
      opnd_valid = 1'b0;
      opnd_taken = 1'b0;
      issue_group = 0;
      gnt_enable = 1'b0;
      horizon = '0;
      drop_offer = 1'b0;
      offers = takes;
    end else begin
      if (drop_offer) begin
        opnd_valid  = 1'b0;
        issue_group = 0;
        drop_offer  = 1'b0;
        offers = takes;
      end
      if (opnd_valid && opnd_taken) begin
        opnd_valid = 1'b0;
        issue_group++;
        if (issue_group == issue_queue[0].groups) begin
          void'(issue_queue.pop_front());
          issue_group = 0;
        end
      end
      opnd_taken = 1'b0;
      if (!opnd_valid && issue_queue.size() > 0 && !m.chance(gap_percent) &&
          (!honour_credit || issue_space)) begin
        Instr in;
        nvp_dispatch_t disp;
        in = issue_queue[0];
        disp = '0;
        disp.uop.unit = NVP_UNIT_LSU;
        disp.uop.func = in.store ? 5'(NVP_LSU_VST) : 5'(NVP_LSU_VLD);
        disp.uop.vd = in.vd;
        disp.uop.vs1 = 5'(m.below(32));
        disp.uop.vs2 = 5'(m.below(32));
        disp.uop.amode = in.amode;
        disp.uop.circ = in.circ;
        disp.uop.postmod = m.chance(50);
        disp.uop.scalar0 = in.stride;
        disp.uop.scalar1 = m.rnd();
        disp.uop.vector = 1'b1;
        disp.uop.wr_vd = !in.store;
        disp.uop.rd_vs1 = in.store;
        disp.uop.rd_vs2 = in.amode == NVP_AMODE_INDEXED;
        disp.mode = NVP_MODE_RESET;
        disp.mode.vl = 7'(in.vl);
        disp.addr = in.x;
        disp.base = in.base;
        disp.length = in.length;
        disp.groups = 4'(in.groups);
        disp.last_mask = m.group_mask(in, in.groups - 1);
        opnd_grp = '0;
        opnd_grp.tag = in.tag;
        opnd_grp.group = 3'(issue_group);
        opnd_grp.first = issue_group == 0;
        opnd_grp.last = issue_group == in.groups - 1;
        opnd_grp.mask = m.group_mask(in, issue_group);
        opnd_grp.disp = disp;
        for (int l = 0; l < 8; l++) begin
          opnd_data[0][l] = in.data[8*issue_group+l];
          opnd_data[1][l] = in.index[8*issue_group+l];
          opnd_data[2][l] = m.rnd();
        end
        opnd_valid = 1'b1;
        offers++;
      end
      gnt_enable = !m.chance(stall_percent);
      horizon = '0;
      foreach (window[i]) begin
        if (window[i].cleared != 8'hFF) begin
          horizon.valid = 1'b1;
          horizon.tag = window[i].tag;
          horizon.cleared = window[i].cleared;
          break;
        end
      end

      // Squash point: the horizon instruction, at or above every group it
      // has cleared, so that nothing squashed may have written yet
      if (squash_armed && horizon.valid && m.chance(squash_percent)) begin
        Instr target;
        int low;
        int group;
        logic [7:0] keep;
        target = find_instr(horizon.tag);
        low = 0;
        for (int g = 0; g < target.groups; g++) if (target.cleared[g]) low = g + 1;
        group = low + int'(m.below(32'(target.groups - low + 1)));
        keep = m.chance(20) ? 8'hFF : 8'((1 << m.below(8)) - 1);
        if (group > 7) begin
          group = 7;
          keep  = 8'hFF;
        end
        squash.valid = 1'b1;
        squash.tag = target.tag;
        squash.group = 3'(group);
        squash.keep = keep;
        squash_armed = 1'b0;
      end
      if (squash_request.valid) begin
        squash = squash_request;
        squash_request = '0;
      end
    end
  end

  // Monitor on the rising edge. The TCM grants in phases 0 to 2 of the frame,
  // a granted word reaches its bank in the next cycle and read data comes in
  // the cycle after that.
  logic [1:0] phase = '0;
  longint accept_cycle[bit [$bits(nvp_tag_t)+NVP_GROUP_W-1:0]];
  longint fastest_load = 1000;
  logic [Banks-1:0] reads_sent_q = '0;
  logic [Banks-1:0] reads_q = '0;
  int writes_sent_q = 0;
  int writes_landing_q = 0;
  nvp_wrreq_t wrreq_q = '0;
  logic [Lanes-1:0][31:0] wr_data_q;
  bit wait_q = 1'b0;
  bit fault_seen = 1'b0;
  longint first_accept = -1;
  longint last_accept = -1;
  bit record_takes = 1'b0;
  longint take_cycles[$];

  // A squashed instruction is cleared at once, but its kept groups still report
  function automatic bit instr_reported(Instr in);
    for (int g = 0; g < 8; g++) if (in.report_required[g] && !in.reported[g]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic Instr find_instr(nvp_tag_t tag);
    foreach (window[i]) if (window[i].tag == tag) return window[i];
    return null;
  endfunction

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > MaxCycles) $fatal(1, "watchdog: cycle limit reached");
    if (!rst_ni) begin
      phase = '0;
      reads_sent_q = '0;
      reads_q = '0;
      writes_sent_q = 0;
      writes_landing_q = 0;
      wait_q = 1'b0;
      pending_loads = 0;
      pending_store_words = 0;
      pending_stores = 0;
      stuck_groups = 0;
      settled = 0;
    end else begin
      bit accepted;
      bit outstanding;

      // Store words granted two cycles ago landed at the last edge
      landed_store_words += writes_landing_q;
      pending_store_words -= writes_landing_q;
      writes_landing_q = writes_sent_q;
      writes_sent_q = 0;

      // operands
      accepted = opnd_valid && opnd_ready;
      if (wrreq.valid && !wait_q && accept_cycle.exists({wrreq.tag, wrreq.group})) begin
        longint latency;
        latency = cycle - accept_cycle[{wrreq.tag, wrreq.group}];
        if (latency < LoadLatency) begin
          m.fail($sformatf("write of tag %0d group %0d asked for %0d cycles after its operands",
                           wrreq.tag, wrreq.group, latency));
        end
        if (latency < fastest_load) fastest_load = latency;
      end
      if (opnd_valid && opnd_ready) begin
        accept_cycle[{opnd_grp.tag, opnd_grp.group}] = cycle;
        opnd_taken = 1'b1;
        takes <= takes + 1;
        if (first_accept < 0) first_accept = cycle;
        last_accept = cycle;
        if (record_takes) take_cycles.push_back(cycle);
      end

      // group reports
      if (clear.valid) begin
        Instr in;
        in = find_instr(clear.tag);
        if (in == null) begin
          m.fail($sformatf("clear for unknown tag %0d", clear.tag));
        end else if (!in.report_allowed[clear.group] || in.reported[clear.group]) begin
          m.fail($sformatf("unexpected clear tag %0d group %0d", clear.tag, clear.group));
        end else begin
          nvp_clear_t expected;
          expected = in.expect_clear[clear.group];
          in.reported[clear.group] = 1'b1;
          if (clear.fault != expected.fault ||
              (expected.fault && (clear.cause != expected.cause || clear.detail != expected.detail ||
                                  clear.lane != expected.lane))) begin
            m.fail($sformatf(
                   "clear tag %0d group %0d: got %0d/%s/%s/%0d, expected %0d/%s/%s/%0d",
                   clear.tag,
                   clear.group,
                   clear.fault,
                   clear.cause.name(),
                   clear.detail.name(),
                   clear.lane,
                   expected.fault,
                   expected.cause.name(),
                   expected.detail.name(),
                   expected.lane
                   ));
          end
          if (clear.fault) begin
            fault_seen = 1'b1;
            // The lanes below the failing one move on and wait for the trap,
            // which this testbench never takes, so they stay in the unit.
            if (clear.lane != 0) stuck_groups++;
            if (expected.cause == NVP_CAUSE_WATCH) m.cov_watch++;
            else m.cov_detail[int'(expected.detail)]++;
            if (clear.lane != 0) m.cov_fault_lane++;
            if (clear.group != 0) m.cov_fault_group++;
          end else begin
            held_clear_t held;
            held.in = in;
            held.group = int'(clear.group);
            held.release_cycle = cycle;
            if (m.chance(hold_percent)) begin
              held.release_cycle = cycle + 1 + longint'(m.below(40));
              m.cov_held_clear++;
            end
            held_clears.push_back(held);
          end
        end
      end

      // register file writes
      if (wrreq.valid) begin
        if (!model_may_write(wrreq.tag, wrreq.group)) begin
          m.fail($sformatf("write of tag %0d group %0d ahead of the horizon", wrreq.tag, wrreq.group
                 ));
        end
        if (wait_q && (wrreq != wrreq_q || wr_data != wr_data_q)) begin
          m.fail("write request changed before its grant");
        end
      end else if (wait_q) begin
        m.fail("write request withdrawn before its grant");
      end
      if (wrreq.valid && !wr_gnt) m.cov_write_stall++;
      wait_q = wrreq.valid && !wr_gnt;
      wrreq_q = wrreq;
      wr_data_q = wr_data;
      if (wrreq.valid && wr_gnt) begin
        pending_loads--;
        if (m.expect_writes.size() == 0) begin
          m.fail($sformatf("unexpected write tag %0d group %0d", wrreq.tag, wrreq.group));
        end else begin
          write_t expected;
          expected = m.expect_writes.pop_front();
          if (wrreq.tag != expected.tag || wrreq.vreg != expected.vd ||
              wrreq.group != expected.group || wrreq.mask != expected.mask) begin
            m.fail($sformatf(
                   "write tag %0d v%0d group %0d mask %h, expected tag %0d v%0d group %0d mask %h",
                   wrreq.tag,
                   wrreq.vreg,
                   wrreq.group,
                   wrreq.mask,
                   expected.tag,
                   expected.vd,
                   expected.group,
                   expected.mask
                   ));
          end
          for (int l = 0; l < 8; l++) begin
            if (expected.mask[l] && wr_data[l] !== expected.data[l]) begin
              m.fail($sformatf(
                     "write tag %0d group %0d lane %0d: %h, expected %h",
                     wrreq.tag,
                     wrreq.group,
                     l,
                     wr_data[l],
                     expected.data[l]
                     ));
            end
          end
        end
      end

      // completions
      if (load_done.valid) begin
        Instr in;
        in = find_instr(load_done.tag);
        if (expect_load_done.size() == 0 || expect_load_done[0] != load_done.tag || in == null) begin
          m.fail($sformatf("unexpected load done tag %0d", load_done.tag));
        end else begin
          void'(expect_load_done.pop_front());
          foreach (m.expect_writes[i]) begin
            if (m.expect_writes[i].tag == load_done.tag) m.fail("load done before its last write");
          end
          in.done_seen = 1'b1;
        end
      end
      if (store_done.valid) begin
        Instr in;
        pending_stores--;
        in = find_instr(store_done.tag);
        if (in == null || !in.store || !in.expect_done || in.done_seen) begin
          m.fail($sformatf("unexpected store done tag %0d", store_done.tag));
        end else begin
          in.done_seen = 1'b1;
          done_store_words += in.words;
          if (landed_store_words < done_store_words) begin
            m.fail($sformatf("store done tag %0d before its words landed in the banks",
                             store_done.tag));
          end
        end
      end

      // TCM slot pattern and read return
      if (phase == 2'd3) begin
        if (tcm_gnt != '0) m.fail("core granted in the cycle before the AXI slot");
        if (tcm_req != '0) m.cov_axi_slot_wait++;
      end else if (tcm_gnt != tcm_req) begin
        m.fail("core request not granted ahead of a core slot");
      end
      if (tcm_rvalid != reads_q) m.fail("read data valid does not come two cycles after the grant");
      reads_q = reads_sent_q;
      reads_sent_q = tcm_gnt & ~tcm_we;
      for (int b = 0; b < Banks; b++) begin
        int word;
        word = int'(tcm_row[b]) * Banks + b;
        if (tcm_gnt[b] && tcm_we[b]) begin
          writes_sent_q++;
          last_write[word] = cycle;
        end
        if (tcm_gnt[b] && !tcm_we[b]) last_read[word] = cycle;
      end
      if (pending_store_words < 0) m.fail("a store word reached the TCM that was squashed");
      if ((u_lsu.u_bankq.head_valid & u_lsu.u_bankq.head_dead) != '0) m.cov_dropped++;
      phase = phase + 1'b1;

      // horizon bookkeeping
      for (int i = 0; i < held_clears.size(); i++) begin
        if (held_clears[i].release_cycle <= cycle && !held_clears[i].in.hold_clears) begin
          held_clears[i].in.cleared[held_clears[i].group] = 1'b1;
          held_clears.delete(i);
          i--;
        end
      end
      while (window.size() > 0 && window[0].cleared == 8'hFF && window[0].done_seen &&
             instr_reported(window[0])) begin
        void'(window.pop_front());
      end

      // status against the work still outstanding
      outstanding = pending_loads > 0 || pending_store_words > 0 || pending_stores > 0 ||
          stuck_groups > 0;
      if (busy !== !quiet) m.fail($sformatf("busy %b with quiet %b", busy, quiet));
      if (outstanding && (busy !== 1'b1 || quiet !== 1'b0)) begin
        m.fail($sformatf(
               "quiet with work outstanding (loads %0d, store words %0d, stores %0d, stuck %0d)",
               pending_loads,
               pending_store_words,
               pending_stores,
               stuck_groups
               ));
      end
      settled = (outstanding || opnd_valid) ? 0 : settled + 1;
      if (settled > ((squash_cycle >= 0 && cycle - squash_cycle < 64) ? SquashQuietDelay : QuietDelay) &&
          (busy !== 1'b0 || quiet !== 1'b1)) begin
        m.fail("still busy after all work finished");
      end

      // Count the group taken at this edge only now, because it reaches the
      // unit's state after the edge. A store counts as waiting for done from
      // its last group on, since the unit may empty between its groups.
      if (accepted) begin
        Instr in;
        int   g;
        in = find_instr(opnd_grp.tag);
        g  = int'(opnd_grp.group);
        if (in != null) begin
          if (in.younger) begin
            stuck_groups++;
          end else if (in.fault_group < 0 || g < in.fault_group) begin
            if (!in.store) pending_loads++;
            else pending_store_words += $countones(opnd_grp.mask);
            if (in.store && in.expect_done && opnd_grp.last) pending_stores++;
          end
        end
      end

      if (squash.valid) begin
        if (accepted) m.fail("group taken in the squash cycle");
        apply_squash();
      end
    end
  end

  // Groups of an instruction the unit has taken
  function automatic int taken_groups(Instr in);
    if (issue_queue.size() > 0 && issue_queue[0] == in) return issue_group;
    foreach (issue_queue[i]) if (issue_queue[i] == in) return 0;
    return in.groups;
  endfunction

  // Everything from the squash point on leaves the model: its memory writes
  // are taken back youngest first, its register writes, reports and
  // completions are no longer expected, and its groups no longer count as
  // outstanding. The kept lanes of the squash group count as cleared.
  function automatic void apply_squash();
    int first;
    Instr target;
    bit live_word[int];
    first = window_index(squash.tag);
    if (first < 0) begin
      m.fail($sformatf("squash of unknown tag %0d", squash.tag));
      return;
    end
    target = window[first];
    m.cov_squash++;
    squash_cycle = cycle;
    squashed_words.delete();
    for (int i = window.size() - 1; i >= first; i--) begin
      Instr in;
      int taken;
      int words;
      logic [7:0] kept[8];
      int undo_elem[$];
      int undo_word[$];
      logic [31:0] undo_old[$];
      in = window[i];
      taken = taken_groups(in);
      words = 0;
      for (int g = 0; g < 8; g++) begin
        logic [7:0] mask;
        mask = (g < in.groups) ? m.group_mask(in, g) : 8'h00;
        kept[g] = mask;
        if (in != target || g >= taken || g > int'(squash.group)) kept[g] = '0;
        else if (g == int'(squash.group)) kept[g] = mask & squash.keep;
        if (in == target && g == int'(squash.group) && kept[g] != '0 && kept[g] != mask)
          m.cov_squash_partial++;
        if (g < taken && kept[g] != mask) begin
          if (in.store) begin
            pending_store_words -= $countones(mask & ~kept[g]);
            m.cov_squash_store++;
          end else begin
            if (kept[g] == '0) pending_loads--;
            m.cov_squash_load++;
            for (int l = 0; l < 8; l++) begin
              if (mask[l] && !kept[g][l]) squashed_words.push_back(int'(in.addr[8*g+l] / 4));
            end
          end
        end
        if (in.store) words += $countones(kept[g]);
        if (!kept[g] && !in.reported[g]) in.report_allowed[g] = 1'b0;
        if (kept[g] == '0) in.report_required[g] = 1'b0;
      end

      for (int k = in.undo_elem.size() - 1; k >= 0; k--) begin
        int elem;
        elem = in.undo_elem[k];
        if (!kept[elem/8][elem%8]) m.mem[in.undo_word[k]] = in.undo_old[k];
      end
      foreach (in.undo_elem[k]) begin
        if (kept[in.undo_elem[k]/8][in.undo_elem[k]%8]) begin
          undo_elem.push_back(in.undo_elem[k]);
          undo_word.push_back(in.undo_word[k]);
          undo_old.push_back(in.undo_old[k]);
        end
      end
      in.undo_elem = undo_elem;
      in.undo_word = undo_word;
      in.undo_old = undo_old;

      for (int k = m.expect_writes.size() - 1; k >= 0; k--) begin
        if (m.expect_writes[k].tag == in.tag) begin
          if (kept[m.expect_writes[k].group] == '0) m.expect_writes.delete(k);
          else m.expect_writes[k].mask = kept[m.expect_writes[k].group];
        end
      end

      if (kept[in.groups-1] == '0) begin
        if (in.store && in.expect_done && taken == in.groups) pending_stores--;
        in.expect_done = 1'b0;
        in.done_seen = 1'b1;
        for (int k = expect_load_done.size() - 1; k >= 0; k--) begin
          if (expect_load_done[k] == in.tag) expect_load_done.delete(k);
        end
      end
      if (in.store) in.words = words;

      if (in == target) begin
        for (int g = 0; g < 8; g++) begin
          if (g >= taken || g >= int'(squash.group)) in.cleared[g] = 1'b1;
        end
        for (int e = 0; e < in.vl; e++) begin
          if (!in.store && kept[e/8][e%8]) live_word[int'(in.addr[e]/4)] = 1'b1;
        end
      end
    end

    // the younger instructions leave, and their tags come round again
    while (window.size() > first + 1) begin
      Instr young;
      young = window.pop_back();
      foreach (all_instrs[k]) begin
        if (all_instrs[k] == young) begin
          all_instrs.delete(k);
          break;
        end
      end
    end
    for (int k = issue_queue.size() - 1; k >= 0; k--) begin
      if (issue_queue[k] == target || window_index(issue_queue[k].tag) < 0) begin
        if (k == 0) drop_offer = 1'b1;
        issue_queue.delete(k);
      end
    end
    next_tag = target.tag + 1'b1;

    // words that only squashed loads were to read
    for (int i = 0; i < first; i++) begin
      if (!window[i].store) begin
        for (int e = 0; e < window[i].vl; e++) live_word[int'(window[i].addr[e]/4)] = 1'b1;
      end
    end
    for (int k = squashed_words.size() - 1; k >= 0; k--) begin
      if (live_word.exists(squashed_words[k])) squashed_words.delete(k);
    end
    squash_hold = 1'b1;
  endfunction

  // Once the unit has settled after a squash, no squashed load may have read
  // the TCM from the squash cycle on
  longint squash_wait = 0;

  always @(posedge clk_i) begin
    if (squash_hold) begin
      squash_wait++;
      if (squash_wait > PhaseTimeout) $fatal(1, "no progress after the squash at %0d", squash_cycle);
      if (quiet && !opnd_valid && pending_loads == 0 && pending_store_words == 0 &&
          pending_stores == 0) begin
        foreach (squashed_words[k]) begin
          if (last_read[squashed_words[k]] >= squash_cycle) begin
            m.fail($sformatf("squashed load read word %h at %0d, squash at %0d",
                             4 * squashed_words[k], last_read[squashed_words[k]], squash_cycle));
          end
        end
        squash_hold = 1'b0;
        squash_wait = 0;
        squash_armed = squash_enable;
      end
    end
  end

  // Phase control
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic do_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    wait_cycles(3);
    window.delete();
    issue_queue.delete();
    m.expect_writes.delete();
    expect_load_done.delete();
    held_clears.delete();
    fault_seen = 1'b0;
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  task automatic compare_memory(string where);
    int mismatches;
    ->backdoor_dump;
    #1;
    mismatches = 0;
    for (int w = 0; w < Words; w++) begin
      if (dump_mem[w] !== m.mem[w]) begin
        if (mismatches < 5) begin
          m.fail($sformatf(
                 "%s: TCM word %0d (address %h) is %h, expected %h",
                 where,
                 w,
                 4 * w,
                 dump_mem[w],
                 m.mem[w]
                 ));
        end
        mismatches++;
      end
    end
  endtask

  function automatic bit reports_done();
    foreach (all_instrs[i]) begin
      for (int g = 0; g < 8; g++) begin
        if (all_instrs[i].report_required[g] && !all_instrs[i].reported[g]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain(string where);
    int waited;
    waited = 0;
    while (!(issue_queue.size() == 0 && window.size() == 0 && quiet && !opnd_valid)) begin
      @(posedge clk_i);
      waited++;
      if (waited > PhaseTimeout) begin
        $fatal(1, "%s: no progress (window %0d, issue %0d, writes %0d, quiet %0d)", where,
               window.size(), issue_queue.size(), m.expect_writes.size(), quiet);
      end
    end
    wait_cycles(4);
    if (m.expect_writes.size() != 0)
      m.fail($sformatf("%s: %0d writes missing", where, m.expect_writes.size()));
    if (!reports_done()) m.fail($sformatf("%s: a group was never reported", where));
    compare_memory(where);
    all_instrs.delete();
  endtask

  // Regions and watchpoints
  task automatic clear_protection();
    m.prot  = '0;
    m.watch = '0;
  endtask

  // Directed phases run without gaps, holds or write stalls
  task automatic steady_stimulus();
    clear_protection();
    gap_percent   = 0;
    hold_percent  = 0;
    stall_percent = 0;
  endtask

  // Enabled but harmless settings, for the gating of every check
  task automatic harmless_protection();
    m.prot = '0;
    m.watch = '0;
    m.prot[0].enable = 1'b1;
    m.prot[0].base = 32'h0;
    m.prot[0].limit = 32'h800;
    m.prot[1].enable = 1'b0;
    m.prot[1].base = 32'h0;
    m.prot[1].limit = 32'h20000;
    m.prot[1].deny_load = 1'b1;
    m.prot[1].deny_store = 1'b1;
    m.watch[0].enable = 1'b1;
    m.watch[0].mask = 32'h0;
    m.watch[1].enable = 1'b0;
    m.watch[1].mask = 32'h0;
    m.watch[1].on_load = 1'b1;
    m.watch[1].on_store = 1'b1;
  endtask

  // Unit-stride stream at full rate
  typedef enum int {
    STREAM_LOAD,
    STREAM_STORE,
    STREAM_MIXED
  } stream_e;

  task automatic throughput(stream_e kind, int slack);
    longint groups;
    longint cycles;
    gap_percent = 0;
    hold_percent = 0;
    stall_percent = 0;
    first_accept = -1;
    groups = 0;
    for (int n = 0; n < 12; n++) begin
      Instr in;
      bit   store;
      store = (kind == STREAM_STORE) || (kind == STREAM_MIXED && n % 2 == 1);
      in = m.new_instr(store, NVP_AMODE_UNIT);
      in.vl = 64;
      in.x = 32'(n * 256 + 4 * m.below(8));
      groups += 8;
      dispatch(in, 1'b1);
    end
    while (issue_queue.size() != 0) @(posedge clk_i);
    @(posedge clk_i);
    cycles = last_accept - first_accept + 1;
    $display("%s stream: %0d groups accepted in %0d cycles", kind.name(), groups, cycles);
    if (cycles > groups + slack) m.fail($sformatf("%s stream too slow", kind.name()));
    drain(kind.name());
  endtask

  // A lone load group, started once in each phase of the TCM frame. Its words
  // wait a cycle only when they reach the TCM in phase 3, so exactly one of
  // the four takes a cycle more than the specified latency.
  task automatic load_latency();
    int counts[longint];
    steady_stimulus();
    for (int n = 0; n < 4; n++) begin
      Instr in;
      drain("load latency");
      while (phase != 2'(n)) @(negedge clk_i);
      fastest_load = 1000;
      in = m.new_instr(1'b0, NVP_AMODE_UNIT);
      in.vl = 8;
      in.x = 32'(32'h4000 + 32 * n);
      dispatch(in, 1'b1);
      drain("load latency");
      counts[fastest_load]++;
    end
    foreach (counts[l]) begin
      $display("lone load group: write asked after %0d cycles in %0d of 4", l, counts[l]);
    end
    if (counts.size() != 2 || counts[LoadLatency] != 3 || counts[LoadLatency+1] != 1) begin
      m.fail("lone load groups do not meet the specified latency");
    end
  endtask

  // Strided streams at their specified rate. Every instruction starts at the
  // same address modulo 64 bytes, so that every group meets the same banks as
  // in a stream that runs on by 64 strides per instruction.
  localparam int unsigned RateInstructions = 24;
  localparam int unsigned RateFirstGroup = 31;
  localparam int unsigned RateSlack = 4;
  localparam int unsigned OneBankCycles = 12;
  localparam int RateStrides[7] = '{1, 2, 3, 4, 8, 16, 64};

  // Cycles per group times three times the group count: max(k, 4W/3, 1), or
  // 12 when a group has all eight words in one bank
  function automatic void rate_figure(Instr stream[$], output longint scaled, output int busiest,
                                      output longint groups);
    int bank_words[16];
    int most;
    foreach (bank_words[b]) bank_words[b] = 0;
    busiest = 0;
    groups = 0;
    foreach (stream[n]) begin
      for (int g = 0; g < stream[n].groups; g++) begin
        int count[16];
        foreach (count[b]) count[b] = 0;
        for (int l = 0; l < Lanes; l++) begin
          int bank;
          bank = int'(stream[n].addr[8*g+l] / 4) % 16;
          count[bank]++;
          bank_words[bank]++;
        end
        foreach (count[b]) if (count[b] > busiest) busiest = count[b];
        groups++;
      end
    end
    most = 0;
    foreach (bank_words[b]) if (bank_words[b] > most) most = bank_words[b];
    if (busiest == Lanes) begin
      scaled = 3 * OneBankCycles * groups;
    end else begin
      scaled = 3 * longint'(busiest) * groups;
      if (4 * longint'(most) > scaled) scaled = 4 * longint'(most);
      if (3 * groups > scaled) scaled = 3 * groups;
    end
  endfunction

  task automatic group_rate(bit store, int stride_words);
    Instr stream[$];
    longint bytes;
    longint low;
    longint high;
    longint offset;
    longint figure;
    longint groups;
    longint worst_early;
    longint worst_late;
    longint spread;
    int busiest;
    int first;
    int last;
    string name;

    steady_stimulus();
    bytes = 4 * longint'(stride_words);
    low = bytes < 0 ? -63 * bytes : 0;
    high = TcmBytes - 4 - (bytes > 0 ? 63 * bytes : 0);
    offset = 4 * longint'(m.below(16));
    if (store) name = $sformatf("store stride %0d words", stride_words);
    else name = $sformatf("load stride %0d words", stride_words);

    take_cycles.delete();
    record_takes = 1'b1;
    honour_credit = 1'b1;
    for (int n = 0; n < RateInstructions; n++) begin
      Instr in;
      longint blocks;
      in = m.new_instr(store, NVP_AMODE_STRIDE);
      in.vl = 64;
      in.stride = 32'(bytes);
      blocks = (high - offset) / 64 - (low - offset + 63) / 64 + 1;
      in.x = 32'((low - offset + 63) / 64 * 64 + offset + 64 * longint'(m.below(32'(blocks))));
      dispatch(in, 1'b1);
      stream.push_back(in);
    end
    while (issue_queue.size() != 0) @(posedge clk_i);
    @(posedge clk_i);
    record_takes = 1'b0;
    honour_credit = 1'b0;

    // Every span from the 32nd group on takes its group count times the
    // figure to within four cycles, so the drift of each take from the
    // figure may spread by four cycles at most. The drift is scaled by three
    // times the group count to stay in integers.
    rate_figure(stream, figure, busiest, groups);
    first = RateFirstGroup;
    last = take_cycles.size() - 1;
    if (take_cycles.size() != groups) begin
      m.fail($sformatf("%s: %0d groups taken of %0d", name, take_cycles.size(), groups));
      last = first;
    end
    worst_early = 0;
    worst_late = 0;
    for (int j = first; j <= last; j++) begin
      longint drift;
      drift = 3 * groups * (take_cycles[j] - take_cycles[first]) - figure * longint'(j - first);
      if (drift > worst_late) worst_late = drift;
      if (drift < worst_early) worst_early = drift;
    end
    spread = worst_late - worst_early;
    $display("group rate: %s from X %h, k %0d, groups %0d to %0d in %0d cycles, specified %0.3f a group, worst span off by %0.2f",
             name, stream[0].x, busiest, first + 1, last + 1,
             take_cycles[last] - take_cycles[first], real'(figure) / real'(3 * groups),
             real'(spread) / real'(3 * groups));
    if (spread > 3 * groups * RateSlack) begin
      m.fail($sformatf("%s: groups %0d to %0d taken in %0d cycles at %0.3f a group, a span is off by %0.2f cycles",
                       name, first + 1, last + 1, take_cycles[last] - take_cycles[first],
                       real'(figure) / real'(3 * groups), real'(spread) / real'(3 * groups)));
    end
    drain(name);
  endtask

  // Store then load whose word ranges share only one end word
  task automatic edge_overlap(int pairs);
    gap_percent   = 0;
    hold_percent  = 80;
    stall_percent = 10;
    for (int n = 0; n < pairs; n++) begin
      Instr store;
      Instr load;
      logic [31:0] x;
      x = 32'(4096 + 64 * n);
      store = m.new_instr(1'b1, NVP_AMODE_UNIT);
      store.vl = 8;
      store.x = x;
      load = m.new_instr(1'b0, NVP_AMODE_UNIT);
      load.vl = 8;
      load.x = m.chance(50) ? x + 32'd28 : x - 32'd28;
      dispatch(store, 1'b1);
      dispatch(load, 1'b1);
    end
    drain("edge overlap");
  endtask

  function automatic bit read_since(Instr in, longint since);
    for (int i = 0; i < in.vl; i++) begin
      if (last_read[int'(in.addr[i]/4)] <= since) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit touches(Instr in, int word);
    for (int i = 0; i < in.vl; i++) if (int'(in.addr[i] / 4) == word) return 1'b1;
    return 1'b0;
  endfunction

  // Loads with masked lanes beside an undrained store
  task automatic masked_overlap(int trials);
    steady_stimulus();
    for (int n = 0; n < trials; n++) begin
      Instr older;
      Instr store;
      Instr above;
      Instr overlapping;
      logic [31:0] x;
      longint start;
      x = 32'(16384 + 1024 * n);

      // The older load keeps its clear back, so the horizon stays on it and
      // the store cannot drain.
      older = m.new_instr(1'b0, NVP_AMODE_UNIT);
      older.vl = 8;
      older.x = 32'h1_8000;
      older.hold_clears = 1'b1;

      store = m.new_instr(1'b1, NVP_AMODE_UNIT);
      store.vl = 1 + int'(m.below(32));
      store.x = x;

      // At most six groups, so that every group finds a return slot while
      // the older load holds one.
      above = m.new_instr(1'b0, m.chance(50) ? NVP_AMODE_UNIT : NVP_AMODE_STRIDE);
      above.vl = 1 + int'(m.below(47));
      if (above.vl % 8 == 0) above.vl--;
      if (above.amode == NVP_AMODE_STRIDE) above.stride = 32'(4 * (1 + m.below(4)));
      above.x = x + 32'(4 * store.vl) + 32'(4 * m.below(4));

      overlapping = m.new_instr(1'b0, NVP_AMODE_UNIT);
      overlapping.vl = 1 + int'(m.below(8));
      overlapping.x = x + 32'(4 * m.below(store.vl));

      start = cycle;
      dispatch(older, 1'b1);
      dispatch(store, 1'b1);
      dispatch(above, 1'b1);
      dispatch(overlapping, 1'b1);

      repeat (200) begin
        if (read_since(above, start)) break;
        @(posedge clk_i);
      end
      wait_cycles(20);

      // load above the store
      if (!read_since(above, start)) begin
        m.fail($sformatf(
               "masked overlap %0d: load at %h (VL %0d) held behind the store at %h",
               n,
               above.x,
               above.vl,
               store.x
               ));
      end
      for (int i = 0; i < store.vl; i++) begin
        if (last_write[int'(store.addr[i]/4)] > start) begin
          m.fail($sformatf("masked overlap %0d: store drained past the horizon", n));
          break;
        end
      end

      // load over the store
      for (int i = 0; i < overlapping.vl; i++) begin
        int word;
        word = int'(overlapping.addr[i] / 4);
        if (!touches(above, word) && last_read[word] > start) begin
          m.fail($sformatf(
                 "masked overlap %0d: load read word %h before the store drained", n, 4 * word));
          break;
        end
      end

      older.hold_clears = 1'b0;
      drain($sformatf("masked overlap %0d", n));
    end
  endtask

  // A clean random stream
  task automatic random_stream(int count, string where);
    for (int n = 0; n < count; n++) begin
      dispatch(m.gen_clean(), 1'b1);
      if (m.chance(3)) wait_cycles(int'(m.below(30)));
    end
    drain(where);
  endtask



  // Clean traffic with squashes at random points
  task automatic squash_phase(int count, string where);
    clear_protection();
    squash_enable = 1'b1;
    squash_armed  = 1'b1;
    for (int n = 0; n < count; n++) begin
      dispatch(m.gen_clean(), 1'b1);
      if (m.chance(3)) wait_cycles(int'(m.below(30)));
    end
    squash_enable = 1'b0;
    squash_armed  = 1'b0;
    while (squash_hold) @(posedge clk_i);
    drain(where);
  endtask

  // Squash while load words wait in a bank queue. With a stride of 64 bytes
  // all eight words of a group go to one bank and stay there for about 12
  // cycles, so we squash within 8 cycles of the report of group 0. The
  // horizon instruction holds its clears to stay the squash target. Even
  // trials squash only a younger load, odd trials the held load itself from
  // group 0 on, with the lanes below a random lane kept.
  task automatic dropped_words(int trials);
    steady_stimulus();
    for (int n = 0; n < trials; n++) begin
      Instr older;
      Instr load;
      Instr target;
      nvp_squash_t request;

      load = m.new_instr(1'b0, NVP_AMODE_STRIDE);
      load.vl = 64;
      load.stride = 32'd64;
      load.x = 32'(32'h8000 + 32'h1000 * (n % 16) + 4 * m.below(16));
      request = '0;
      request.valid = 1'b1;
      if (n % 2 == 0) begin
        older = m.new_instr(1'b0, NVP_AMODE_UNIT);
        older.vl = 8;
        older.x = 32'(32'h1_C000 + 32 * m.below(64));
        older.hold_clears = 1'b1;
        target = older;
        dispatch(older, 1'b1);
        request.group = 3'(older.groups);
      end else begin
        load.hold_clears = 1'b1;
        target = load;
        request.keep = 8'((1 << m.below(8)) - 1);
      end
      dispatch(load, 1'b1);

      while (!load.reported[0]) @(posedge clk_i);
      wait_cycles(int'(m.below(8)));
      request.tag = target.tag;
      squash_request = request;
      while (squash_request.valid || !squash_hold) @(posedge clk_i);

      target.hold_clears = 1'b0;
      while (squash_hold) @(posedge clk_i);
      drain($sformatf("dropped words %0d", n));
    end
  endtask

  task automatic fault_phase(fault_kind_e kind, bit several = 1'b0);
    Instr in;
    clear_protection();
    in = m.make_fault(kind, several);
    for (int n = 0; n < int'(m.below(4)); n++) dispatch(m.gen_clean(), 1'b1);
    dispatch(in, 1'b1);
    if (in.fault_group < 0) m.fail($sformatf("fault scenario %s did not fault", kind.name()));
    for (int n = 0; n < int'(m.below(4)); n++) begin
      Instr young;
      young = m.gen_clean();
      young.younger = 1'b1;
      dispatch(young, 1'b0);
    end
    begin
      int waited;
      waited = 0;
      while (!(m.expect_writes.size() == 0 && reports_done() && fault_seen)) begin
        @(posedge clk_i);
        waited++;
        if (waited > PhaseTimeout) $fatal(1, "fault phase %s: no progress", kind.name());
      end
    end
    wait_cycles(150);

    // Older stores to one bank behind held clears can still be draining
    begin
      int waited;
      waited = 0;
      while (pending_store_words > 0) begin
        @(posedge clk_i);
        waited++;
        if (waited > PhaseTimeout)
          $fatal(1, "fault phase %s: store words never landed", kind.name());
      end
    end
    foreach (all_instrs[i]) begin
      if (all_instrs[i].expect_done && !all_instrs[i].done_seen) begin
        m.fail($sformatf("fault phase %s: no done for tag %0d", kind.name(), all_instrs[i].tag));
      end
    end
    compare_memory($sformatf("fault phase %s", kind.name()));
    all_instrs.delete();
    do_reset();
  endtask

  // Test sequence
  int seed = 0;

  initial begin
    // The reset falls at time 0 so that the flops clear before the first
    // clock, as they do at power-up. Otherwise the AXI slot's bank enables
    // start random and the first edge writes into the preloaded image.
    rst_ni = 1'b0;
    if ($value$plusargs("seed=%d", seed)) m.rng_q = m.rng_q ^ (longint'(seed) << 17);
    $display("seed %0d", seed);
    foreach (m.last_store_seq[w]) m.last_store_seq[w] = -100;
    foreach (last_read[w]) last_read[w] = -1;
    foreach (last_write[w]) last_write[w] = -1;
    opnd_valid = 1'b0;
    opnd_grp = '0;
    squash = '0;
    opnd_data = '0;
    horizon = '0;
    gnt_enable = 1'b0;
    clear_protection();
    for (int w = 0; w < Words; w++) m.mem[w] = m.rnd();
    #1;
    ->backdoor_load;
    #1;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    wait_cycles(2);

    load_latency();
    throughput(STREAM_LOAD, 0);
    throughput(STREAM_STORE, 0);
    throughput(STREAM_MIXED, 8);
    edge_overlap(40);

    for (int p = 0; p < 10; p++) begin
      gap_percent   = int'(m.below(40));
      hold_percent  = int'(m.below(50));
      stall_percent = int'(m.below(50));
      m.hot_percent = 30 + int'(m.below(70));
      if (p % 2 == 1) harmless_protection();
      else clear_protection();
      random_stream(250, $sformatf("random phase %0d", p));
    end

    for (int round = 0; round < 5; round++) begin
      for (int k = 0; k < int'(FAULT_KINDS); k++) begin
        gap_percent   = int'(m.below(30));
        hold_percent  = int'(m.below(50));
        stall_percent = int'(m.below(50));
        fault_phase(fault_kind_e'(k));
      end
    end

    clear_protection();
    gap_percent   = 10;
    hold_percent  = 30;
    stall_percent = 30;
    random_stream(200, "final phase");
    masked_overlap(24);

    for (int p = 0; p < 6; p++) begin
      gap_percent   = int'(m.below(30));
      hold_percent  = int'(m.below(60));
      stall_percent = int'(m.below(50));
      m.hot_percent = 30 + int'(m.below(70));
      squash_percent = 1 + int'(m.below(6));
      squash_phase(250, $sformatf("squash phase %0d", p));
    end

    for (int store = 0; store < 2; store++) begin
      foreach (RateStrides[i]) begin
        group_rate(store[0], RateStrides[i]);
        group_rate(store[0], -RateStrides[i]);
      end
      for (int n = 0; n < 4; n++) group_rate(store[0], int'(m.below(193)) - 96);
    end

    // Directed cases for the rarest coverage points, after every random phase
    dropped_words(8);
    gap_percent   = 10;
    hold_percent  = 30;
    stall_percent = 30;
    fault_phase(FAULT_ALIGN, 1'b1);
    fault_phase(FAULT_RANGE, 1'b1);

    $display(
        "coverage: conflicts %0d, one bank %0d, repeated index %0d, wrap up %0d, wrap down %0d",
        m.cov_bank_conflict, m.cov_one_bank, m.cov_index_repeat, m.cov_wrap_up, m.cov_wrap_down);
    $display(
        "coverage: store then load %0d, align %0d, range %0d, region %0d, circular %0d, watch %0d",
        m.cov_store_load, m.cov_detail[NVP_FAULT_ALIGN], m.cov_detail[NVP_FAULT_RANGE],
        m.cov_detail[NVP_FAULT_REGION], m.cov_detail[NVP_FAULT_CIRCULAR], m.cov_watch);
    $display("coverage: lane > 0 %0d, group > 0 %0d, protection over watch %0d, lower watch %0d",
             m.cov_fault_lane, m.cov_fault_group, m.cov_prot_over_watch, m.cov_watch_lower_lane);
    $display("coverage: AXI slot waits %0d, write stalls %0d, held clears %0d, region ignored %0d",
             m.cov_axi_slot_wait, m.cov_write_stall, m.cov_held_clear, m.cov_region_ignored);
    $display("coverage: several causes in the failing lane %0d", m.cov_detail_order);
    $display("coverage: squashes %0d, partial groups %0d, load groups %0d, store groups %0d, dropped %0d",
             m.cov_squash, m.cov_squash_partial, m.cov_squash_load, m.cov_squash_store,
             m.cov_dropped);
    if (m.cov_bank_conflict == 0 || m.cov_one_bank == 0 || m.cov_index_repeat == 0 || m.cov_wrap_up == 0 ||
        m.cov_wrap_down == 0 || m.cov_store_load == 0 || m.cov_detail[NVP_FAULT_ALIGN] == 0 ||
        m.cov_detail[NVP_FAULT_RANGE] == 0 || m.cov_detail[NVP_FAULT_REGION] == 0 ||
        m.cov_detail[NVP_FAULT_CIRCULAR] == 0 || m.cov_watch == 0 || m.cov_fault_lane == 0 ||
        m.cov_fault_group == 0 || m.cov_prot_over_watch == 0 || m.cov_watch_lower_lane == 0 ||
        m.cov_axi_slot_wait == 0 || m.cov_write_stall == 0 || m.cov_held_clear == 0 ||
        m.cov_region_ignored == 0 || m.cov_detail_order == 0 || m.cov_squash == 0 ||
        m.cov_squash_partial == 0 || m.cov_squash_load == 0 || m.cov_squash_store == 0 ||
        m.cov_dropped == 0) begin
      m.fail("a coverage point was not reached");
    end
    if (m.errors != 0) $fatal(1, "%0d m.errors", m.errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
