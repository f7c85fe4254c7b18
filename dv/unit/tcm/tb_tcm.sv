// TCM with its AXI4 slave and core port against a byte-level memory model

module tb_tcm;
  import nvp_pkg::*;

  localparam int unsigned Banks = NVP_TCM_BANKS;
  localparam int unsigned TcmBytes = NVP_TCM_BYTES;
  localparam int unsigned CoreLow = 32'h18000;
  localparam int unsigned CoreRowLow = CoreLow / 4 / Banks;
  localparam int unsigned Rows = NVP_TCM_BANK_WORDS;
  localparam longint MaxCycles = 2_000_000;
  localparam logic [1:0] Fixed = 2'b00;
  localparam logic [1:0] Incr = 2'b01;
  localparam logic [1:0] Wrap = 2'b10;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = ~clk_i;

  // Unit under test
  logic [Banks-1:0]                    core_req = '0;
  logic [Banks-1:0]                    core_we = '0;
  logic [Banks-1:0][NVP_TCM_ROW_W-1:0] core_row = '0;
  logic [Banks-1:0][             31:0] core_wdata = '0;
  logic [Banks-1:0]                    core_gnt;
  logic [Banks-1:0]                    core_rvalid;
  logic [Banks-1:0][             31:0] core_rdata;

  logic [ 3:0] awid = '0;
  logic [31:0] awaddr = '0;
  logic [ 7:0] awlen = '0;
  logic [ 2:0] awsize = '0;
  logic [ 1:0] awburst = '0;
  logic        awlock = 1'b0;
  logic        awvalid = 1'b0;
  logic        awready;
  logic [63:0] wdata = '0;
  logic [ 7:0] wstrb = '0;
  logic        wlast = 1'b0;
  logic        wvalid = 1'b0;
  logic        wready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready = 1'b0;
  logic [ 3:0] arid = '0;
  logic [31:0] araddr = '0;
  logic [ 7:0] arlen = '0;
  logic [ 2:0] arsize = '0;
  logic [ 1:0] arburst = '0;
  logic        arlock = 1'b0;
  logic        arvalid = 1'b0;
  logic        arready;
  logic [ 3:0] rid;
  logic [63:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready = 1'b0;

  // Attributes change at random and must not matter
  logic [3:0] awcache = '0;
  logic [2:0] awprot = '0;
  logic [3:0] awqos = '0;
  logic [3:0] arcache = '0;
  logic [2:0] arprot = '0;
  logic [3:0] arqos = '0;

  nvp_tcm u_tcm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_req_i     (core_req),
      .core_we_i      (core_we),
      .core_row_i     (core_row),
      .core_wdata_i   (core_wdata),
      .core_gnt_o     (core_gnt),
      .core_rvalid_o  (core_rvalid),
      .core_rdata_o   (core_rdata),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awlock_i (awlock),
      .s_axi_awcache_i(awcache),
      .s_axi_awprot_i (awprot),
      .s_axi_awqos_i  (awqos),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_wlast_i  (wlast),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_bid_o    (bid),
      .s_axi_bresp_o  (bresp),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_arid_i   (arid),
      .s_axi_araddr_i (araddr),
      .s_axi_arlen_i  (arlen),
      .s_axi_arsize_i (arsize),
      .s_axi_arburst_i(arburst),
      .s_axi_arlock_i (arlock),
      .s_axi_arcache_i(arcache),
      .s_axi_arprot_i (arprot),
      .s_axi_arqos_i  (arqos),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_rid_o    (rid),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .s_axi_rlast_o  (rlast),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready)
  );

  // Random numbers
  longint unsigned rng_q = 64'h2545F4914F6CDD1D;

  function automatic int unsigned rnd();
    rng_q = rng_q ^ (rng_q >> 12);
    rng_q = rng_q ^ (rng_q << 25);
    rng_q = rng_q ^ (rng_q >> 27);
    return 32'((rng_q * 64'h2545F4914F6CDD1D) >> 32);
  endfunction

  function automatic int unsigned below(int unsigned n);
    return rnd() % n;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    errors++;
    if (errors >= 10) $fatal(1, "too many errors");
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: cycle limit reached");
  end

  // Memory model, one byte per entry, with a flag for bytes of known value
  logic [7:0] mem[TcmBytes];
  bit known[TcmBytes];

  // Burst as the master sees it
  typedef struct {
    logic [3:0] id;
    logic [31:0] addr;
    int len;
    int size;
    logic [1:0] burst;
    bit lock;
  } burst_t;

  // Beat address and byte lanes by the rules of the AXI4 protocol
  function automatic longint beat_addr(burst_t b, int n);
    longint bytes = longint'(1) << b.size;
    longint aligned = (longint'(b.addr) / bytes) * bytes;
    longint total = bytes * (b.len + 1);
    longint boundary = (longint'(b.addr) / total) * total;
    longint a;
    if (b.burst == Fixed) return longint'(b.addr);
    if (n == 0) return longint'(b.addr);
    if (b.burst == Incr) return aligned + n * bytes;
    a = longint'(b.addr) + n * bytes;
    if (a >= boundary + total) a -= total;
    return a;
  endfunction

  function automatic logic [7:0] beat_lanes(burst_t b, int n);
    longint a = beat_addr(b, n);
    longint bytes = longint'(1) << b.size;
    longint lower = a % 8;
    longint upper = (a / bytes) * bytes + bytes - 1 - (a / 8) * 8;
    logic [7:0] lanes = '0;
    for (longint k = lower; k <= upper; k++) lanes[k] = 1'b1;
    return lanes;
  endfunction

  function automatic bit bad_burst(burst_t b);
    if (b.size > 3 || b.burst == 2'b11) return 1'b1;
    if (b.burst == Fixed && b.len > 15) return 1'b1;
    if (b.burst == Wrap) begin
      if (!(b.len inside {1, 3, 7, 15})) return 1'b1;
      if (b.addr % (1 << b.size) != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit beat_error(burst_t b, int n);
    return bad_burst(b) || beat_addr(b, n) >= TcmBytes;
  endfunction

  // Byte range a burst may touch, for keeping reads off bytes a write is changing
  function automatic void burst_range(burst_t b, output longint low, output longint high);
    low  = beat_addr(b, 0);
    high = low + 8;
    for (int n = 0; n <= b.len; n++) begin
      longint a = (beat_addr(b, n) / 8) * 8;
      if (a < low) low = a;
      if (a + 8 > high) high = a + 8;
    end
  endfunction

  longint write_low = 0;
  longint write_high = 0;
  longint read_low = 0;
  longint read_high = 0;

  // Random burst in [low, high), or above the TCM now and then
  bit allow_errors = 1'b1;

  function automatic burst_t random_burst(longint low, longint high, int max_len);
    burst_t b;
    int kind = below(100);
    b.id = 4'(rnd());
    b.lock = chance(5);
    b.size = chance(50) ? 3 : int'(below(4));
    if (kind < 20) begin
      b.burst = Wrap;
      b.len = 1 << (1 + below(4));
      b.len = b.len - 1;
    end else if (kind < 35) begin
      b.burst = Fixed;
      b.len = int'(below(16));
    end else begin
      b.burst = Incr;
      b.len = chance(20) ? int'(below(max_len)) : int'(below(16));
    end
    begin
      longint bytes = longint'(1) << b.size;
      longint span = bytes * (b.len + 1);
      longint base;
      longint offset;
      if (b.burst == Incr && span > 4096) begin
        b.len = int'(4096 / bytes) - 1;
        span = 4096;
      end
      // A burst stays inside its 4 KiB page
      base = low + 4096 * below(int'((high - low) / 4096));
      if (b.burst == Incr) begin
        offset = below(int'(4096 - span + 1));
        if (chance(70)) offset = (offset / bytes) * bytes;
        if (offset + span > 4096) offset = 0;
      end else if (b.burst == Wrap) begin
        offset = below(4096 / int'(bytes)) * bytes;
      end else begin
        offset = below(4096 / int'(bytes)) * bytes + (chance(20) ? below(int'(bytes)) : 0);
      end
      b.addr = 32'(base + offset);
    end
    if (allow_errors && chance(8)) b.addr = b.addr + 32'(TcmBytes) * (1 + below(3));
    if (allow_errors && chance(2)) b.addr[31] = 1'b1;
    // Now and then an INCR burst that carries out of bit 31
    if (allow_errors && b.burst == Incr && b.len > 0 && chance(2)) begin
      longint span = (longint'(b.len) + 1) << b.size;
      b.addr = 32'(64'h1_0000_0000 - 1 - below(int'(span - 1)));
    end
    return b;
  endfunction

  function automatic bit overlaps(longint low_a, longint high_a, longint low_b, longint high_b);
    return low_a < high_b && low_b < high_a;
  endfunction

  // Checks of the slave's outputs at every falling edge, where nothing changes
  logic bvalid_was_waiting = 1'b0;
  logic rvalid_was_waiting = 1'b0;
  logic [5:0] b_held;
  logic [70:0] r_held;

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      if (awready || arready || wready || bvalid || rvalid) fail("AXI handshake output high in reset");
      bvalid_was_waiting <= 1'b0;
      rvalid_was_waiting <= 1'b0;
    end else begin
      if (bvalid_was_waiting && (!bvalid || {bid, bresp} != b_held)) fail("B changed before BREADY");
      if (rvalid_was_waiting && (!rvalid || {rid, rdata, rresp, rlast} != r_held)) begin
        fail("R changed before RREADY");
      end
      bvalid_was_waiting <= bvalid && !bready;
      rvalid_was_waiting <= rvalid && !rready;
      b_held <= {bid, bresp};
      r_held <= {rid, rdata, rresp, rlast};
    end
  end

  // Macro pins across the assertion of the reset. Zero-delay simulation
  // clears every flop at once, so a pin other than A_MEN that changes here
  // would change on silicon while the enables may still be high.
  localparam int unsigned Macros = nvp_tcm_pkg::NVP_TCM_MACROS;
  localparam int unsigned PinW = 2 + nvp_tcm_pkg::NVP_TCM_MACRO_W + 64;

  bit pins_sampled = 1'b0;
  int resets_checked = 0;

  always @(posedge clk_i) begin
    #1;
    pins_sampled = 1'b1;
  end

  always @(negedge rst_ni) begin
    #1;
    if (pins_sampled) resets_checked++;
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank_pins
    for (genvar m = 0; m < Macros; m++) begin : g_macro_pins
      logic [PinW-1:0] pins;
      logic [PinW-1:0] held;

      assign pins = {
        u_tcm.g_bank[b].g_macro[m].u_ram.we_i,
        u_tcm.g_bank[b].g_macro[m].u_ram.re_i,
        u_tcm.g_bank[b].g_macro[m].u_ram.addr_i,
        u_tcm.g_bank[b].g_macro[m].u_ram.wdata_i,
        u_tcm.g_bank[b].g_macro[m].u_ram.wmask_i
      };

      always @(posedge clk_i) begin
        #1;
        held = pins;
      end

      always @(negedge rst_ni) begin
        #1;
        if (pins_sampled) begin
          if (u_tcm.g_bank[b].g_macro[m].u_ram.en_i) begin
            fail($sformatf("bank %0d macro %0d enabled in reset", b, m));
          end
          if (pins !== held) begin
            fail($sformatf("bank %0d macro %0d: reset moved {we, re, addr, wdata, wmask} %h to %h",
                           b, m, held, pins));
          end
        end
      end
    end
  end

  // Handshake times for the rate measurement and the first cycle after reset
  longint r_beats = 0;
  longint w_beats = 0;
  longint first_r = 0;
  longint last_r = 0;
  longint first_w = 0;
  longint last_w = 0;

  always @(negedge clk_i) begin
    if (rst_ni && rvalid && rready) begin
      if (r_beats == 0) first_r = cycle;
      last_r = cycle;
      r_beats++;
    end
    if (rst_ni && wvalid && wready) begin
      if (w_beats == 0) first_w = cycle;
      last_w = cycle;
      w_beats++;
    end
  end

  // Open bursts: from the address handshake to the last R beat or to B. A
  // write burst lacks beats until its WLAST handshake.
  int open_reads = 0;
  int open_writes = 0;
  int lacking_writes = 0;
  int most_reads = 0;
  int most_writes = 0;
  bit record = 1'b0;
  longint w_cycles[$];
  longint r_cycles[$];

  // No ready may be high in the cycle that follows the edge at which the reset ends
  bit released = 1'b0;

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      open_reads = 0;
      open_writes = 0;
      lacking_writes = 0;
      released = 1'b0;
    end else begin
      if (!released) begin
        if (awready || arready || wready) fail("ready high in the first cycle after reset");
      end else begin
        if (arready && open_reads >= 10) fail("AR ready with ten read bursts open");
        if (!arready && open_reads <= 1) begin
          fail($sformatf("AR not ready with %0d read bursts open", open_reads));
        end
        if (awready && open_writes >= 10) fail("AW ready with ten write bursts open");
        if (awready != (lacking_writes < 2)) begin
          fail($sformatf("AW ready %0d with %0d write bursts lacking beats", awready,
                         lacking_writes));
        end
      end
      if (wready && lacking_writes == 0) fail("W ready with no write burst lacking beats");
      released = 1'b1;
      if (arvalid && arready) open_reads++;
      if (rvalid && rready && rlast) open_reads--;
      if (awvalid && awready) begin
        open_writes++;
        lacking_writes++;
      end
      if (wvalid && wready && wlast) lacking_writes--;
      if (bvalid && bready) open_writes--;
      if (open_reads > most_reads) most_reads = open_reads;
      if (open_writes > most_writes) most_writes = open_writes;
      if (record && wvalid && wready) w_cycles.push_back(cycle);
      if (record && rvalid && rready) r_cycles.push_back(cycle);
    end
  end

  // Response backpressure
  int rready_percent = 70;
  int bready_percent = 70;
  int valid_percent = 70;

  always @(posedge clk_i) begin
    #1;
    rready <= chance(rready_percent);
    bready <= chance(bready_percent);
    arcache <= 4'(rnd());
    arprot <= 3'(rnd());
    arqos <= 4'(rnd());
    awcache <= 4'(rnd());
    awprot <= 3'(rnd());
    awqos <= 4'(rnd());
  end

  // One clock: sample at the falling edge, change inputs just after the rising edge
  task automatic step(output bit taken_ar, output bit taken_aw, output bit taken_w);
    @(negedge clk_i);
    taken_ar = arvalid && arready;
    taken_aw = awvalid && awready;
    taken_w  = wvalid && wready;
    @(posedge clk_i);
    #1;
  endtask

  task automatic idle_cycles(int count);
    repeat (count) begin
      @(posedge clk_i);
      #1;
    end
  endtask

  // Write master: AW and W in parallel, then B
  int writes_done = 0;
  int write_errors_seen = 0;

  task automatic send_aw(burst_t b);
    bit ar_taken, aw_taken, w_taken;
    while (!chance(valid_percent)) idle_cycles(1);
    awid = b.id;
    awaddr = b.addr;
    awlen = 8'(b.len);
    awsize = 3'(b.size);
    awburst = b.burst;
    awlock = b.lock;
    awvalid = 1'b1;
    do step(ar_taken, aw_taken, w_taken); while (!aw_taken);
    awvalid = 1'b0;
    awaddr  = 32'(rnd());
  endtask

  task automatic send_w(burst_t b, ref logic [63:0] data[$], ref logic [7:0] strb[$]);
    bit ar_taken, aw_taken, w_taken;
    for (int n = 0; n <= b.len; n++) begin
      while (!chance(valid_percent)) idle_cycles(1);
      wdata = data[n];
      wstrb = strb[n];
      wlast = n == b.len;
      wvalid = 1'b1;
      do step(ar_taken, aw_taken, w_taken); while (!w_taken);
      wvalid = 1'b0;
      wdata  = {rnd(), rnd()};
    end
  endtask

  // Bytes of a written burst into the model, its beats from data[first] on
  function automatic void store_beats(burst_t b, int first, const ref logic [63:0] data[$],
                                      const ref logic [7:0] strb[$]);
    for (int n = 0; n <= b.len; n++) begin
      longint a = (beat_addr(b, n) / 8) * 8;
      logic [7:0] s = strb[first+n] & beat_lanes(b, n);
      if (beat_error(b, n)) continue;
      for (int k = 0; k < 8; k++) begin
        if (s[k]) begin
          mem[a+k] = data[first+n][8*k+:8];
          known[a+k] = 1'b1;
        end
      end
    end
  endfunction

  task automatic write_burst(burst_t b, bit full_strobes = 1'b0);
    logic [63:0] data[$];
    logic [7:0] strb[$];
    bit error = 1'b0;
    for (int n = 0; n <= b.len; n++) begin
      logic [7:0] lanes = beat_lanes(b, n);
      logic [7:0] s;
      data.push_back({rnd(), rnd()});
      if (full_strobes || chance(60)) s = lanes;
      else s = lanes & 8'(rnd());
      // Strobes outside the active lanes break the protocol and are ignored
      if (chance(3)) s = s | 8'(rnd());
      strb.push_back(s);
      error = error || beat_error(b, n);
    end
    burst_range(b, write_low, write_high);
    fork
      send_aw(b);
      send_w(b, data, strb);
    join
    // B
    begin
      bit seen = 1'b0;
      while (!seen) begin
        @(negedge clk_i);
        if (bvalid && bready) begin
          seen = 1'b1;
          if (bid != b.id) fail($sformatf("BID %0h, expected %0h", bid, b.id));
          if (bresp != (error ? SlvErr : Okay)) begin
            fail($sformatf("BRESP %0d for burst at %h, expected %0d", bresp, b.addr, error ? 2 : 0));
          end
        end
        @(posedge clk_i);
        #1;
      end
    end
    // The bytes are in the TCM now
    store_beats(b, 0, data, strb);
    write_low = 0;
    write_high = 0;
    writes_done++;
    if (error) write_errors_seen++;
  endtask

  // Read master
  int reads_done = 0;
  int read_errors_seen = 0;

  task automatic read_burst(burst_t b);
    burst_range(b, read_low, read_high);
    send_ar(b);
    read_beats(b);
    read_low  = 0;
    read_high = 0;
    reads_done++;
  endtask

  // R beats of one burst, each checked as it is handed over
  task automatic read_beats(burst_t b);
    for (int n = 0; n <= b.len;) begin
      @(negedge clk_i);
      if (rvalid && rready) begin
        check_read_beat(b, n);
        n++;
      end
      @(posedge clk_i);
      #1;
    end
  endtask

  function automatic void check_read_beat(burst_t b, int n);
    bit error = beat_error(b, n);
    longint a = (beat_addr(b, n) / 8) * 8;
    logic [7:0] lanes = beat_lanes(b, n);
    if (rid != b.id) fail($sformatf("RID %0h, expected %0h", rid, b.id));
    if (rlast != (n == b.len)) fail($sformatf("RLAST %0d on beat %0d of %0d", rlast, n, b.len + 1));
    if (rresp != (error ? SlvErr : Okay)) begin
      fail($sformatf("RRESP %0d on beat %0d at %h", rresp, n, beat_addr(b, n)));
    end
    if (error) begin
      read_errors_seen++;
      if (rdata != '0) fail("read data of an error beat is not zero");
      return;
    end
    for (int k = 0; k < 8; k++) begin
      if (lanes[k] && known[a+k] && rdata[8*k+:8] !== mem[a+k]) begin
        fail($sformatf("read byte %h: %h, expected %h (burst %h len %0d size %0d type %0d beat %0d)",
                       a + k, rdata[8*k+:8], mem[a+k], b.addr, b.len, b.size, b.burst, n));
      end
    end
  endfunction

  // Random streams, each kept off the bytes of the other's burst in progress
  longint axi_low = 0;
  longint axi_high = CoreLow;

  task automatic write_stream(int count, int max_len);
    repeat (count) begin
      burst_t b;
      longint low, high;
      do begin
        b = random_burst(axi_low, axi_high, max_len);
        burst_range(b, low, high);
      end while (overlaps(low, high, read_low, read_high));
      write_burst(b);
    end
  endtask

  task automatic read_stream(int count, int max_len);
    repeat (count) begin
      burst_t b;
      longint low, high;
      do begin
        b = random_burst(axi_low, axi_high, max_len);
        burst_range(b, low, high);
      end while (overlaps(low, high, write_low, write_high));
      read_burst(b);
    end
  endtask

  // Core traffic in its own region. The TCM grants in phases 0 to 2, the
  // access reaches the bank in the next cycle (phases 1 to 3) and read data
  // comes in the cycle after that.
  bit core_on = 1'b0;
  int core_percent = 50;
  int core_write_percent = 50;
  longint core_reads_checked = 0;
  logic [1:0] frame_phase = '0;
  logic [Banks-1:0] read_sent = '0;
  logic [Banks-1:0] read_pending = '0;
  logic [Banks-1:0][31:0] sent_expect;
  logic [Banks-1:0][31:0] read_expect;
  logic [Banks-1:0] sent_known;
  logic [Banks-1:0] read_known;
  logic [Banks-1:0] write_sent = '0;
  int write_word[Banks];
  logic [Banks-1:0][31:0] write_value;
  int core_row_low = CoreRowLow;
  int core_row_high = Rows;

  function automatic int word_of(int bank, int row);
    return row * Banks + bank;
  endfunction

  function automatic bit word_known(int word);
    return known[4*word] && known[4*word+1] && known[4*word+2] && known[4*word+3];
  endfunction

  function automatic logic [31:0] word_value(int word);
    return {mem[4*word+3], mem[4*word+2], mem[4*word+1], mem[4*word]};
  endfunction

  // Frame counter of the specification, from the end of reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) frame_phase <= '0;
    else frame_phase <= frame_phase + 1'b1;
  end

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      // A store still on its way to its bank is dropped by the reset
      for (int b = 0; b < Banks; b++) begin
        if (write_sent[b]) for (int k = 0; k < 4; k++) known[4*write_word[b]+k] = 1'b0;
      end
      write_sent = '0;
      read_sent = '0;
      read_pending = '0;
    end else begin
      // Data of the reads granted two cycles ago
      for (int b = 0; b < Banks; b++) begin
        if (core_rvalid[b] != read_pending[b]) fail($sformatf("bank %0d read valid %0d", b, core_rvalid[b]));
        if (read_pending[b] && read_known[b] && core_rdata[b] !== read_expect[b]) begin
          fail($sformatf("core read bank %0d: %h, expected %h", b, core_rdata[b], read_expect[b]));
        end
        if (read_pending[b] && read_known[b]) core_reads_checked++;
      end
      read_pending = read_sent;
      read_expect = sent_expect;
      read_known = sent_known;
      read_sent = '0;

      // Stores granted in the last cycle land at the edge that ends this one,
      // before any read granted now reaches its bank
      for (int b = 0; b < Banks; b++) begin
        if (write_sent[b]) begin
          {mem[4*write_word[b]+3], mem[4*write_word[b]+2], mem[4*write_word[b]+1],
           mem[4*write_word[b]]} = write_value[b];
          for (int k = 0; k < 4; k++) known[4*write_word[b]+k] = 1'b1;
        end
      end
      write_sent = '0;

      // Grants: every request but in phase 3, the cycle before the AXI slot
      if (frame_phase == 2'd3) begin
        if (core_gnt != '0) fail("core granted in the cycle before the AXI slot");
      end else if (core_gnt != core_req) begin
        fail("core grant differs from request");
      end

      for (int b = 0; b < Banks; b++) begin
        if (core_gnt[b]) begin
          int word;
          word = word_of(b, int'(core_row[b]));
          if (core_we[b]) begin
            write_sent[b] = 1'b1;
            write_word[b] = word;
            write_value[b] = core_wdata[b];
          end else begin
            read_sent[b] = 1'b1;
            sent_known[b] = word_known(word);
            sent_expect[b] = word_value(word);
          end
        end
      end
    end
  end

  always @(posedge clk_i) begin
    #1;
    if (core_on) begin
      for (int b = 0; b < Banks; b++) begin
        core_req[b] <= chance(core_percent);
        core_we[b] <= chance(core_write_percent);
        core_row[b] <= NVP_TCM_ROW_W'(core_row_low + below(core_row_high - core_row_low));
        core_wdata[b] <= rnd();
      end
    end
  end

  task automatic core_stop();
    core_on = 1'b0;
    core_req = '0;
  endtask

  // Directed cases
  task automatic fill_axi_region();
    burst_t b;
    b.id = 4'h3;
    b.len = 255;
    b.size = 3;
    b.burst = Incr;
    b.lock = 1'b0;
    for (longint a = 0; a < CoreLow; a += 2048) begin
      b.addr = 32'(a);
      write_burst(b, 1'b1);
    end
  endtask

  task automatic fill_core_region();
    core_on = 1'b1;
    core_percent = 100;
    idle_cycles(3000);
    core_percent = 50;
  endtask

  function automatic burst_t make_burst(logic [31:0] addr, int len, int size, logic [1:0] kind);
    burst_t b;
    b.id = 4'(rnd());
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.burst = kind;
    b.lock = 1'b0;
    return b;
  endfunction

  // A burst alone at full rate must take exactly one cycle per beat. The
  // FIXED byte write reports its failure under a shorter name.
  task automatic timed_burst(burst_t b, bit write, int beats, string name, string fail_name = "");
    longint cycles;
    if (write) begin
      w_beats = 0;
      write_burst(b, 1'b1);
      cycles = last_w - first_w + 1;
    end else begin
      r_beats = 0;
      read_burst(b);
      cycles = last_r - first_r + 1;
    end
    $display("%s burst: %0d beats in %0d cycles", name, beats, cycles);
    if (fail_name == "") fail_name = name;
    if (cycles != beats) begin
      fail($sformatf("%s burst took %0d cycles for %0d beats", fail_name, cycles, beats));
    end
  endtask

  task automatic burst_rate();
    burst_t b;
    int saved_valid = valid_percent;
    valid_percent = 100;
    rready_percent = 100;
    bready_percent = 100;

    // write and read alone
    timed_burst(make_burst(32'h4000, 255, 3, Incr), 1'b1, 256, "write");
    timed_burst(make_burst(32'h4000, 255, 3, Incr), 1'b0, 256, "read");

    // narrow and wrapping bursts alone
    timed_burst(make_burst(32'h5004, 255, 2, Incr), 1'b0, 256, "narrow read");
    timed_burst(make_burst(32'h6000, 15, 0, Fixed), 1'b1, 16, "FIXED byte write", "FIXED write");
    timed_burst(make_burst(32'h7001, 255, 0, Incr), 1'b1, 256, "byte write");
    b = make_burst(32'h7148, 15, 3, Wrap);
    timed_burst(b, 1'b1, 16, "WRAP write");
    timed_burst(b, 1'b0, 16, "WRAP read");
    timed_burst(make_burst(32'h7002, 15, 1, Fixed), 1'b0, 16, "FIXED read");

    // read and write together, one page apart
    r_beats = 0;
    w_beats = 0;
    fork
      write_burst(make_burst(32'h8000, 255, 3, Incr), 1'b1);
      read_burst(make_burst(32'h9000, 255, 3, Incr));
    join
    $display("read and write together: 256 beats each, read in %0d cycles, write in %0d cycles",
             last_r - first_r + 1, last_w - first_w + 1);
    if (last_r - first_r + 1 > 512 || last_w - first_w + 1 > 512) begin
      fail("a burst fell below half a beat per cycle beside the other");
    end

    valid_percent = saved_valid;
    rready_percent = 70;
    bready_percent = 70;
  endtask

  // Pipelined master: each channel runs through its list on its own, so AW
  // and AR go ahead of the data and responses of earlier bursts. The write
  // beats of every burst sit end to end in one list.
  task automatic pipelined_writes(burst_t list[$], bit full_strobes);
    logic [63:0] data[$];
    logic [7:0] strb[$];
    for (int i = 0; i < list.size(); i++) begin
      for (int n = 0; n <= list[i].len; n++) begin
        logic [7:0] lanes = beat_lanes(list[i], n);
        data.push_back({rnd(), rnd()});
        strb.push_back((full_strobes || chance(60)) ? lanes : lanes & 8'(rnd()));
      end
    end
    fork
      foreach (list[i]) send_aw(list[i]);
      begin
        int k = 0;
        foreach (list[i]) begin
          logic [63:0] d[$];
          logic [7:0] m[$];
          for (int n = 0; n <= list[i].len; n++) begin
            d.push_back(data[k+n]);
            m.push_back(strb[k+n]);
          end
          send_w(list[i], d, m);
          k += list[i].len + 1;
        end
      end
      begin
        int k = 0;
        foreach (list[i]) begin
          bit error = 1'b0;
          bit seen = 1'b0;
          for (int n = 0; n <= list[i].len; n++) error = error || beat_error(list[i], n);
          while (!seen) begin
            @(negedge clk_i);
            if (bvalid && bready) begin
              seen = 1'b1;
              if (bid != list[i].id) fail($sformatf("BID %0h, expected %0h", bid, list[i].id));
              if (bresp != (error ? SlvErr : Okay)) begin
                fail($sformatf("BRESP %0d for burst %0d at %h", bresp, i, list[i].addr));
              end
            end
            @(posedge clk_i);
            #1;
          end
          store_beats(list[i], k, data, strb);
          k += list[i].len + 1;
          writes_done++;
          if (error) write_errors_seen++;
        end
      end
    join
  endtask

  task automatic send_ar(burst_t b);
    bit ar_taken, aw_taken, w_taken;
    while (!chance(valid_percent)) idle_cycles(1);
    arid = b.id;
    araddr = b.addr;
    arlen = 8'(b.len);
    arsize = 3'(b.size);
    arburst = b.burst;
    arlock = b.lock;
    arvalid = 1'b1;
    do step(ar_taken, aw_taken, w_taken); while (!ar_taken);
    arvalid = 1'b0;
    araddr  = 32'(rnd());
  endtask

  task automatic pipelined_reads(burst_t list[$]);
    fork
      foreach (list[i]) send_ar(list[i]);
      foreach (list[i]) begin
        read_beats(list[i]);
        reads_done++;
      end
    join
  endtask

  // Widest gap between handshakes from beat `from` on
  function automatic longint widest_gap(longint cycles[$], int from);
    longint widest = 0;
    for (int n = (from > 1 ? from : 1); n < cycles.size(); n++) begin
      if (cycles[n] - cycles[n-1] > widest) widest = cycles[n] - cycles[n-1];
    end
    return widest;
  endfunction

  // Bursts of 1, 2, 4 and 16 beats back to back at consecutive addresses, in
  // every size, with every valid and ready held high
  task automatic back_to_back_rate();
    int lengths[4] = '{1, 2, 4, 16};
    valid_percent = 100;
    rready_percent = 100;
    bready_percent = 100;
    foreach (lengths[l]) begin
      for (int size = 0; size <= 3; size++) begin
        for (int write = 1; write >= 0; write--) begin
          burst_t list[$];
          longint span;
          longint gap;
          int beats = 0;
          logic [31:0] addr = 32'h0E000 + 32'(l * 32'h400);
          while (beats < 128) begin
            burst_t b = make_burst(addr, lengths[l] - 1, size, Incr);
            list.push_back(b);
            addr += 32'(lengths[l] << size);
            beats += lengths[l];
          end
          w_cycles.delete();
          r_cycles.delete();
          record = 1'b1;
          if (write != 0) pipelined_writes(list, 1'b1);
          else pipelined_reads(list);
          record = 1'b0;
          if (write != 0) begin
            span = w_cycles[$] - w_cycles[0] + 1;
            gap = widest_gap(w_cycles, 4);
          end else begin
            span = r_cycles[$] - r_cycles[0] + 1;
            gap = widest_gap(r_cycles, 4);
          end
          $display("back to back %s, %0d bursts of %0d beats of %0d bytes: %0d beats in %0d cycles, widest gap %0d after beat 4",
                   write != 0 ? "writes" : "reads", list.size(), lengths[l], 1 << size, beats,
                   span, gap);
          if (gap > 1) fail("back-to-back bursts below one beat per cycle");
        end
      end
    end
    $display("most bursts open: %0d reads, %0d writes", most_reads, most_writes);
    if (most_reads < 8 || most_writes < 4) fail("too few bursts open for back-to-back bursts");
    valid_percent = 70;
    rready_percent = 70;
    bready_percent = 70;
  endtask

  // Random pipelined bursts with gaps and backpressure, reads and writes in
  // two separate pages of 4 KiB regions that swap from round to round
  task automatic pipelined_random(int rounds);
    for (int r = 0; r < rounds; r++) begin
      burst_t writes[$];
      burst_t reads[$];
      longint low = (r % 2 == 0) ? 0 : 32'h8000;
      longint high = (r % 2 == 0) ? 32'h8000 : CoreLow;
      int count = 4 + int'(below(12));
      bit single = chance(25);
      valid_percent = chance(50) ? 100 : 50 + int'(below(50));
      rready_percent = chance(30) ? 100 : 20 + int'(below(80));
      bready_percent = chance(30) ? 100 : 5 + int'(below(95));
      repeat (count) begin
        burst_t w = random_burst(low, high, chance(30) ? 256 : 8);
        burst_t b = random_burst(high == CoreLow ? 0 : 32'h8000,
                                 high == CoreLow ? 32'h8000 : CoreLow, chance(30) ? 256 : 8);
        // Single beats fill the ring with as many bursts as it has entries
        if (single) begin
          w.burst = Incr;
          w.len = 0;
          b.burst = Incr;
          b.len = 0;
        end
        writes.push_back(w);
        reads.push_back(b);
      end
      fork
        pipelined_writes(writes, 1'b0);
        pipelined_reads(reads);
      join
    end
    valid_percent = 70;
    rready_percent = 70;
    bready_percent = 70;
  endtask

  // Narrow WRAP writes that come back to their first word while a full-rate
  // read keeps the banks busy, so that the first and the last entry of a
  // burst can wait for the same plan
  task automatic narrow_wrap_return();
    valid_percent = 100;
    rready_percent = 100;
    bready_percent = 100;
    fork
      repeat (3) read_burst(make_burst(32'h0A000, 255, 3, Incr));
      for (int k = 0; k < 60; k++) begin
        int size = int'(below(2));
        int len = chance(50) ? 7 : 15;
        longint window = (longint'(len) + 1) << size;
        logic [31:0] addr = 32'(32'h3000 + window * below(32) + (1 << size) * (1 + below(3)));
        write_burst(make_burst(addr, len, size, Wrap));
        idle_cycles(int'(below(4)));
      end
    join
    valid_percent = 70;
    rready_percent = 70;
    bready_percent = 70;
  endtask

  task automatic error_bursts();
    burst_t b;
    // Beat by beat across the end of the TCM
    b = make_burst(32'h1FFF0, 3, 3, Incr);
    write_burst(b, 1'b1);
    read_burst(b);
    // Bursts the slave refuses as a whole
    write_burst(make_burst(32'h2000, 3, 4, Incr));
    read_burst(make_burst(32'h2000, 3, 4, Incr));
    write_burst(make_burst(32'h2100, 3, 3, 2'b11));
    read_burst(make_burst(32'h2100, 3, 3, 2'b11));
    write_burst(make_burst(32'h2200, 2, 3, Wrap));
    read_burst(make_burst(32'h2200, 2, 3, Wrap));
    write_burst(make_burst(32'h2304, 3, 3, Wrap));
    read_burst(make_burst(32'h2304, 3, 3, Wrap));
    write_burst(make_burst(32'h2380, 16, 2, Fixed));
    read_burst(make_burst(32'h2380, 255, 3, Fixed));
    // INCR bursts that carry out of bit 31 refuse every beat from the carry
    // on. The reads of the bottom of the TCM below show that nothing landed.
    write_burst(make_burst(32'hFFFFFFF8, 1, 3, Incr), 1'b1);
    read_burst(make_burst(32'hFFFFFFF8, 1, 3, Incr));
    write_burst(make_burst(32'hFFFFFFF8, 3, 2, Incr), 1'b1);
    read_burst(make_burst(32'hFFFFFFF8, 3, 2, Incr));
    write_burst(make_burst(32'hFFFFFFFA, 15, 0, Incr), 1'b1);
    read_burst(make_burst(32'hFFFFFFFA, 15, 0, Incr));
    write_burst(make_burst(32'hFFFFFC00, 255, 3, Incr), 1'b1);
    read_burst(make_burst(32'hFFFFFC03, 255, 3, Incr));
    read_burst(make_burst(32'h00000000, 127, 3, Incr));
    // Exclusive access is served as a normal one
    b = make_burst(32'h2400, 7, 3, Incr);
    b.lock = 1'b1;
    write_burst(b, 1'b1);
    read_burst(b);
    // The words behind the refused bursts still read back as the model has them
    read_burst(make_burst(32'h2000, 63, 3, Incr));
  endtask

  // A core write and an AXI write with strobes to one word land whole, in
  // either order
  task automatic same_word_race();
    int word = int'(CoreLow / 4) + 5 * Banks + 3;
    int bank = word % Banks;
    int row = word / Banks;
    int half = word % 2;
    logic [31:0] core_value;
    logic [31:0] after;
    logic [31:0] axi_last;
    burst_t b;
    logic [63:0] data[$];
    logic [7:0] strb[$];
    core_stop();
    idle_cycles(4);
    core_value = rnd();
    b = make_burst(32'(4 * word), 0, 2, Incr);
    data.push_back({rnd(), rnd()});
    strb.push_back(beat_lanes(b, 0) & 8'hA5);
    fork
      begin
        core_req[bank] = 1'b1;
        core_we[bank] = 1'b1;
        core_row[bank] = NVP_TCM_ROW_W'(row);
        core_wdata[bank] = core_value;
        @(negedge clk_i);
        while (!core_gnt[bank]) @(negedge clk_i);
        @(posedge clk_i);
        #1;
        core_req = '0;
      end
      begin
        fork
          send_aw(b);
          send_w(b, data, strb);
        join
        while (!(bvalid && bready)) @(negedge clk_i);
        @(posedge clk_i);
        #1;
      end
    join
    idle_cycles(2);

    // Read the word back through the core port, past the model's check
    for (int k = 0; k < 4; k++) known[4*word+k] = 1'b0;
    core_req[bank] = 1'b1;
    core_we[bank] = 1'b0;
    core_row[bank] = NVP_TCM_ROW_W'(row);
    @(negedge clk_i);
    while (!core_gnt[bank]) @(negedge clk_i);
    @(posedge clk_i);
    #1;
    core_req = '0;
    @(negedge clk_i);
    if (core_rvalid[bank]) fail("core read data one cycle after its grant");
    @(negedge clk_i);
    if (!core_rvalid[bank]) fail("core read data missing two cycles after its grant");
    after = core_rdata[bank];
    @(posedge clk_i);
    #1;
    axi_last = core_value;
    for (int k = 0; k < 4; k++) begin
      if (strb[0][4*half+k]) axi_last[8*k+:8] = data[0][32*half+8*k+:8];
    end
    $display("same word: core %h, AXI on top %h, read %h", core_value, axi_last, after);
    if (after !== axi_last && after !== core_value) begin
      fail($sformatf("word written by core and AXI reads %h, expected %h or %h", after, axi_last,
                     core_value));
    end
    {mem[4*word+3], mem[4*word+2], mem[4*word+1], mem[4*word]} = after;
    for (int k = 0; k < 4; k++) known[4*word+k] = 1'b1;
  endtask

  // Reset of the unit alone in the middle of a read and a write burst, each
  // with one more accepted behind it. None of them may answer after the reset.
  task automatic reset_mid_burst();
    burst_t writes[$];
    burst_t reads[$];
    longint low, high;
    bit ar_taken, aw_taken, w_taken;
    valid_percent = 100;
    for (int k = 0; k < 3; k++) begin
      writes.push_back(make_burst(32'(32'h0C000 + k * 32'h800), 255, 3, Incr));
      reads.push_back(make_burst(32'(32'h0A000 + k * 32'h800), 255, 3, Incr));
    end
    fork
      pipelined_writes(writes, 1'b1);
      pipelined_reads(reads);
      begin
        idle_cycles(40 + below(40));
        #2;
        rst_ni = 1'b0;
      end
    join_any
    disable fork;
    if (open_reads < 2 || open_writes < 2) fail("reset came with fewer than two bursts open");
    // Bytes of the interrupted writes may or may not have landed
    foreach (writes[k]) begin
      burst_range(writes[k], low, high);
      for (longint a = low; a < high; a++) known[a] = 1'b0;
    end
    write_low = 0;
    write_high = 0;
    read_low = 0;
    read_high = 0;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    idle_cycles(3);

    // Address and data valid wait through reset
    arid = 4'h9;
    araddr = 32'h0B000;
    arlen = 8'd7;
    arsize = 3'd3;
    arburst = Incr;
    arlock = 1'b0;
    arvalid = 1'b1;
    awid = 4'h6;
    awaddr = 32'h0B800;
    awlen = 8'd0;
    awsize = 3'd3;
    awburst = Incr;
    awlock = 1'b0;
    awvalid = 1'b1;
    wdata = 64'h0123_4567_89AB_CDEF;
    wstrb = 8'hFF;
    wlast = 1'b1;
    wvalid = 1'b1;
    idle_cycles(2);

    // The reset ends at this edge. The ready flops set at the next one, and
    // AW and AR complete at the one after, W at the edge after its AW.
    rst_ni = 1'b1;
    step(ar_taken, aw_taken, w_taken);
    if (ar_taken || aw_taken || w_taken) fail("handshake at the first edge after reset");
    step(ar_taken, aw_taken, w_taken);
    if (!ar_taken) fail("AR not taken at the second edge after reset");
    if (!aw_taken) fail("AW not taken at the second edge after reset");
    if (w_taken) fail("W taken at the edge of its AW handshake");
    arvalid = 1'b0;
    awvalid = 1'b0;
    begin
      burst_t first_read = make_burst(32'h0B000, 7, 3, Incr);
      first_read.id = 4'h9;
      fork
        begin
          step(ar_taken, aw_taken, w_taken);
          if (!w_taken) fail("W not taken at the edge after its AW handshake");
          while (!w_taken) step(ar_taken, aw_taken, w_taken);
          wvalid = 1'b0;
          while (!(bvalid && bready)) @(negedge clk_i);
          if (bid != 4'h6 || bresp != Okay) fail("write after reset answered wrongly");
          @(posedge clk_i);
          #1;
        end
        for (int n = 0; n <= 7;) begin
          @(negedge clk_i);
          if (rvalid && rready) begin
            check_read_beat(first_read, n);
            n++;
          end
          @(posedge clk_i);
          #1;
        end
      join
    end
    for (int k = 0; k < 8; k++) begin
      mem[32'h0B800+k] = wdata[8*k+:8];
      known[32'h0B800+k] = 1'b1;
    end
    valid_percent = 70;
  endtask

  // Sequence
  initial begin
    for (int a = 0; a < TcmBytes; a++) known[a] = 1'b0;
    // The reset falls here from the 1 it starts with, so that the flops see a
    // reset edge before the first clock, as they clear at power-up without one
    rst_ni = 1'b0;
    idle_cycles(3);
    rst_ni = 1'b1;
    idle_cycles(1);

    allow_errors = 1'b0;
    fill_axi_region();
    fill_core_region();
    $display("filled at cycle %0d", cycle);

    burst_rate();
    back_to_back_rate();
    $display("rates measured at cycle %0d", cycle);

    allow_errors = 1'b1;
    fork
      write_stream(1500, 256);
      read_stream(1500, 256);
    join
    $display("random streams done at cycle %0d: %0d writes, %0d reads", cycle, writes_done, reads_done);

    pipelined_random(60);
    $display("pipelined bursts done at cycle %0d: %0d writes, %0d reads, at most %0d and %0d open",
             cycle, writes_done, reads_done, most_writes, most_reads);
    if (most_reads < 10 || most_writes < 10) fail("the limit of ten open bursts was not reached");

    narrow_wrap_return();
    error_bursts();
    same_word_race();
    core_on = 1'b1;
    reset_mid_burst();
    $display("reset case done at cycle %0d", cycle);

    // Each side reads what the other wrote
    core_stop();
    idle_cycles(8);
    allow_errors = 1'b0;
    axi_low = CoreLow;
    axi_high = TcmBytes;
    read_stream(100, 256);
    axi_low = 0;
    axi_high = CoreLow;
    core_row_low = 0;
    core_row_high = CoreRowLow;
    core_percent = 30;
    core_write_percent = 0;
    core_on = 1'b1;
    read_stream(100, 64);
    idle_cycles(1000);
    core_stop();
    idle_cycles(8);

    $display("%0d writes (%0d with errors), %0d reads, %0d error beats read, %0d core reads checked",
             writes_done, write_errors_seen, reads_done, read_errors_seen, core_reads_checked);
    if (write_errors_seen == 0 || read_errors_seen == 0) fail("no error responses exercised");
    if (resets_checked == 0) fail("no reset in mid-traffic checked at the macro pins");
    if (core_reads_checked < 1000) fail("too few core reads checked");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
