// Top-level cases of the AXI4 slave, and the kernels measured by the counters under AXI writes
#include <algorithm>
#include <cstdio>
#include <iterator>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_top.h"
#include "nvp_regs.h"
#include "programs.h"
#include "top_axi.h"
#include "top_cases.h"

namespace {

using axi::Burst;
using axi::Channels;
using axi::Master;
using axi::Mix;

constexpr double kClockHz = 64e6;
constexpr double kDmaTargetBytesPerSecond = 100e6;
// Paced a little above the target, so that the average over the window stays above it
constexpr double kPacedBytesPerCycle = 105e6 / kClockHz;
constexpr double kPacedBurstCredit = 256;
constexpr uint64_t kDrainLimit = 200'000;
constexpr uint64_t kTrafficLimit = 2'000'000;
constexpr int kRandomBursts = 1200;
constexpr int kResets = 10;

// Every beat of a burst alone after the first few must follow in the next cycle
constexpr size_t kSteadyBeat = 4;
// Together, a read and a write burst each average a beat every two cycles or better from here on
constexpr size_t kSharedSteadyBeat = 8;

std::string stats_text(const axi::Stats& stats) {
  char text[320];
  std::snprintf(text, sizeof text,
                "%llu write and %llu read bursts, %llu and %llu beats, %llu refused beats, "
                "%llu SLVERR responses, %llu exclusive, %llu read bytes compared exactly, %llu "
                "beside a write in flight, %llu unknown",
                static_cast<unsigned long long>(stats.write_bursts),
                static_cast<unsigned long long>(stats.read_bursts),
                static_cast<unsigned long long>(stats.write_beats),
                static_cast<unsigned long long>(stats.read_beats),
                static_cast<unsigned long long>(stats.refused_beats),
                static_cast<unsigned long long>(stats.error_responses),
                static_cast<unsigned long long>(stats.exclusive),
                static_cast<unsigned long long>(stats.bytes_checked),
                static_cast<unsigned long long>(stats.bytes_either),
                static_cast<unsigned long long>(stats.bytes_unknown));
  return text;
}

// Seeded contents for the whole TCM, known to the master
bool fill_tcm(TopBench& bench, Master& master) {
  if (!bench.backdoor_ready()) return false;
  for (uint32_t word = 0; word < nvp::kTcmWords; word++) bench.tcm_write(word, bench.rng()());
  master.learn_backdoor(0, axi::kTcmBytes);
  return true;
}

// Random bursts until count of each direction have been drawn
void random_source(Master& master, std::mt19937& random, const Mix& mix, int count) {
  auto draw = [&random, mix](bool write, int& left, Burst& burst) {
    if (left <= 0) return false;
    left--;
    const bool refused = mix.error_percent > 0 && int(random() % 100) < mix.error_percent;
    burst = refused ? axi::refused_burst(random, write, mix)
                    : axi::random_burst(random, write, mix);
    return true;
  };
  auto writes = std::make_shared<int>(count);
  auto reads = std::make_shared<int>(count);
  master.set_writes([draw, writes](Burst& burst) { return draw(true, *writes, burst); });
  master.set_reads([draw, reads](Burst& burst) { return draw(false, *reads, burst); });
}

// Drain, read the DMA region back and compare the whole TCM
bool finish_traffic(TopBench& bench, Master& master) {
  if (!master.finish(kTrafficLimit)) return false;
  if (!master.read_back(axi::kDmaBase, axi::kDmaLimit, kDrainLimit)) return false;
  master.compare_backdoor(0, axi::kTcmBytes);
  return bench.failures() == 0;
}

// Random traffic alone, every response checked against the memory model
bool random_traffic(TopBench& bench, const Options& options, const Channels& channels,
                    const Mix& mix) {
  start(bench);
  Master master(bench, bench.rng()());
  master.set_channels(channels);
  if (!fill_tcm(bench, master)) return false;

  std::mt19937 random(bench.rng()());
  random_source(master, random, mix, kRandomBursts);
  const uint64_t first = bench.cycle();
  const bool passed = finish_traffic(bench, master);
  note(bench, options,
       options.test + ": " + stats_text(master.stats()) + ", " +
           std::to_string(bench.cycle() - first) + " cycles");
  return passed;
}

// Cycles of one channel's handshakes from a cycle on
std::vector<uint64_t> handshakes(const Master& master, char channel, uint64_t from) {
  std::vector<uint64_t> cycles;
  for (const axi::Handshake& handshake : master.log()) {
    if (handshake.channel == channel && handshake.cycle >= from) cycles.push_back(handshake.cycle);
  }
  return cycles;
}

uint64_t widest_gap(const std::vector<uint64_t>& cycles, size_t from) {
  uint64_t widest = 0;
  for (size_t n = std::max<size_t>(from, 1); n < cycles.size(); n++) {
    widest = std::max(widest, cycles[n] - cycles[n - 1]);
  }
  return widest;
}

// One burst at a time with every valid and ready held high, at one beat per cycle
bool rates(TopBench& bench, const Options& options) {
  start(bench);
  Master master(bench, bench.rng()());
  if (!fill_tcm(bench, master)) return false;
  std::mt19937 random(bench.rng()());

  struct Shape {
    uint32_t type;
    uint32_t beats;
  };
  const Shape shapes[] = {{axi::kIncr, 256}, {axi::kFixed, 16}, {axi::kWrap, 16}};
  static const char* names[] = {"FIXED", "INCR", "WRAP"};
  uint64_t worst_alone = 0;
  for (const Shape& shape : shapes) {
    for (uint32_t size = 0; size <= 3; size++) {
      for (bool write : {true, false}) {
        Burst burst;
        burst.write = write;
        burst.type = shape.type;
        burst.size = size;
        burst.len = shape.beats - 1;
        burst.addr = axi::kDmaBase + 0x1000 * (random() % 7);
        if (write) axi::fill_data(random, burst, 0);
        const uint64_t from = bench.cycle();
        master.add(burst);
        if (!master.drain(kDrainLimit)) return false;

        const std::vector<uint64_t> beats = handshakes(master, write ? 'W' : 'D', from);
        const uint64_t gap = widest_gap(beats, kSteadyBeat);
        worst_alone = std::max(worst_alone, gap);
        const uint64_t span = beats.empty() ? 0 : beats.back() - beats.front() + 1;
        std::printf("%s %s of %u beats of %u bytes: %zu beats in %llu cycles\n",
                    write ? "write" : "read", names[shape.type], shape.beats, 1u << size,
                    beats.size(), static_cast<unsigned long long>(span));
        if (beats.size() != shape.beats || gap > 1) {
          bench.fail("AXI: " + axi::describe(burst) + " alone took " + std::to_string(span) +
                     " cycles for " + std::to_string(beats.size()) + " beats, widest gap " +
                     std::to_string(gap) + " after beat " + std::to_string(kSteadyBeat));
        }
      }
    }
  }

  // Bursts of 1, 2, 4 and 16 beats back to back at consecutive addresses, as a DMA engine
  // sends them, with each address offered as soon as the one before is taken
  uint64_t worst_back_to_back = 0;
  std::string back_to_back;
  for (uint32_t beats_per_burst : {1u, 2u, 4u, 16u}) {
    for (uint32_t size = 0; size <= 3; size++) {
      for (bool write : {true, false}) {
        constexpr uint32_t kBeats = 128;
        const uint64_t from = bench.cycle();
        uint32_t addr = axi::kDmaBase + 0x1000 * (random() % 7);
        for (uint32_t beat = 0; beat < kBeats; beat += beats_per_burst) {
          Burst burst;
          burst.write = write;
          burst.id = random() % 16;
          burst.size = size;
          burst.len = beats_per_burst - 1;
          burst.addr = addr;
          if (write) axi::fill_data(random, burst, 0);
          master.add(burst);
          addr += beats_per_burst << size;
        }
        if (!master.drain(kDrainLimit)) return false;

        const std::vector<uint64_t> beats = handshakes(master, write ? 'W' : 'D', from);
        const uint64_t gap = widest_gap(beats, kSteadyBeat);
        worst_back_to_back = std::max(worst_back_to_back, gap);
        const uint64_t span = beats.empty() ? 0 : beats.back() - beats.front() + 1;
        std::printf("%s back to back, %u bursts of %u beats of %u bytes: %zu beats in %llu cycles, "
                    "widest gap %llu after beat %zu\n",
                    write ? "writes" : "reads", kBeats / beats_per_burst, beats_per_burst,
                    1u << size, beats.size(), static_cast<unsigned long long>(span),
                    static_cast<unsigned long long>(gap), kSteadyBeat);
        if (size == 3) {
          back_to_back += std::string(back_to_back.empty() ? "" : ", ") +
                          (write ? "W " : "R ") + std::to_string(beats_per_burst) + ": " +
                          std::to_string(span);
        }
        if (beats.size() != kBeats || gap > 1) {
          bench.fail("AXI: back-to-back " + std::string(write ? "write" : "read") + " bursts of " +
                     std::to_string(beats_per_burst) + " beats of " + std::to_string(1u << size) +
                     " bytes took " + std::to_string(span) + " cycles for " +
                     std::to_string(beats.size()) + " beats, widest gap " + std::to_string(gap) +
                     " after beat " + std::to_string(kSteadyBeat));
        }
      }
    }
  }

  // A read and a write burst in progress together, on the same banks
  Burst write;
  write.write = true;
  write.addr = axi::kDmaBase;
  write.len = 255;
  axi::fill_data(random, write, 0);
  Burst read;
  read.addr = axi::kDmaBase + 0x1000;
  read.len = 255;
  const uint64_t from = bench.cycle();
  master.add(write);
  master.add(read);
  if (!master.drain(kDrainLimit)) return false;
  const std::vector<uint64_t> write_beats = handshakes(master, 'W', from);
  const std::vector<uint64_t> read_beats = handshakes(master, 'D', from);
  if (write_beats.size() != 256 || read_beats.size() != 256) {
    bench.fail("AXI: read and write bursts together gave " + std::to_string(write_beats.size()) +
               " W and " + std::to_string(read_beats.size()) + " R beats of 256");
    return false;
  }
  const uint64_t write_gap = widest_gap(write_beats, kSharedSteadyBeat);
  const uint64_t read_gap = widest_gap(read_beats, kSharedSteadyBeat);
  const uint64_t write_span = write_beats.back() - write_beats[kSharedSteadyBeat];
  const uint64_t read_span = read_beats.back() - read_beats[kSharedSteadyBeat];
  const uint64_t steady_beats = 255 - kSharedSteadyBeat;
  std::printf("read and write together: W beats %zu to 255 in %llu cycles (widest gap %llu), "
              "R beats in %llu cycles (widest gap %llu)\n",
              kSharedSteadyBeat, static_cast<unsigned long long>(write_span),
              static_cast<unsigned long long>(write_gap),
              static_cast<unsigned long long>(read_span),
              static_cast<unsigned long long>(read_gap));
  if (write_span > 2 * steady_beats || read_span > 2 * steady_beats) {
    bench.fail("AXI: read and write bursts together took " + std::to_string(write_span) +
               " (W) and " + std::to_string(read_span) + " (R) cycles for " +
               std::to_string(steady_beats) + " beats, at most two cycles a beat allowed");
  }
  master.compare_backdoor(0, axi::kTcmBytes);

  char line[640];
  std::snprintf(line, sizeof line,
                "%s: bursts alone (INCR of 256 beats, FIXED and WRAP of 16, every size, read and "
                "write) widest gap %llu cycle after beat %zu; back-to-back bursts of 1, 2, 4 and "
                "16 beats in every size widest gap %llu, 128 beats of 8 bytes in cycles (%s), at "
                "most %llu reads and %llu writes open; a read and a write of 256 beats together "
                "moved beats %zu to 255 in %llu (W) and %llu (R) cycles",
                options.test.c_str(), static_cast<unsigned long long>(worst_alone), kSteadyBeat,
                static_cast<unsigned long long>(worst_back_to_back), back_to_back.c_str(),
                static_cast<unsigned long long>(master.stats().most_reads_open),
                static_cast<unsigned long long>(master.stats().most_writes_open),
                kSharedSteadyBeat, static_cast<unsigned long long>(write_span),
                static_cast<unsigned long long>(read_span));
  note(bench, options, line);
  return bench.failures() == 0;
}

// The same bursts with and without cache, protection, QoS and lock attributes, from the same
// reset and with the same gaps, must give every handshake in the same cycle
bool attributes(TopBench& bench, const Options& options) {
  const uint32_t traffic_seed = bench.rng()();
  const uint32_t gap_seed = bench.rng()();
  Mix mix;
  mix.lock_percent = 0;
  std::vector<Burst> bursts;
  std::mt19937 random(traffic_seed);
  for (int n = 0; n < 60; n++) bursts.push_back(axi::random_burst(random, n % 2 == 0, mix));

  std::vector<std::vector<axi::Handshake>> logs;
  for (bool with_attributes : {false, true}) {
    start(bench);
    const uint64_t origin = bench.cycle();
    Master master(bench, gap_seed);
    master.set_channels(Channels{20, 20, 20, 20, 20});
    if (!fill_tcm(bench, master)) return false;
    for (Burst burst : bursts) {
      burst.cache = with_attributes ? random() % 16 : 0;
      burst.prot = with_attributes ? random() % 8 : 0;
      burst.qos = with_attributes ? random() % 16 : 0;
      burst.lock = with_attributes && random() % 2;
      master.add(burst);
    }
    if (!master.drain(kDrainLimit)) return false;
    master.compare_backdoor(0, axi::kTcmBytes);
    std::vector<axi::Handshake> log = master.log();
    for (axi::Handshake& handshake : log) handshake.cycle -= origin;
    logs.push_back(log);
  }

  size_t differ = logs[0].size() == logs[1].size() ? logs[0].size() : 0;
  for (size_t n = 0; n < std::min(logs[0].size(), logs[1].size()); n++) {
    if (logs[0][n].cycle != logs[1][n].cycle || logs[0][n].channel != logs[1][n].channel) {
      differ = n;
      break;
    }
  }
  if (differ != logs[0].size() || logs[0].size() != logs[1].size()) {
    bench.fail("AXI: handshake " + std::to_string(differ) +
               " moved when the attributes and lock were set");
  }
  note(bench, options,
       options.test + ": " + std::to_string(logs[0].size()) +
           " handshakes of 60 bursts in the same cycles with and without attributes and lock");
  return bench.failures() == 0;
}

// Bursts the specification refuses, one at a time and then among random traffic
bool errors(TopBench& bench, const Options& options) {
  start(bench);
  Master master(bench, bench.rng()());
  master.set_channels(Channels{10, 10, 10, 20, 20});
  if (!fill_tcm(bench, master)) return false;
  std::mt19937 random(bench.rng()());

  struct Directed {
    uint32_t addr;
    uint32_t len;
    uint32_t size;
    uint32_t type;
    bool lock;
  };
  const Directed directed[] = {
      {0x00020000, 15, 3, axi::kIncr, false},    // first word above the TCM
      {0x00038000, 15, 3, axi::kIncr, false},    // 0x18000 with bit 17 set
      {0x80018000, 7, 2, axi::kIncr, false},     // 0x18000 with bit 31 set
      {0xFFFFF800, 255, 3, axi::kIncr, false},   // the top of the address space
      {0x00020000, 3, 3, axi::kFixed, false},
      {0x00020010, 3, 3, axi::kWrap, false},
      {0x0001FFC0, 15, 3, axi::kIncr, false},    // eight beats served, eight refused
      {0x0001FFFA, 7, 1, axi::kIncr, false},     // unaligned INCR across 0x20000
      {0x00018000, 3, 4, axi::kIncr, false},     // 16-byte beats
      {0x00018100, 0, 7, axi::kFixed, false},    // 128-byte beats
      {0x00018200, 3, 3, axi::kReservedType, false},
      {0x00018300, 2, 3, axi::kWrap, false},     // WRAP of 3 beats
      {0x00018400, 31, 2, axi::kWrap, false},    // WRAP of 32 beats
      {0x00018480, 0, 3, axi::kWrap, false},     // WRAP of 1 beat
      {0x00018504, 3, 3, axi::kWrap, false},     // WRAP off its size
      {0x00018601, 7, 1, axi::kWrap, false},
      {0x00018700, 3, 3, axi::kIncr, true},      // exclusive, served as normal
      {0x00018803, 5, 2, axi::kIncr, true},
  };
  for (const Directed& shape : directed) {
    for (bool write : {true, false}) {
      Burst burst;
      burst.write = write;
      burst.id = random() % 16;
      burst.addr = shape.addr;
      burst.len = shape.len;
      burst.size = shape.size;
      burst.type = shape.type;
      burst.lock = shape.lock;
      if (write) axi::fill_data(random, burst, 50);
      master.add(burst);
      if (!master.drain(kDrainLimit)) return false;
    }
  }
  master.compare_backdoor(0, axi::kTcmBytes);
  const axi::Stats directed_stats = master.stats();

  Mix mix;
  mix.error_percent = 25;
  random_source(master, random, mix, kRandomBursts / 2);
  const bool passed = finish_traffic(bench, master);
  note(bench, options,
       options.test + ": " + std::to_string(std::size(directed)) +
           " directed shapes written and read, then random traffic with a quarter refused; " +
           stats_text(master.stats()) + " (" + std::to_string(directed_stats.refused_beats) +
           " refused beats in the directed part)");
  return passed;
}

// INCR bursts whose address carries out of 32 bits. Every beat from the carry on is refused,
// and the bottom of the TCM, where a dropped carry would land, is read back unchanged.
bool incr_carry(TopBench& bench, const Options& options) {
  start(bench);
  Master master(bench, bench.rng()());
  master.set_channels(Channels{10, 10, 10, 20, 20});
  if (!fill_tcm(bench, master)) return false;
  std::mt19937 random(bench.rng()());

  struct Shape {
    uint32_t addr;
    uint32_t len;
    uint32_t size;
  };
  const Shape shapes[] = {
      {0xFFFFFFF8, 3, 3},    // one beat before the carry
      {0xFFFFFFF0, 15, 3},
      {0xFFFFF808, 255, 3},  // the last beat carries
      {0xFFFFFF00, 255, 3},  // 224 beats after the carry
      {0xFFFFFFFD, 7, 2},    // unaligned, carries at the second beat
      {0xFFFFFFFE, 9, 0},
      {0xFFFFFFFA, 5, 1},
      {0xFFFFFFFF, 15, 3},
  };
  uint64_t carried = 0;
  for (const Shape& shape : shapes) {
    for (bool write : {true, false}) {
      Burst burst;
      burst.write = write;
      burst.id = random() % 16;
      burst.addr = shape.addr;
      burst.len = shape.len;
      burst.size = shape.size;
      if (write) axi::fill_data(random, burst, 0);
      for (const axi::Beat& beat : axi::beats_of(burst)) {
        if (beat.served) {
          bench.fail("AXI: the beat model serves a beat of " + axi::describe(burst) +
                     ", which lies above the TCM or after the carry");
        }
        carried += beat.addr < shape.addr;
      }
      master.add(burst);
      if (!master.drain(kDrainLimit)) return false;
    }
  }

  const uint64_t checked = master.stats().bytes_checked;
  if (!master.read_back(0, axi::kPageBytes, kDrainLimit)) return false;
  if (master.stats().bytes_checked - checked != axi::kPageBytes) {
    bench.fail("AXI: read-back of the bottom page compared " +
               std::to_string(master.stats().bytes_checked - checked) + " bytes");
  }
  master.compare_backdoor(0, axi::kTcmBytes);
  note(bench, options,
       options.test + ": " + std::to_string(std::size(shapes)) +
           " INCR bursts across 2^32 written and read, " + std::to_string(carried) +
           " beats after the carry; " + stats_text(master.stats()));
  return bench.failures() == 0;
}

// Reset of the unit and the master together with a read and a write burst in progress. The
// master holds a new AW, W and AR through the reset, and a command and an APB read are held
// beside them.
bool reset_mid_burst(TopBench& bench, const Options& options) {
  start(bench);
  Master master(bench, bench.rng()());
  const Channels channels{10, 20, 10, 30, 30};
  master.set_channels(channels);
  if (!fill_tcm(bench, master)) return false;
  std::mt19937 random(bench.rng()());
  Mix mix;
  mix.long_percent = 30;
  random_source(master, random, mix, 100000);

  int both = 0;
  bool passed = true;
  for (int round = 0; round < kResets; round++) {
    for (uint32_t count = 100 + random() % 300; count > 0; count--) bench.tick();

    // Wait for a write with beats taken and a read with beats returned, both unfinished
    for (int count = 0; count < 5000 && !(master.write_open() && master.read_open()); count++) {
      bench.tick();
    }
    for (uint32_t count = random() % 3; count > 0; count--) bench.tick();
    if (master.write_open() && master.read_open()) both++;

    bench.set_reset(true);
    master.abandon();
    master.add(axi::random_burst(random, true, mix));
    master.add(axi::random_burst(random, false, mix));
    ResetProbe probe;
    probe.where = "reset " + std::to_string(round) + ", ";
    passed = release_with_probe(bench, master, probe, 3) && passed;
    random_source(master, random, mix, 100000);
  }

  master.set_writes(nullptr);
  master.set_reads(nullptr);
  if (2 * both < kResets) {
    bench.fail("only " + std::to_string(both) + " of the resets hit a read and a write burst both "
               "in mid-transfer");
  }
  passed = finish_traffic(bench, master) && passed;
  note(bench, options,
       options.test + ": " + std::to_string(kResets) + " resets in mid-traffic, " +
           std::to_string(both) + " of them with a read and a write burst both in mid-transfer, " +
           "first AW, AR, command and APB access at edge 4 and first W beat at edge 5 after each; " +
           stats_text(master.stats()));
  return passed;
}

// Q31 MAC groups as the probe sees them, for the counter check
class MacProbe : public PortAgent {
 public:
  explicit MacProbe(TopBench& bench) : bench_(bench) { bench_.attach(this); }
  ~MacProbe() override { bench_.detach(this); }
  void sample() override {
    if (!bench_.in_reset_window() && bench_.dut().mac_fire_o && !bench_.dut().mac_q15_o) {
      cycles_.push_back(bench_.cycle());
    }
  }
  void drive() override {}
  uint64_t count(uint64_t first, uint64_t last) const {
    uint64_t groups = 0;
    for (uint64_t cycle : cycles_) groups += cycle >= first && cycle <= last;
    return groups;
  }

 private:
  TopBench& bench_;
  std::vector<uint64_t> cycles_;
};

struct Window {
  uint64_t clear = 0;   // access phases of the COUNT_CTRL writes
  uint64_t freeze = 0;
  std::vector<uint32_t> counts;
  double megabytes_per_second = 0.0;
};

// One run of a kernel, counted from the CLEAR write just before its first command to the
// FREEZE write after STATUS.IDLE, with or without AXI writes into the DMA region
bool counted_run(TopBench& bench, const nvp::Program& program, bool with_axi, Window& window) {
  start(bench);
  MacProbe probe(bench);
  Master master(bench, bench.rng()());
  master.set_channels(Channels{0, 0, 0, 10, 0});

  bench.apb_write(NVP_REG_COUNT_CTRL, NVP_COUNT_CTRL_CLEAR);
  window.clear = bench.cycle() - 1;
  bench.load(program, Traffic{}, true);

  // INCR bursts of 1 to 32 beats of 8 bytes, paced on W
  std::mt19937 random(bench.rng()());
  if (with_axi) {
    master.learn_model(axi::kDmaBase, axi::kDmaLimit);
    master.pace(kPacedBytesPerCycle, kPacedBurstCredit);
    master.set_writes([&random](Burst& burst) {
      const uint32_t beats = 1 + random() % 32;
      const uint32_t page = axi::kDmaBase + axi::kPageBytes * (random() % 8);
      burst = Burst{};
      burst.write = true;
      burst.id = random() % 16;
      burst.len = beats - 1;
      burst.addr = page + 8 * (random() % ((axi::kPageBytes - 8 * beats) / 8 + 1));
      burst.cache = random() % 16;
      burst.qos = random() % 16;
      axi::fill_data(random, burst, 0);
      return true;
    });
  }

  if (!bench.run_to_commit(bench.expected_commits())) return false;
  bench.wait_status(NVP_STATUS_IDLE, NVP_STATUS_IDLE, 1000, "after the kernel");
  bench.apb_write(NVP_REG_COUNT_CTRL, NVP_COUNT_CTRL_FREEZE);
  window.freeze = bench.cycle() - 1;
  const uint64_t cycles = window.freeze - window.clear;

  window.counts.clear();
  for (uint32_t n = 0; n < NVP_COUNTERS; n++) {
    window.counts.push_back(bench.apb_read(NVP_REG_COUNT(n)));
  }
  bench.expect_equal("COUNT_CTRL after FREEZE", NVP_COUNT_CTRL_FREEZE,
                     bench.apb_read(NVP_REG_COUNT_CTRL));
  bench.expect_equal("COUNT0 read again while frozen", window.counts[0],
                     bench.apb_read(NVP_REG_COUNT(NVP_COUNT_CYCLES)));
  bench.expect_equal("COUNT0, cycles after the CLEAR access phase up to the FREEZE one", cycles,
                     window.counts[NVP_COUNT_CYCLES]);
  bench.expect_equal("COUNT1 against the Q31 groups nvp_mac took in that window",
                     probe.count(window.clear + 1, window.freeze),
                     window.counts[NVP_COUNT_MAC_Q31]);
  for (uint32_t n : {NVP_COUNT_MAC_Q15, NVP_COUNT_FMA, NVP_COUNT_ROT, NVP_COUNT_PERM}) {
    bench.expect_equal("COUNT" + std::to_string(n) + " of a Q31 kernel", 0, window.counts[n]);
  }

  if (with_axi) {
    // Bytes of W beats in the window, then every DMA word back over AXI
    const uint64_t bytes = master.bytes_written(window.clear + 1, window.freeze);
    window.megabytes_per_second = double(bytes) * kClockHz / double(cycles) / 1e6;
    if (double(bytes) * kClockHz / double(cycles) < kDmaTargetBytesPerSecond) {
      bench.fail("AXI writes averaged " + std::to_string(window.megabytes_per_second) +
                 " MB/s in the counted window, below 100 MB/s");
    }
    if (!master.drain(kDrainLimit)) return false;
    if (!master.read_back(axi::kDmaBase, axi::kDmaLimit, kDrainLimit)) return false;
    for (uint32_t word = axi::kDmaBase / 4; word < axi::kDmaLimit / 4; word++) {
      bench.expect_tcm(word, master.word(word));
    }
  }
  return bench.run(kCycleBound);
}

// Use case 1. The kernel runs under 100 MB/s of AXI writes with its utilization taken from the
// counters, which must equal those of the same run without AXI traffic.
bool kernel_under_axi(TopBench& bench, const Options& options, const nvp::Program& program,
                      double target) {
  Window quiet;
  Window loaded;
  bool passed = counted_run(bench, program, false, quiet);
  passed = counted_run(bench, program, true, loaded) && passed;
  if (quiet.counts.size() != NVP_COUNTERS || loaded.counts.size() != NVP_COUNTERS) return false;
  for (uint32_t n = 0; n < NVP_COUNTERS; n++) {
    bench.expect_equal("COUNT" + std::to_string(n) + " with AXI writes against without",
                       quiet.counts[n], loaded.counts[n]);
  }

  const double utilization =
      double(loaded.counts[NVP_COUNT_MAC_Q31]) / double(loaded.counts[NVP_COUNT_CYCLES]);
  char line[320];
  std::snprintf(line, sizeof line,
                "%s under AXI writes of %.1f MB/s: Q31 MAC utilization %.1f%% from the counters "
                "(COUNT1 %u of COUNT0 %u, CLEAR before the first command to FREEZE after "
                "STATUS.IDLE), target %.0f%% %s",
                program.name.c_str(), loaded.megabytes_per_second, 100.0 * utilization,
                loaded.counts[NVP_COUNT_MAC_Q31], loaded.counts[NVP_COUNT_CYCLES], 100.0 * target,
                utilization >= target ? "met" : "missed");
  note(bench, options, line);
  if (utilization < target) bench.fail("Q31 MAC utilization below its target");
  return passed && bench.failures() == 0;
}

}  // namespace

void add_axi_cases(std::map<std::string, Case>& all) {
  all["axi_random_1"] = [](TopBench& bench, const Options& options) {
    return random_traffic(bench, options, Channels{20, 20, 20, 30, 30}, Mix{});
  };
  all["axi_random_2"] = [](TopBench& bench, const Options& options) {
    Mix mix;
    mix.narrow_percent = 70;
    mix.long_percent = 3;
    mix.lock_percent = 30;
    return random_traffic(bench, options, Channels{50, 50, 50, 60, 60}, mix);
  };
  all["axi_random_3"] = [](TopBench& bench, const Options& options) {
    Mix mix;
    mix.long_percent = 25;
    return random_traffic(bench, options, Channels{}, mix);
  };
  all["axi_rates"] = rates;
  all["axi_attributes"] = attributes;
  all["axi_errors"] = errors;
  all["axi_reset"] = reset_mid_burst;
  all["axi_incr_carry"] = incr_carry;
  all["fir_axi"] = [](TopBench& bench, const Options& options) {
    return kernel_under_axi(bench, options, nvp::fir_q31(nvp::fir_data(options.seed)), 0.90);
  };
  all["biquad_axi"] = [](TopBench& bench, const Options& options) {
    return kernel_under_axi(bench, options, nvp::biquad_q31(nvp::biquad_data(options.seed)), 0.85);
  };
}

bool kernel_under_axi_writes(TopBench& bench, const Options& options, const nvp::Program& program,
                             double target) {
  return kernel_under_axi(bench, options, program, target);
}
