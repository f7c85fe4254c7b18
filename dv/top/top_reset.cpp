// Reset cases of the top-level testbench and the first transfers after a release
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vtb_top.h"
#include "nvp_asm.h"
#include "nvp_regs.h"
#include "programs.h"
#include "top_axi.h"
#include "top_cases.h"

namespace {

constexpr int kFirstTransferEdge = 4;
// A burst's first W beat is taken in the cycle after its AW handshake
constexpr int kFirstWriteBeatEdge = kFirstTransferEdge + 1;
constexpr int kEdgesWatched = 6;
constexpr int kRandomItems = 300;
constexpr int kIdleResets = 6;
constexpr uint64_t kDrainLimit = 200'000;
constexpr uint64_t kTrafficLimit = 2'000'000;

nvp::Program probe_program() {
  nvp::Program program;
  program.name = "reset_probe";
  program.commands = {nvp::ret(0xC0DE0001), nvp::geta(0), nvp::ret(0xC0DE0002)};
  return program;
}

void expect_edge(TopBench& bench, const std::string& what, int expected, uint64_t cycle) {
  if (cycle == 0 || cycle < bench.release_cycle()) {
    bench.fail(what + ": none by edge " + std::to_string(kEdgesWatched) + ", expected at edge " +
               std::to_string(expected));
    return;
  }
  bench.expect_equal(what + ", edge after the release", expected, bench.edge_of(cycle));
}

}  // namespace

bool release_with_probe(TopBench& bench, axi::Master& master, const ResetProbe& probe,
                        int cycles) {
  if (!bench.in_reset_window()) {
    bench.fail("probe asked for outside reset");
    return false;
  }

  // Command, APB and AXI transfers offered from inside the reset on
  bench.keep_tcm(true);
  bench.load(probe_program(), Traffic{0, 0});
  bench.keep_tcm(false);

  axi::Burst write;
  write.write = true;
  write.id = bench.rng()() % 16;
  write.addr = axi::kDmaBase + 8 * (bench.rng()() % 1024);
  write.len = 3;
  axi::fill_data(bench.rng(), write, 0);
  axi::Burst read;
  read.id = bench.rng()() % 16;
  read.addr = axi::kDmaBase + 0x4000 + 8 * (bench.rng()() % 1024);
  read.len = 3;
  master.add(write);
  master.add(read);

  bench.apb_start(false, probe.apb_addr, 0, 0);
  for (int count = 0; count < cycles; count++) bench.tick();

  bench.set_reset(false);
  const uint64_t release = bench.release_cycle();
  for (int count = 0; count < kEdgesWatched; count++) bench.tick();

  expect_edge(bench, probe.where + "first command transfer", kFirstTransferEdge,
              bench.first_command_cycle());
  expect_edge(bench, probe.where + "first APB access phase", kFirstTransferEdge,
              bench.first_apb_cycle());
  expect_edge(bench, probe.where + "first AW handshake", kFirstTransferEdge,
              master.first_handshake('A', release));
  expect_edge(bench, probe.where + "first AR handshake", kFirstTransferEdge,
              master.first_handshake('R', release));
  expect_edge(bench, probe.where + "first W beat", kFirstWriteBeatEdge,
              master.first_handshake('W', release));

  if (bench.apb_busy()) {
    bench.apb_abort();
  } else {
    bench.expect_equal(probe.where + "APB read held through the release",
                       probe.apb_expected, bench.apb_rdata());
    bench.expect_equal(probe.where + "PSLVERR of that read", 0, bench.apb_error());
  }

  // The probe program runs to its end while the AXI master goes on in its own region
  bench.skip_tcm_check(axi::kDmaBase, axi::kDmaLimit);
  const bool passed = bench.run(kCycleBound);
  bench.skip_tcm_check(0, 0);
  return passed && bench.failures() == 0;
}

namespace {

// A master of its own for one release, checked against the TCM as the reset left it
bool release_with_own_master(TopBench& bench, const ResetProbe& probe, int cycles) {
  axi::Master master(bench, bench.rng()());
  master.learn_backdoor(axi::kDmaBase, axi::kDmaLimit);
  bool passed = release_with_probe(bench, master, probe, cycles);
  passed = master.drain(kDrainLimit) && passed;
  master.compare_backdoor(axi::kDmaBase, axi::kDmaLimit);
  return passed && bench.failures() == 0;
}

// Reset alone in mid-traffic, with the AXI port idle, then the same program from the start
bool reset_mid(TopBench& bench, const nvp::Program& program, const Traffic& traffic,
               uint64_t reset_commit) {
  start(bench);
  bench.load(program, traffic);
  if (!bench.run_to_commit(reset_commit)) return false;
  for (uint32_t count = bench.rng()() % 16; count > 0; count--) bench.tick();

  bench.set_reset(true);
  bench.drop_traffic();
  bool passed = release_with_own_master(bench, ResetProbe{}, 3);

  bench.check_reset_state();
  bench.load(program, traffic);
  return bench.run(kCycleBound) && passed;
}

// Results left queued and commands still flowing when the reset hits
bool reset_first(TopBench& bench, const Options&) {
  nvp::Program traffic_program;
  traffic_program.name = "reset_first_traffic";
  for (uint32_t n = 0; n < nvp::kResultSlots; n++) {
    traffic_program.commands.push_back(nvp::ret(0xA0000000 | n));
  }
  for (uint32_t n = 0; n < 150; n++) {
    traffic_program.commands.push_back(nvp::seta(n % nvp::kAregs, 0x40 * n));
    traffic_program.commands.push_back(nvp::adda(n % nvp::kAregs, 4));
  }

  start(bench);
  bench.load(traffic_program, Traffic{0, 100});
  for (int count = 0; count < 120; count++) bench.tick();
  if (!bench.dut().res_valid_o) bench.fail("no result waiting before the reset");

  bench.set_reset(true);
  return release_with_own_master(bench, ResetProbe{}, 3);
}

// The unit reset alone while the AXI port is idle, between rounds of random traffic. Bytes
// written before a reset must read back unchanged after it.
bool axi_reset_idle(TopBench& bench, const Options& options) {
  start(bench);
  axi::Master master(bench, bench.rng()());
  master.set_channels(axi::Channels{10, 20, 10, 30, 30});
  if (!bench.backdoor_ready()) return false;
  for (uint32_t word = 0; word < nvp::kTcmWords; word++) bench.tcm_write(word, bench.rng()());
  master.learn_backdoor(0, axi::kTcmBytes);
  std::mt19937 random(bench.rng()());
  axi::Mix mix;
  mix.long_percent = 30;

  bool passed = true;
  for (int round = 0; round < kIdleResets; round++) {
    auto left = std::make_shared<int>(2 * (20 + random() % 40));
    auto source = [&random, mix, left](bool write, axi::Burst& burst) {
      if (*left <= 0) return false;
      (*left)--;
      burst = axi::random_burst(random, write, mix);
      return true;
    };
    master.set_writes([source](axi::Burst& burst) { return source(true, burst); });
    master.set_reads([source](axi::Burst& burst) { return source(false, burst); });
    if (!master.finish(kTrafficLimit)) return false;

    // Idle means no burst open and no valid high, on either side
    for (uint32_t count = random() % 4; count > 0; count--) bench.tick();
    Vtb_top& dut = bench.dut();
    if (!master.idle() || dut.s_axi_awvalid_i || dut.s_axi_wvalid_i || dut.s_axi_arvalid_i ||
        dut.s_axi_bvalid_o || dut.s_axi_rvalid_o) {
      bench.fail("AXI port not idle at the reset of round " + std::to_string(round));
    }

    bench.set_reset(true);
    passed = release_with_probe(bench, master, ResetProbe{}, 1 + random() % 3) && passed;
    if (!master.read_back(axi::kDmaBase, axi::kDmaLimit, kDrainLimit)) return false;
  }

  master.compare_backdoor(0, axi::kTcmBytes);
  std::printf("%s: %d resets at an idle AXI port, %llu write and %llu read bursts\n",
              options.test.c_str(), kIdleResets,
              static_cast<unsigned long long>(master.stats().write_bursts),
              static_cast<unsigned long long>(master.stats().read_bursts));
  return passed && bench.failures() == 0;
}

}  // namespace

bool release_after_trap(TopBench& bench, const ResetProbe& probe) {
  bench.drop_traffic();
  return release_with_own_master(bench, probe, 1);
}

void add_reset_cases(std::map<std::string, Case>& all) {
  all["reset_mid"] = [](TopBench& bench, const Options& options) {
    const nvp::Program program = nvp::random_program(options.seed + 100, kRandomItems);
    return reset_mid(bench, program, Traffic{20, 30}, 400);
  };
  all["reset_mid_fir"] = [](TopBench& bench, const Options& options) {
    return reset_mid(bench, nvp::fir_q31(nvp::fir_data(options.seed)), Traffic{10, 20}, 20000);
  };
  all["reset_first"] = reset_first;
  all["axi_reset_idle"] = axi_reset_idle;
}
