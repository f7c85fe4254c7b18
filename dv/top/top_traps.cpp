// Top-level trap cases
#include <algorithm>
#include <array>
#include <functional>
#include <utility>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "Vtb_top.h"
#include "nvp_asm.h"
#include "nvp_asm_fp.h"
#include "nvp_asm_vector.h"
#include "nvp_regs.h"
#include "top_cases.h"
#include "top_trap_steps.h"

using namespace nvp;

namespace {

constexpr uint32_t kTrapSeeds = 4;
constexpr uint32_t kTrapMixedSeeds = 2;
constexpr int kHarnessFailureLimit = 20;
// Each probe runs the FIR again up to its trap point. Probing every point made the case more
// than three times as long, so every other point is probed.
constexpr uint64_t kFirProbeEvery = 2;

Region deny(uint32_t base, uint32_t words, bool load, bool store) {
  return Region{base, base + 4 * words, true, load, store};
}

Watchpoint watch_word(uint32_t address, bool load, bool store) {
  return Watchpoint{address, 0xFFFFFFFCu, true, load, store};
}

// Request cycles with gaps drawn from [low, high)
std::vector<uint64_t> request_cycles(std::mt19937& random, uint64_t first, uint64_t until,
                                     uint32_t low, uint32_t high) {
  std::vector<uint64_t> cycles;
  for (uint64_t cycle = first; cycle < until; cycle += low + random() % (high - low)) {
    cycles.push_back(cycle);
  }
  return cycles;
}

void fill(Program& program, uint32_t byte_address, uint32_t words, uint32_t seed) {
  std::mt19937 random(seed);
  for (uint32_t i = 0; i < words; ++i) {
    program.tcm_init.push_back({byte_address / 4 + i, static_cast<uint32_t>(random())});
  }
}

void set_register(Program& program, uint32_t reg, uint32_t seed) {
  std::mt19937 random(seed);
  for (uint32_t elem = 0; elem < kElems; ++elem) {
    program.vreg_init.push_back({reg, elem, static_cast<uint32_t>(random())});
  }
}

// The design's accumulators are seen only through readouts. Three Q31 readouts of accumulator
// vector 0 at VL 64, unrounded and wrapped, cover all 80 bits of every entry of every lane:
// n = 0 gives bits 0 to 31, n = 31 bits 31 to 62 and n = 48 bits 48 to 79.
void read_accumulators(std::vector<Command>& c, const std::array<uint32_t, 3>& registers) {
  MacOptions raw;
  raw.rnd = kFloor;
  raw.sat = 0;
  c.push_back(setvl(64));
  for (size_t index = 0; index < registers.size(); ++index) {
    MacOptions readout = raw;
    readout.shift = std::array<int32_t, 3>{-31, 0, 17}[index];
    c.push_back(vrdacc(registers[index], 0, readout));
  }
}

}  // namespace

// Every trap program ends with the readouts. The accumulators are not reset, so the program
// starts by clearing them.
Program with_readout(Program program) {
  program.commands.insert(program.commands.begin(),
                          {setvl(64), vmacs(0, 0, 0, 0, kSrcScalar, 0)});
  read_accumulators(program.commands, {29, 30, 31});
  return program;
}

namespace {

// Commands of with_readout ahead of the program: the accumulators are defined once both commit
constexpr uint64_t kClearCommits = 2;

// The same readouts into other registers, after a run that was aborted at a trap point
Program accumulator_probe() {
  Program p;
  p.name = "accumulator_probe";
  read_accumulators(p.commands, {31, 30, 29});
  return p;
}

}  // namespace

// The probe after a run, once the clearing commands have committed. Before that the design's
// accumulators still hold their power-up values, which the model does not know.
bool probe_accumulators(TopBench& bench, uint64_t& probed) {
  if (!bench.model() || bench.reset_hit() || bench.model()->commits() < kClearCommits) return true;
  probed++;
  bench.append(accumulator_probe());
  return bench.run(kCycleBound);
}

namespace {

struct ProbeCount {
  uint64_t ends = 0;
  uint64_t trap_points = 0;
  uint64_t skipped = 0;  // trap points before the clear
};

// The probe after a run that was aborted at a trap point or by an ABORT while running. The
// accumulators then hold the work older than the abort point.
bool probe_abort_point(TopBench& bench, ProbeCount& count) {
  const uint64_t probed = count.trap_points;
  const bool passed = probe_accumulators(bench, count.trap_points);
  if (count.trap_points == probed) count.skipped++;
  return passed;
}

// One program run from a fixed seed and probed at the end, then run again from the same seed
// once per trap point it took (or every few, with every above 1), aborted there and probed.
// The abort leaves the accumulators as the trap point found them. The trap counts of the case
// are those of the first run alone.
bool run_probed(TopBench& bench, const Program& program, const Traffic& traffic,
                const HostPlan& plan, uint64_t every, ProbeCount& count) {
  // The previous run's traffic would draw from the generator during load()
  const uint32_t seed = bench.rng()();
  bench.drop_traffic();
  start(bench);
  bench.rng().seed(seed);
  const uint64_t before = bench.trap_stats().total();
  bench.load(program, traffic, false, plan);
  bool passed = bench.run(kCycleBound);
  const uint64_t traps = bench.trap_stats().total() - before;
  passed = probe_accumulators(bench, count.ends) && passed;

  const TrapStats stats = bench.trap_stats();
  const std::vector<std::pair<uint32_t, uint32_t>> first = bench.trap_log();
  for (uint64_t trap = 1; trap <= traps && bench.failures() == 0; trap += every) {
    HostPlan stop = plan;
    stop.abort_at_trap = static_cast<int>(trap);
    bench.drop_traffic();
    start(bench);
    bench.rng().seed(seed);
    bench.load(program, traffic, false, stop);
    passed = bench.run(kCycleBound) && passed;
    if (!bench.aborted() || bench.trap_log().size() != trap ||
        bench.trap_log().back() != first.at(trap - 1)) {
      bench.fail("the run again from the same seed did not stop at trap point " +
                 std::to_string(trap) + " of the first run");
    }
    passed = probe_abort_point(bench, count) && passed;
  }
  bench.set_trap_stats(stats);
  return passed;
}

void report_probes(TopBench& bench, const Options& options, const ProbeCount& count) {
  char line[240];
  std::snprintf(line, sizeof line,
                "%s accumulator probes of all 80 bits: %llu run ends, %llu trap points, and "
                "%llu trap points before the clear left out\n",
                options.test.c_str(), static_cast<unsigned long long>(count.ends),
                static_cast<unsigned long long>(count.trap_points),
                static_cast<unsigned long long>(count.skipped));
  std::fputs(line, stdout);
  if (FILE* file = std::fopen(options.results.c_str(), "a")) {
    std::fputs(line, file);
    std::fclose(file);
  } else {
    bench.fail("cannot write " + options.results);
  }
}

// Runs each step from reset and reports the trap points of the whole case
bool run_steps(TopBench& bench, const Options& options, const std::vector<Step>& steps) {
  bool passed = true;
  ProbeCount probes;
  for (size_t index = 0; index < steps.size(); ++index) {
    const Step& step = steps[index];
    const int before = bench.failures();
    passed = run_probed(bench, with_readout(step.program), step.traffic, step.plan, 1, probes) &&
             passed;
    if (bench.failures() == before) continue;

    // A failing step is named with its requests, so that it can be run again alone
    std::string requests;
    for (uint64_t delay : step.plan.interrupts) requests += " " + std::to_string(delay);
    std::printf("step %zu of %s failed: interrupts at%s, command gaps %d%%, result stalls %d%%\n",
                index, step.program.name.c_str(), requests.empty() ? " none" : requests.c_str(),
                step.traffic.command_gap_percent, step.traffic.result_stall_percent);
    if (bench.failures() >= kHarnessFailureLimit) {
      std::printf("%zu later steps not run, the harness stops checking after %d errors\n",
                  steps.size() - index - 1, kHarnessFailureLimit);
      break;
    }
  }
  bench.report_traps(options.results);
  report_probes(bench, options, probes);
  return passed && bench.failures() == 0;
}

}  // namespace

// One program under an interrupt at every delay of a sweep, each run from reset
void sweep(std::vector<Step>& steps, const Program& program, const HostPlan& base,
           uint64_t first, uint64_t last, uint64_t step) {
  for (uint64_t delay = first; delay <= last; delay += step) {
    Step run{program, base, Traffic{}};
    run.plan.interrupts.push_back(delay);
    steps.push_back(run);
  }
}

namespace {

HostPlan random_plan(uint32_t seed, uint64_t until) {
  std::mt19937 random(seed);
  HostPlan plan;
  plan.interrupts = request_cycles(random, 40, until, 60, 400);
  plan.halts = request_cycles(random, 300, until, 400, 1500);
  plan.regions.push_back(deny(0x5000 + 4 * (random() % 0x1000), 16, true, true));
  plan.watchpoints.push_back(watch_word(0x5000 + 4 * (random() % 0x1000), true, true));
  plan.rearm_percent = 60;
  plan.rearm_low = 0x5000;
  plan.rearm_high = 0xB000;
  plan.hold_request_percent = 15;
  plan.stopped_writes_percent = 20;
  return plan;
}

// Loads through three pointers stepped once per iteration of their own level, so that one
// address belongs to one iteration. The watchpoints sit in the last outer iteration and in
// the last middle iteration, the region in the last innermost iteration of all.
Step last_iterations() {
  Step step;
  Program& p = step.program;
  p.name = "trap_last_iterations";
  fill(p, 0x6000, 0x800, 61);
  set_register(p, 1, 62);
  auto& c = p.commands;
  c.push_back(setvl(16));
  c.push_back(seta(1, 0x6000));
  c.push_back(seta(2, 0x7000));
  c.push_back(seta(3, 0x8000));
  c.push_back(seta(4, 0x9000));
  c.push_back(seta(5, 0x9800));
  c.push_back(vmacs(0, 0, 0, 0, kSrcScalar, 0));
  c.push_back(loop(3, 8));
  c.push_back(vld(4, 1, kUnitStride, false, true, 64));
  c.push_back(loop(2, 5));
  c.push_back(vld(5, 2, kUnitStride, false, true, 64));
  c.push_back(loop(4, 2));
  c.push_back(vld(6, 3, kUnitStride, false, true, 64));
  c.push_back(vmac(0, 6, 0, 0, kSrcScalar, 0x10000000));
  c.push_back(vst(5, 4, kUnitStride, false, true, 64));
  c.push_back(vst(4, 5, kUnitStride, false, true, 64));
  c.push_back(vrdacc(7, 0));
  c.push_back(vst(7, 5));
  step.plan.watchpoints.push_back(watch_word(0x6000 + 2 * 64 + 4 * 5, true, false));
  step.plan.watchpoints.push_back(watch_word(0x7000 + 5 * 64 + 4 * 15, true, false));
  step.plan.regions.push_back(deny(0x8000 + 23 * 64 + 4 * 7, 1, true, false));
  step.traffic = Traffic{10, 20};
  return step;
}

// The load is the last entry of the inner and the outer body, and traps at its last element
// in the last inner iteration of the second outer iteration, where the outer loop wraps
Step last_element_wrap() {
  Step step;
  Program& p = step.program;
  p.name = "trap_last_element_wrap";
  fill(p, 0x6000, 0x1000, 63);
  set_register(p, 1, 64);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, 0x6000));
  c.push_back(seta(2, 0xA000));
  c.push_back(loop(3, 3));
  c.push_back(vmacs(3, 1, 0, 2, kSrcScalar, 0x20000000, MacOptions{-1, -1, true}));
  c.push_back(loop(4, 1));
  c.push_back(vld(2, 1, kUnitStride, false, true, 256));
  c.push_back(vst(2, 2, kUnitStride, false, true, 256));
  c.push_back(vst(3, 2));
  step.plan.watchpoints.push_back(watch_word(0x6000 + 7 * 256 + 4 * 63, true, false));
  step.traffic = Traffic{10, 20};
  return step;
}

// A 12-word circular buffer entered at offset 40 wraps at element 2 of group 0. The watchpoint
// on offset 4 matches elements 3, 15, 27 and so on, and the region on offset 8 stops the store.
Step circular_wrap() {
  Step step;
  Program& p = step.program;
  p.name = "trap_circular_wrap";
  fill(p, 0x9000, 64, 65);
  set_register(p, 2, 66);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(setab(1, 0x9000, 48));
  c.push_back(seta(1, 0x9000 + 40));
  c.push_back(vld(1, 1, kUnitStride, true, true, 44));
  c.push_back(vst(2, 1, kUnitStride, true, true, -8));
  c.push_back(vld(3, 1, kStrided, true, false, 0, -4));
  c.push_back(seta(2, 0x9100));
  c.push_back(vst(1, 2, kUnitStride, false, true, 256));
  c.push_back(vst(3, 2));
  c.push_back(geta(1));
  step.plan.watchpoints.push_back(watch_word(0x9000 + 4, true, false));
  step.plan.regions.push_back(deny(0x9000 + 8, 1, false, true));
  return step;
}

// The MAC and readout chained behind a load whose group 2 faults at element 20
Step chained_consumer() {
  Step step;
  Program& p = step.program;
  p.name = "trap_chained_consumer";
  fill(p, 0xA000, 512, 67);
  set_register(p, 8, 68);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(2, 0xA000));
  c.push_back(seta(3, 0xA400));
  c.push_back(vmacs(0, 0, 0, 1, kSrcScalar, 0));
  c.push_back(vld(8, 2, kUnitStride, false, true, 256));
  c.push_back(vmac(0, 8, 0, 1, kSrcScalar, 0x30000000));
  c.push_back(vrdacc(9, 1));
  c.push_back(valu(kVadd, 10, 9, 8, kSrcVector));
  c.push_back(vst(10, 3, kUnitStride, false, true, 256));
  c.push_back(vld(8, 2));
  c.push_back(vmul(11, 8, 9, kSrcVector));
  c.push_back(vst(11, 3));
  step.plan.regions.push_back(deny(0xA000 + 4 * 20, 1, true, false));
  step.plan.watchpoints.push_back(watch_word(0xA100 + 4 * 45, true, false));
  return step;
}

// R1: LOOP 3 {A B C D} then LOOP 8 {E F G H}, with B trapping in the last iteration
Program review_r1() {
  Program p;
  p.name = "trap_r1";
  fill(p, 0x6000, 0x800, 71);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, 0x6000));
  c.push_back(seta(2, 0x7000));
  c.push_back(seta(0, 0));
  c.push_back(loop(3, 4));
  c.push_back(adda(0, 1));
  c.push_back(vld(1, 1, kUnitStride, false, true, 256));
  c.push_back(vst(1, 2, kUnitStride, false, true, 256));
  c.push_back(adda(0, 2));
  c.push_back(loop(8, 4));
  c.push_back(adda(0, 4));
  c.push_back(vld(2, 1, kUnitStride, false, true, 256));
  c.push_back(vst(2, 2, kUnitStride, false, true, 256));
  c.push_back(adda(0, 8));
  c.push_back(geta(0));
  return p;
}

// R3: a load whose group 2 faults at element 18
Program review_r3() {
  Program p;
  p.name = "trap_r3";
  fill(p, 0x6000, 0x400, 73);
  set_register(p, 3, 74);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, 0x6000));
  c.push_back(seta(2, 0x6800));
  c.push_back(vst(3, 2, kUnitStride, false, true, 256));
  c.push_back(vld(1, 1, kUnitStride, false, true, 256));
  c.push_back(vld(2, 1));
  c.push_back(vst(1, 2, kUnitStride, false, true, 256));
  c.push_back(vst(2, 2));
  return p;
}

// R4: a store with a stride of 16 words puts every element in one bank, then a load waits
Program review_r4() {
  Program p;
  p.name = "trap_r4";
  fill(p, 0x4000, 0x1000, 75);
  set_register(p, 5, 76);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, 0x4000));
  c.push_back(seta(2, 0x4040));
  c.push_back(vst(5, 1, kStrided, false, false, 0, 64));
  c.push_back(vld(6, 2, kStrided, false, false, 0, 64));
  c.push_back(vst(5, 2, kStrided, false, false, 0, 68));
  c.push_back(vld(7, 1, kStrided, false, false, 0, 64));
  c.push_back(seta(3, 0x8000));
  c.push_back(vst(6, 3, kUnitStride, false, true, 256));
  c.push_back(vst(7, 3));
  return p;
}

// R5: the load hits a watchpoint in group 5 and the MAC behind it reads its destination
Program review_r5() {
  Program p;
  p.name = "trap_r5";
  fill(p, 0x6000, 0x200, 77);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, 0x6000));
  c.push_back(seta(2, 0x6400));
  c.push_back(vmacs(0, 0, 0, 0, kSrcScalar, 0));
  c.push_back(vld(1, 1));
  c.push_back(vmac(0, 1, 1, 0, kSrcVector));
  c.push_back(vrdacc(2, 0));
  c.push_back(vst(2, 2));
  return p;
}

// R12: a store whose watchpoint is at element 13; lanes 8 to 12 land before the trap
Program review_r12() {
  Program p;
  p.name = "trap_r12";
  fill(p, 0x6000, 0x100, 79);
  set_register(p, 4, 80);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, 0x6000));
  c.push_back(vst(4, 1));
  c.push_back(vld(5, 1));
  c.push_back(seta(2, 0x6200));
  c.push_back(vst(5, 2));
  return p;
}

// 2-1: a Q31 VMAC whose element operand is v3[2] and whose destination is v3
Program review_2_1() {
  Program p;
  p.name = "trap_2_1";
  fill(p, 0x6000, 0x200, 81);
  set_register(p, 3, 82);
  set_register(p, 4, 83);
  MacOptions element;
  element.ar = 4;
  element.wb = true;
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, 0x6000));
  c.push_back(seta(4, 2));
  c.push_back(vld(5, 1, kUnitStride, false, true, 256));
  c.push_back(vmacs(3, 4, 3, 0, kSrcElement, 0, element));
  c.push_back(vld(6, 1, kUnitStride, false, true, 256));
  c.push_back(vmac(3, 6, 3, 0, kSrcElement, 0, element));
  c.push_back(vst(3, 1));
  return p;
}

// 2-1 with binary32: a VFMA whose element operand is v3[2] and whose destination is v3. With
// TRAP_OVF set, elements 21 and 45 overflow in both VFMAs, since v3[2] stays at 1.75 or above,
// so each VFMA resumes twice with v3[2] already overwritten by its own lanes.
Program review_2_1_binary32() {
  Program p;
  p.name = "trap_2_1_binary32";
  fill(p, 0x6000, 0x200, 87);
  std::mt19937 random(88);
  for (uint32_t elem = 0; elem < kElems; ++elem) {
    const uint32_t fraction = static_cast<uint32_t>(random()) & 0x7FFFFF;
    p.vreg_init.push_back({3, elem, elem == 2 ? 0x3FE00000u : 0x3F800000u | fraction});
    p.vreg_init.push_back({7, elem, (elem == 21 || elem == 45 ? 0x7F400000u : 0x3FC00000u) |
                                        (fraction >> 4)});
    p.vreg_init.push_back({8, elem, 0x3E800000u | (fraction >> 8)});
  }
  FpOptions element;
  element.ar = 4;
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(setmode(mode_bits(kHalfEven, true, kFloatNearest, false, true, false)));
  c.push_back(seta(1, 0x6000));
  c.push_back(seta(4, 2));
  c.push_back(vld(5, 1, kUnitStride, false, true, 256));
  c.push_back(vfp(kVfma, 3, 7, 3, 8, kSrcElement, 0, element));
  c.push_back(vld(6, 1, kUnitStride, false, true, 256));
  c.push_back(vfp(kVfma, 3, 7, 3, 8, kSrcElement, 0, element));
  c.push_back(setmode(mode_bits(kHalfEven, true)));
  c.push_back(vst(3, 1));
  return p;
}

// An enabled overflow at element 16, the first lane of group 2, so that an interrupt can meet
// it at that element in either order
Program overflow_at_group() {
  Program p;
  p.name = "trap_fp_overflow_group";
  for (uint32_t elem = 0; elem < kElems; ++elem) {
    p.vreg_init.push_back({1, elem, elem == 16 ? 0x7F400000u : 0x3FC00000u});
    p.vreg_init.push_back({2, elem, 0x40000000u});
  }
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(setmode(mode_bits(kHalfEven, true, kFloatNearest, false, true, false)));
  c.push_back(seta(1, 0x6000));
  c.push_back(vfp(kVfmul, 4, 1, 2, 0));
  c.push_back(vst(4, 1));
  return p;
}

// VL 8 and a long loop of independent binary32 FMAs with both trap enables, so the horizon is
// usually an FMA whose only group has issued
Program binary32_full_horizon() {
  Program p;
  p.name = "trap_fp_full_horizon";
  std::mt19937 random(89);
  for (uint32_t reg = 1; reg <= 3; ++reg) {
    for (uint32_t elem = 0; elem < kElems; ++elem) {
      p.vreg_init.push_back({reg, elem, 0x3F800000u | (static_cast<uint32_t>(random()) >> 9)});
    }
  }
  auto& c = p.commands;
  c.push_back(setvl(8));
  c.push_back(setmode(mode_bits(kHalfEven, true, kFloatNearest, false, true, true)));
  c.push_back(loop(200, 4));
  for (uint32_t vd = 4; vd < 8; ++vd) c.push_back(vfp(kVfma, vd, 1, 2, 3));
  c.push_back(setmode(mode_bits(kHalfEven, true)));
  c.push_back(seta(1, 0x6000));
  for (uint32_t vd = 4; vd < 8; ++vd) c.push_back(vst(vd, 1, kUnitStride, false, true, 32));
  return p;
}

// 2-2: VL 8, so every load and store is one group that issues whole
Program review_2_2() {
  Program p;
  p.name = "trap_2_2";
  fill(p, 0x6000, 0x800, 84);
  auto& c = p.commands;
  c.push_back(setvl(8));
  c.push_back(setab(1, 0x6000, 0x800));
  c.push_back(seta(1, 0x6000));
  c.push_back(setab(2, 0x7000, 0x800));
  c.push_back(seta(2, 0x7000));
  c.push_back(loop(200, 4));
  c.push_back(vld(1, 1, kUnitStride, true, true, 32));
  c.push_back(vld(2, 1, kUnitStride, true, true, 32));
  c.push_back(vst(1, 2, kUnitStride, true, true, 32));
  c.push_back(vst(2, 2, kUnitStride, true, true, 32));
  return p;
}

// 2-3: a watchpoint on element 16 of a load
Program review_2_3() {
  Program p;
  p.name = "trap_2_3";
  fill(p, 0x6000, 0x200, 85);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, 0x6000));
  c.push_back(seta(2, 0x6400));
  c.push_back(vld(1, 1));
  c.push_back(vst(1, 2));
  return p;
}

// A long outermost body that fills the loop buffer slowly
Program buffer_fill() {
  Program p;
  p.name = "trap_buffer_fill";
  fill(p, 0x6000, 0x1000, 86);
  auto& c = p.commands;
  c.push_back(setvl(24));
  c.push_back(setab(1, 0x6000, 0x1000));
  c.push_back(seta(1, 0x6000));
  c.push_back(seta(2, 0x8000));
  c.push_back(vmacs(0, 0, 0, 0, kSrcScalar, 0));
  c.push_back(loop(4, 40));
  for (int i = 0; i < 10; ++i) {
    c.push_back(vld(1 + i % 4, 1, kUnitStride, true, true, 96));
    c.push_back(vmac(0, 1 + i % 4, 0, 0, kSrcScalar, 0x01000000 * (i + 1)));
    c.push_back(i % 3 == 2 ? loop(2, 1) : adda(3, 4));
    c.push_back(vst(1 + i % 4, 2, kUnitStride, false, true, 96));
  }
  c.push_back(vrdacc(9, 0));
  c.push_back(vst(9, 2));
  return p;
}

// With piled-up requests, which come one after another as soon as the unit resumes
bool trap_random(TopBench& bench, const Options& options, uint32_t seed, bool piled_up = false) {
  const Program program = with_readout(random_program(200 + seed, 300));
  HostPlan plan = random_plan(seed, 30000);
  plan.schedule_stops = !piled_up;
  ProbeCount probes;
  const bool passed = run_probed(bench, program, Traffic{20, 30}, plan, 1, probes);
  bench.report_traps(options.results);
  report_probes(bench, options, probes);
  return passed;
}

// The FIR with a watchpoint on the last element of one delay-line vector, which one tap load
// reads in every sample, and interrupts and halts throughout
bool trap_fir(TopBench& bench, const Options& options, bool piled_up) {
  std::mt19937 random(options.seed + 90);
  HostPlan plan;
  plan.schedule_stops = !piled_up;
  plan.interrupts = request_cycles(random, 500, 180000, 1500, 4000);
  plan.halts = request_cycles(random, 2000, 180000, 6000, 14000);
  plan.watchpoints.push_back(watch_word(kFirDelayBase + 77 * 256 + 4 * 63, true, false));
  plan.stopped_writes_percent = 10;
  ProbeCount probes;
  const bool passed = run_probed(bench, with_readout(fir_q31(fir_data(options.seed))),
                                 Traffic{5, 10}, plan, kFirProbeEvery, probes);
  bench.report_traps(options.results);
  report_probes(bench, options, probes);
  return passed;
}

// A directed program alone, then under interrupts every 20 to 120 cycles
std::vector<Step> with_interrupts(const Step& step, uint32_t seed) {
  std::mt19937 random(seed);
  Step interrupted = step;
  interrupted.plan.interrupts = request_cycles(random, 10, 4000, 20, 120);
  return {step, interrupted};
}

// Interrupts while the loop buffer fills, commands arriving slowly: one request at every third
// cycle of the first pass, then requests every 10 to 90 cycles of a whole run
std::vector<Step> buffer_fill_steps(uint32_t seed) {
  std::vector<Step> steps;
  sweep(steps, buffer_fill(), HostPlan{}, 20, 260, 3);
  for (Step& step : steps) step.traffic = Traffic{70, 10};
  std::mt19937 random(seed);
  Step dense{buffer_fill(), HostPlan{}, Traffic{70, 10}};
  dense.plan.interrupts = request_cycles(random, 10, 20000, 10, 90);
  steps.push_back(dense);
  return steps;
}

// R1: B traps in the third iteration, while fetch may already fill E and F
std::vector<Step> r1_steps() {
  Step step{review_r1(), HostPlan{}, Traffic{}};
  step.plan.watchpoints.push_back(watch_word(0x6000 + 2 * 256 + 4 * 9, true, false));
  Step slow_results = step;
  slow_results.traffic = Traffic{0, 60};
  return {step, slow_results};
}

// R3: an interrupt at every second cycle around the load whose group 2 faults at element 18
std::vector<Step> r3_steps() {
  std::vector<Step> steps;
  HostPlan plan;
  plan.regions.push_back(deny(0x6000 + 4 * 18, 1, true, false));
  steps.push_back(Step{review_r3(), plan, Traffic{}});
  sweep(steps, review_r3(), plan, 20, 80, 2);
  return steps;
}

// R4: interrupts while one bank holds 64 queued words
std::vector<Step> r4_steps() {
  std::vector<Step> steps;
  sweep(steps, review_r4(), HostPlan{}, 20, 140, 4);
  return steps;
}

// R5 and R12 with their watchpoints, alone and under an interrupt sweep
std::vector<Step> r5_steps() {
  std::vector<Step> steps;
  HostPlan plan;
  plan.watchpoints.push_back(watch_word(0x6000 + 4 * 40, true, false));
  steps.push_back(Step{review_r5(), plan, Traffic{}});
  sweep(steps, review_r5(), plan, 20, 80, 4);
  return steps;
}

std::vector<Step> r12_steps() {
  std::vector<Step> steps;
  HostPlan plan;
  plan.watchpoints.push_back(watch_word(0x6000 + 4 * 13, false, true));
  steps.push_back(Step{review_r12(), plan, Traffic{}});
  sweep(steps, review_r12(), plan, 20, 70, 3);
  return steps;
}

// 2-1: interrupts at every cycle across the MACs that read and write v3
std::vector<Step> review_2_1_steps() {
  std::vector<Step> steps;
  sweep(steps, review_2_1(), HostPlan{}, 20, 90, 1);
  return steps;
}

// 2-1 with binary32: the two overflow traps alone, then interrupts at every cycle around them
std::vector<Step> review_2_1_binary32_steps() {
  std::vector<Step> steps;
  steps.push_back(Step{review_2_1_binary32(), HostPlan{}, Traffic{}});
  sweep(steps, review_2_1_binary32(), HostPlan{}, 20, 90, 1);
  return steps;
}

// An enabled overflow or invalid alone, then under interrupts at every second cycle around
// it, some held through the resume so that they meet the element again with FP_TAKEN set
std::vector<Step> binary32_trap_steps(const Program& program) {
  std::vector<Step> steps;
  steps.push_back(Step{program, HostPlan{}, Traffic{}});
  HostPlan held;
  held.hold_request_percent = 50;
  sweep(steps, program, held, 10, 60, 2);
  return steps;
}

// The overflow at element 16 alone, then an interrupt at every cycle around it, half of them
// held through the resume
std::vector<Step> overflow_at_group_steps() {
  std::vector<Step> steps;
  steps.push_back(Step{overflow_at_group(), HostPlan{}, Traffic{}});
  HostPlan held;
  held.hold_request_percent = 50;
  sweep(steps, overflow_at_group(), held, 10, 50, 1);
  return steps;
}

// Dense interrupts over the FMA loop, each entry within the limit
std::vector<Step> full_horizon_steps(uint32_t seed) {
  std::mt19937 random(seed);
  Step step{binary32_full_horizon(), HostPlan{}, Traffic{}};
  step.plan.interrupts = request_cycles(random, 30, 6000, 5, 60);
  return {step};
}

// Every step must take the binary32 trap of its program
bool run_binary32_steps(TopBench& bench, const Options& options, const std::vector<Step>& steps,
                        uint64_t traps_per_step) {
  const uint64_t before = bench.trap_stats().by_cause[kCauseBinary32];
  const bool passed = run_steps(bench, options, steps);
  bench.expect_equal("binary32 traps taken", traps_per_step * steps.size(),
                     bench.trap_stats().by_cause[kCauseBinary32] - before);
  return passed && bench.failures() == 0;
}

// Mixed-format random programs whose trap-enable windows hold binary32 instructions that trap
bool trap_mixed(TopBench& bench, const Options& options, uint32_t seed) {
  const Program program =
      with_readout(random_program(400 + seed, 300, RandomMode::kMixedTraps));
  HostPlan plan = random_plan(seed + 40, 30000);
  ProbeCount probes;
  const bool passed = run_probed(bench, program, Traffic{20, 30}, plan, 1, probes);
  bench.report_traps(options.results);
  report_probes(bench, options, probes);
  if (bench.trap_stats().by_cause[kCauseBinary32] == 0) bench.fail("no binary32 trap taken");
  return passed && bench.failures() == 0;
}

// 2-2: dense interrupts at VL 8, each entry within the limit
std::vector<Step> review_2_2_steps(uint32_t seed) {
  std::mt19937 random(seed);
  Step step{review_2_2(), HostPlan{}, Traffic{}};
  step.plan.interrupts = request_cycles(random, 30, 6000, 5, 60);
  return {step};
}

// 2-3: the watchpoint on element 16 with an interrupt before and after group 2 issues
std::vector<Step> review_2_3_steps() {
  std::vector<Step> steps;
  HostPlan plan;
  plan.watchpoints.push_back(watch_word(0x6000 + 4 * 16, true, false));
  plan.hold_request_percent = 50;
  sweep(steps, review_2_3(), plan, 15, 60, 1);
  return steps;
}

// Chained reductions. Each load below faults in its last group while reductions read its
// destination behind it. The loads step a1 by one vector, so a load's fault address is its
// base plus four times the element.
// Values below 2^24 in magnitude, so that a Q31 sum of 64 of them neither saturates nor wraps
void fill_small(Program& program, uint32_t byte_address, uint32_t words, uint32_t seed) {
  std::mt19937 random(seed);
  for (uint32_t i = 0; i < words; ++i) {
    const int32_t value = static_cast<int32_t>(random()) >> 8;
    program.tcm_init.push_back({byte_address / 4 + i, static_cast<uint32_t>(value)});
  }
}

// VMVS of one element, or a RET in its place so that the result count stays
Command scalar(bool with_vmvs, uint32_t vs1, uint32_t elem) {
  return with_vmvs ? vmvs(vs1, elem) : ret(0x5EED0000u | vs1 << 8 | elem);
}

Command reduce(uint32_t func, uint32_t vd, uint32_t vs1, bool q15, int sat = -1) {
  PermOptions options;
  options.q15 = q15;
  options.sat = sat;
  return perm(func, vd, vs1, 0, 0, options);
}

// Four loads and their reductions, every reduction in both formats, and results (VMVS, or RET
// in its place) taken across the traps. Load 3 strides 64 bytes, so every element sits in one
// bank and its groups arrive slowly. Load 4 runs at VL 61, so its last group holds lanes 56
// to 60.
Program chained_reduction(const std::string& name, bool with_vmvs) {
  Program p;
  p.name = name;
  fill(p, 0xA000, 64, 101);
  fill_small(p, 0xA100, 64, 102);
  fill(p, 0xA200, 64, 103);
  for (uint32_t elem = 0; elem < kElems; ++elem) {
    fill(p, 0xC000 + 64 * elem, 1, 105 + elem);
  }
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, 0xA000));
  c.push_back(seta(2, 0xB000));
  c.push_back(seta(3, 0xC000));
  c.push_back(ret(0x5EED0001));
  c.push_back(ret(0x5EED0002));

  c.push_back(vld(8, 1, kUnitStride, false, true, 256));
  c.push_back(reduce(kVredsum, 9, 8, false, 1));
  c.push_back(scalar(with_vmvs, 9, 5));
  c.push_back(reduce(kVredmax, 10, 8, false));
  c.push_back(reduce(kVredsum, 11, 8, true, 0));

  c.push_back(vld(12, 1, kUnitStride, false, true, 256));
  c.push_back(reduce(kVredmin, 13, 12, true));
  c.push_back(reduce(kVredsum, 14, 12, false, 1));
  c.push_back(scalar(with_vmvs, 14, 63));
  c.push_back(ret(0x5EED0003));

  c.push_back(vld(15, 3, kStrided, false, false, 0, 64));
  c.push_back(reduce(kVredmax, 16, 15, true));
  c.push_back(reduce(kVredmin, 17, 15, false));
  c.push_back(scalar(with_vmvs, 17, 0));

  c.push_back(setvl(61));
  c.push_back(vld(18, 1, kUnitStride, false, true, 256));
  c.push_back(reduce(kVredsum, 19, 18, true, 1));
  c.push_back(reduce(kVredmax, 20, 18, false));
  c.push_back(scalar(with_vmvs, 19, 60));
  c.push_back(scalar(with_vmvs, 20, 61));

  c.push_back(setvl(64));
  for (uint32_t reg = 9; reg <= 20; ++reg) {
    if (reg != 12 && reg != 15 && reg != 18) {
      c.push_back(vst(reg, 2, kUnitStride, false, true, 256));
    }
  }
  c.push_back(geta(1));
  return p;
}

// Regions on element 61 of load 1, 56 of load 2, 63 of load 3 and 60 of load 4
HostPlan reduction_regions() {
  HostPlan plan;
  plan.regions.push_back(deny(0xA000 + 4 * 61, 1, true, false));
  plan.regions.push_back(deny(0xA100 + 4 * 56, 1, true, false));
  plan.regions.push_back(deny(0xC000 + 64 * 63, 1, true, false));
  plan.regions.push_back(deny(0xA200 + 4 * 60, 1, true, false));
  return plan;
}

// Watchpoints on element 63 of load 1 and element 60 of load 4. The second compares only the
// offset inside a 256-byte block, so it also matches element 60 of loads 1 and 2, and load 1
// traps twice.
HostPlan reduction_watchpoints() {
  HostPlan plan;
  plan.watchpoints.push_back(watch_word(0xA000 + 4 * 63, true, false));
  plan.watchpoints.push_back(Watchpoint{4 * 60, 0xFCu, true, true, false});
  return plan;
}

// A binary32 producer feeding reductions. The VFMUL overflows at element 60 and the VQCVTF
// clamps element 62, which raises invalid, both with the trap enabled. VREDMAX reads the
// binary32 words as Q31, VREDSUM and VREDMIN read the Q31 conversions.
Program binary32_reduction(const std::string& name) {
  Program p;
  p.name = name;
  std::mt19937 random(106);
  for (uint32_t elem = 0; elem < kElems; ++elem) {
    const uint32_t fraction = static_cast<uint32_t>(random()) & 0x7FFFFF;
    const uint32_t sign = static_cast<uint32_t>(random()) & 0x80000000u;
    p.vreg_init.push_back({1, elem, elem == 60 ? 0x7F400000u : 0x3FC00000u | fraction});
    p.vreg_init.push_back({2, elem, 0x40000000u | (fraction >> 3)});
    p.vreg_init.push_back({3, elem, sign | (elem == 62 ? 0x40000000u : 0x3E000000u | fraction)});
  }
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(setmode(mode_bits(kHalfEven, true, kFloatNearest, false, true, true)));
  c.push_back(vfp(kVfmul, 4, 1, 2, 0));
  c.push_back(reduce(kVredmax, 5, 4, false));
  c.push_back(vfp(kVqcvtf, 6, 3, 0, 0));
  c.push_back(reduce(kVredsum, 7, 6, false, 1));
  c.push_back(reduce(kVredmin, 8, 6, true));
  c.push_back(ret(0x5EED0005));
  c.push_back(setmode(mode_bits(kHalfEven, true)));
  c.push_back(seta(1, 0x6000));
  for (uint32_t reg = 4; reg <= 8; ++reg) c.push_back(vst(reg, 1, kUnitStride, false, true, 256));
  return p;
}

// Three loop levels, each body with a load and a reduction on it. The innermost reduction is
// the last entry of all three bodies, so it steps every level. A GETA in the outer body returns
// a result in each of its two iterations.
Program loop_reduction(const std::string& name) {
  Program p;
  p.name = name;
  fill(p, 0x6000, 2 * 64, 107);
  fill_small(p, 0x7000, 6 * 64, 108);
  fill(p, 0x8000, 12 * 64, 109);
  set_register(p, 10, 110);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, 0x6000));
  c.push_back(seta(2, 0x7000));
  c.push_back(seta(3, 0x8000));
  c.push_back(seta(4, 0x9000));
  c.push_back(loop(2, 11));
  c.push_back(vld(4, 1, kUnitStride, false, true, 256));
  c.push_back(reduce(kVredmax, 5, 4, false));
  c.push_back(geta(1));
  c.push_back(loop(3, 7));
  c.push_back(vst(10, 4, kUnitStride, false, true, 256));
  c.push_back(vld(6, 2, kUnitStride, false, true, 256));
  c.push_back(reduce(kVredsum, 7, 6, true, 0));
  c.push_back(loop(2, 3));
  c.push_back(vld(8, 3, kUnitStride, false, true, 256));
  c.push_back(reduce(kVredmin, 9, 8, true));
  c.push_back(reduce(kVredsum, 10, 8, false, 1));
  for (uint32_t reg : {5u, 7u, 9u, 10u}) c.push_back(vst(reg, 4, kUnitStride, false, true, 256));
  c.push_back(geta(3));
  return p;
}

// The last outer iteration (outer load 1), the last middle iteration of the first and of the
// last outer iteration (middle loads 2 and 5), the last inner iteration of the second middle
// iteration (inner load 3) and the very last inner iteration (inner load 11)
HostPlan loop_reduction_faults() {
  HostPlan plan;
  plan.regions.push_back(deny(0x6000 + 256 + 4 * 60, 1, true, false));
  plan.regions.push_back(deny(0x8000 + 3 * 256 + 4 * 62, 1, true, false));
  plan.regions.push_back(deny(0x8000 + 11 * 256 + 4 * 57, 1, true, false));
  plan.watchpoints.push_back(watch_word(0x7000 + 2 * 256 + 4 * 63, true, false));
  plan.watchpoints.push_back(watch_word(0x7000 + 5 * 256 + 4 * 58, true, false));
  return plan;
}

// A VMVS of the last element of a register that a load is writing
Program vmvs_behind_load() {
  Program p;
  p.name = "trap_vmvs_behind_load";
  fill(p, 0xA000, 64, 114);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, 0xA000));
  c.push_back(seta(2, 0xB000));
  c.push_back(vld(12, 1));
  c.push_back(vmvs(12, 63));
  c.push_back(vst(12, 2));
  return p;
}

// A VMVS with a reduction of the same source behind it, and a store of the reduction
Program vmvs_before_reduction() {
  Program p;
  p.name = "trap_vmvs_before_reduction";
  set_register(p, 8, 113);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(2, 0xB000));
  c.push_back(vmvs(8, 5));
  c.push_back(reduce(kVredmax, 10, 8, false));
  c.push_back(vst(10, 2));
  c.push_back(ret(0x5EED0004));
  return p;
}

// VREDMAX v15, v29 at VL 64, SETA and a VMVS of element 2 of v6, which waits behind the
// reduction. Twelve NOPs follow, or in the loop form an 18-entry LOOP of count 0 over NOPs.
Program vmvs_after_reduction(bool skipped_loop) {
  Program p;
  p.name = skipped_loop ? "trap_vmvs_after_reduction_loop" : "trap_vmvs_after_reduction";
  set_register(p, 6, 115);
  set_register(p, 29, 116);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(reduce(kVredmax, 15, 29, false));
  c.push_back(seta(6, 0x8000));
  c.push_back(vmvs(6, 2));
  if (skipped_loop) c.push_back(loop(0, 18));
  for (int count = 0; count < (skipped_loop ? 18 : 12); ++count) c.push_back(nop());
  return p;
}

}  // namespace

// Every step must take exactly its faults, and a case with interrupts must take some
bool run_counted_steps(TopBench& bench, const Options& options, const std::vector<Step>& steps,
                       const FaultCounts& per_step) {
  const TrapStats before = bench.trap_stats();
  bool interrupts = false;
  for (const Step& step : steps) interrupts = interrupts || !step.plan.interrupts.empty();
  const bool passed = run_steps(bench, options, steps);
  const TrapStats& after = bench.trap_stats();
  auto taken = [&](uint32_t cause) { return after.by_cause[cause] - before.by_cause[cause]; };
  bench.expect_equal("protection traps", per_step.protection * steps.size(),
                     taken(kCauseProtection));
  bench.expect_equal("binary32 traps", per_step.binary32 * steps.size(), taken(kCauseBinary32));
  bench.expect_equal("watchpoint traps", per_step.watchpoint * steps.size(),
                     taken(kCauseWatchpoint));
  if (interrupts && taken(kCauseInterrupt) == 0) bench.fail("no interrupt trap taken");
  return passed && bench.failures() == 0;
}

namespace {

enum class Request { kInterrupt, kHalt, kAbort };

constexpr uint32_t kRequestCause[] = {kCauseInterrupt, kCauseHalt, kCauseAbort};
const char* const kRequestName[] = {"interrupt", "halt", "abort"};

// The first request after each reset, timed from its detection as the ports show it: the cycle
// after the edge that samples irq_req_i high, or after the access phase of a CTRL write with
// HALT or ABORT. An interrupt or halt entry ends when STATUS shows TRAPPED or HALTED, and the
// record must change in that cycle too. An abort entry raises neither, so it ends in the cycle
// in which TRAP_CAUSE first reads cause 6. The harness holds every entry to the limit itself,
// interrupts and halts by irq_o and aborts by the record, so the figures here are a second
// measurement of the same entries.
class EntryTimer : public PortAgent {
 public:
  explicit EntryTimer(TopBench& bench) : bench_(bench) {}

  void sample() override {
    Vtb_top& top = bench_.dut();
    const uint64_t now = bench_.cycle();
    if (!top.rst_ni) {
      if (open_) bench_.fail(what() + ", no entry end before the reset");
      seen_ = false;
      open_ = false;
      return;
    }
    if (!seen_) {
      detect(top, now);
    } else if (open_ && now >= detection_) {
      watch(now);
    }
  }
  void drive() override {}

  uint64_t timed(Request request) const { return count_[index(request)]; }
  uint64_t last_entry() const { return last_; }

  void report(const Options& options) {
    char line[320];
    std::snprintf(line, sizeof line,
                  "%s entries from detection to STATUS or TRAP_CAUSE: interrupt worst %llu over "
                  "%llu, halt worst %llu over %llu, abort worst %llu over %llu, limit %llu\n",
                  options.test.c_str(), count(worst_[0]), count(count_[0]), count(worst_[1]),
                  count(count_[1]), count(worst_[2]), count(count_[2]), count(kEntryLimit));
    std::fputs(line, stdout);
    if (FILE* file = std::fopen(options.results.c_str(), "a")) {
      std::fputs(line, file);
      std::fclose(file);
    } else {
      bench_.fail("cannot write " + options.results);
    }
    if (open_) bench_.fail(what() + ", no entry end at the end of the case");
  }

 private:
  static size_t index(Request request) { return static_cast<size_t>(request); }
  static unsigned long long count(uint64_t value) {
    return static_cast<unsigned long long>(value);
  }

  void detect(Vtb_top& top, uint64_t now) {
    if (top.irq_req_i) {
      request_ = Request::kInterrupt;
    } else if (bench_.ctrl_access(NVP_CTRL_ABORT)) {
      request_ = Request::kAbort;
    } else if (bench_.ctrl_access(NVP_CTRL_HALT)) {
      request_ = Request::kHalt;
    } else {
      return;
    }
    seen_ = true;
    open_ = true;
    detection_ = now + 1;
  }

  void watch(uint64_t now) {
    const uint32_t status = bench_.prdata_at(NVP_REG_STATUS, true);
    const uint32_t cause = bench_.prdata_at(NVP_REG_TRAP_CAUSE, true) & NVP_TRAP_CAUSE_MASK;
    const uint32_t stopped = status & (NVP_STATUS_TRAPPED | NVP_STATUS_HALTED);
    const uint64_t latency = now - detection_;
    if (!stopped && cause == 0) {
      if (latency > 4 * kEntryLimit) {
        bench_.fail(what() + ", no entry end within " + std::to_string(latency) + " cycles");
        open_ = false;
      }
      return;
    }

    open_ = false;
    last_ = latency;
    const size_t at = index(request_);
    count_[at]++;
    worst_[at] = std::max(worst_[at], latency);
    const uint32_t want = kRequestCause[at];
    uint32_t want_stopped = want == kCauseHalt ? NVP_STATUS_HALTED : NVP_STATUS_TRAPPED;
    if (request_ == Request::kAbort) want_stopped = 0;
    bench_.expect_equal(what() + ", TRAP_CAUSE cause at the entry end", want, cause);
    bench_.expect_equal(what() + ", STATUS.TRAPPED and HALTED at the entry end", want_stopped,
                        stopped);
  }

  std::string what() const {
    return std::string(kRequestName[index(request_)]) + " detected in cycle " +
           std::to_string(detection_);
  }

  TopBench& bench_;
  bool seen_ = false;
  bool open_ = false;
  Request request_ = Request::kInterrupt;
  uint64_t detection_ = 0;
  uint64_t last_ = 0;
  uint64_t count_[3] = {};
  uint64_t worst_[3] = {};
};

HostPlan request_at(Request request, uint64_t delay) {
  HostPlan plan;
  if (request == Request::kInterrupt) plan.interrupts.push_back(delay);
  if (request == Request::kHalt) plan.halts.push_back(delay);
  if (request == Request::kAbort) plan.abort_at_cycle = delay;
  return plan;
}

// The program under one request per run, at every cycle from first to last after load() and
// for each of the three requests. Each run must take exactly that request's trap. An aborted
// run is probed and then runs the program again from the state it left.
bool entry_sweep(TopBench& bench, const Options& options, const Program& program,
                 uint64_t first, uint64_t last) {
  EntryTimer timer(bench);
  bench.attach(&timer);
  Program again = program;
  again.name = program.name + "_again";
  again.tcm_init.clear();
  again.vreg_init.clear();

  bool passed = true;
  ProbeCount probes;
  for (Request request : {Request::kInterrupt, Request::kHalt, Request::kAbort}) {
    const std::string name = kRequestName[static_cast<size_t>(request)];
    const uint32_t cause = kRequestCause[static_cast<size_t>(request)];
    for (uint64_t delay = first; delay <= last && bench.failures() < kHarnessFailureLimit;
         ++delay) {
      const int failures = bench.failures();
      const TrapStats before = bench.trap_stats();
      const uint64_t timed = timer.timed(request);
      const HostPlan plan = request_at(request, delay);
      if (request == Request::kAbort) {
        start(bench);
        bench.load(with_readout(program), Traffic{}, false, plan);
        passed = bench.run(kCycleBound) && passed;
        if (!bench.aborted()) bench.fail("no abort at cycle " + std::to_string(delay));
        passed = probe_abort_point(bench, probes) && passed;
        bench.append(again);
        passed = bench.run(kCycleBound) && passed;
      } else {
        passed = run_probed(bench, with_readout(program), Traffic{}, plan, 1, probes) && passed;
      }

      const TrapStats& after = bench.trap_stats();
      bench.expect_equal(name + " run, traps taken", 1, after.total() - before.total());
      bench.expect_equal(name + " run, traps of cause " + std::to_string(cause), 1,
                         after.by_cause[cause] - before.by_cause[cause]);
      if (timer.timed(request) == timed) bench.fail(name + " run, no entry timed");
      if (bench.failures() == failures) continue;
      std::printf("%s of %s at cycle %llu after load failed, entry %llu cycles\n", name.c_str(),
                  program.name.c_str(), static_cast<unsigned long long>(delay),
                  static_cast<unsigned long long>(timer.last_entry()));
    }
  }
  bench.detach(&timer);
  bench.report_traps(options.results);
  report_probes(bench, options, probes);
  timer.report(options);
  return passed && bench.failures() == 0;
}

// The program alone with COUNT5 cleared at load and read at the first trap, which shows how
// many groups the permute unit took before the producer's fault. The case fails when none did,
// because then no reduction was reading the earlier groups.
bool permute_groups_before_trap(TopBench& bench, const Options& options, const Step& step) {
  start(bench);
  bench.apb_write(NVP_REG_COUNT_CTRL, NVP_COUNT_CTRL_CLEAR);
  bench.load(with_readout(step.program), step.traffic, false, step.plan);
  const uint64_t limit = bench.cycle() + 20000;
  while (!bench.trap_seen() && bench.cycle() < limit) bench.tick();
  uint32_t groups = 0;
  if (bench.trap_seen()) {
    groups = bench.apb_read(NVP_REG_COUNT(NVP_COUNT_PERM));
  } else {
    bench.fail("no trap within 20000 cycles");
  }
  uint64_t probed = 0;
  bool passed = bench.run(kCycleBound);
  passed = probe_accumulators(bench, probed) && passed;

  char line[200];
  std::snprintf(line, sizeof line, "%s permute groups taken before the first trap %u\n",
                options.test.c_str(), groups);
  std::fputs(line, stdout);
  if (FILE* file = std::fopen(options.results.c_str(), "a")) {
    std::fputs(line, file);
    std::fclose(file);
  } else {
    bench.fail("cannot write " + options.results);
  }
  if (groups == 0) bench.fail("no permute group taken before the first trap");
  return passed && bench.failures() == 0;
}

// The faults alone, then with slow results, then under an interrupt at every few cycles of a
// sweep, a third of them held through the resume
std::vector<Step> reduction_steps(const Program& program, const HostPlan& faults,
                                  uint64_t last_delay, uint64_t every) {
  std::vector<Step> steps;
  steps.push_back(Step{program, faults, Traffic{}});
  steps.push_back(Step{program, faults, Traffic{0, 60}});
  HostPlan held = faults;
  held.hold_request_percent = 30;
  sweep(steps, program, held, 10, last_delay, every);
  return steps;
}

// Interrupts at seeded cycles, one to three per run, across the whole program
std::vector<Step> random_interrupt_steps(const Program& program, const HostPlan& faults,
                                         uint32_t seed, int runs, uint64_t last_delay) {
  std::mt19937 random(seed);
  std::vector<Step> steps;
  for (int run = 0; run < runs; ++run) {
    Step step{program, faults, Traffic{static_cast<int>(random() % 30),
                                       static_cast<int>(random() % 50)}};
    for (uint32_t count = 1 + random() % 3; count > 0; --count) {
      step.plan.interrupts.push_back(10 + random() % last_delay);
    }
    std::sort(step.plan.interrupts.begin(), step.plan.interrupts.end());
    steps.push_back(step);
  }
  return steps;
}

// An independent VSLUP by 9 right behind a load or store that faults at element, then a
// VSPLAT and more permute instructions. None of the slide's outputs can write while the
// faulting instruction is the horizon, so its eight groups fill all eight slots of the staging
// buffer. A VSPLAT keeps no element and needs no slot, so the permute unit still takes its
// first group once the slide has all its inputs, and the slide's outputs move to the drain.
// Each VFMUL ahead of the load holds the horizon for a few more cycles, because with TRAP_OVF
// set its groups clear at rounding.
Program perm_drain(uint32_t element, uint32_t holders, bool store) {
  Program p;
  p.name = "trap_perm_drain_" + std::string(store ? "store_" : "load_") + std::to_string(holders) +
           "_" + std::to_string(element);
  fill(p, 0xA000, 64, 121);
  for (uint32_t reg = 16; reg <= 19; ++reg) set_register(p, reg, 106 + reg);
  std::mt19937 random(125);
  for (uint32_t elem = 0; elem < kElems; ++elem) {
    p.vreg_init.push_back({1, elem, 0x3FC00000u | (static_cast<uint32_t>(random()) & 0x7FFFFF)});
    p.vreg_init.push_back({2, elem, 0x40000000u | (static_cast<uint32_t>(random()) & 0x7FFFFF)});
  }

  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, 0xA000));
  c.push_back(seta(2, 0xB000));
  if (holders > 0) c.push_back(setmode(mode_bits(kHalfEven, true, kFloatNearest, false, true)));
  for (uint32_t holder = 0; holder < holders; ++holder) {
    c.push_back(vfp(kVfmul, 4 + holder, 1, 2, 0));
  }
  c.push_back(store ? vst(17, 1) : vld(8, 1));
  c.push_back(perm(kVslup, 10, 16, 17, 9));
  c.push_back(vsplat(12, 0x5A5A0000u | element));
  c.push_back(perm(kVmv, 24, 18, 0, 0));
  c.push_back(perm(kVzip, 13, 16, 19, 0));
  c.push_back(perm(kVsldn, 15, 17, 18, 3));
  c.push_back(vbfly(20, 18, 19, 4));
  c.push_back(perm(kVslup, 22, 19, 16, 17));
  if (holders > 0) c.push_back(setmode(mode_bits(kHalfEven, true)));

  std::vector<uint32_t> written = {10, 12, 13, 14, 15, 20, 21, 22, 24};
  if (!store) written.push_back(8);
  for (uint32_t holder = 0; holder < holders; ++holder) written.push_back(4 + holder);
  for (uint32_t reg : written) c.push_back(vst(reg, 2, kUnitStride, false, true, 256));
  c.push_back(vld(23, 1));
  c.push_back(vst(23, 2));
  return p;
}

// Faults from the last element down to group 4, so that the squash lands at several points of
// the slide's drain, and watchpoint runs for each count of horizon holders. A watchpoint stays
// armed, so the load of the same words at the end of the program traps on it again.
std::vector<Step> perm_drain_steps(bool watch) {
  std::vector<Step> steps;
  for (uint32_t holders = 0; holders <= 2; ++holders) {
    for (bool store : {false, true}) {
      if (watch && store) continue;
      std::vector<uint32_t> elements = {63, 60, 57, 56, 50, 47, 40, 33};
      if (watch) elements = {63, 45};
      for (uint32_t element : elements) {
        Step step{perm_drain(element, holders, store), HostPlan{}, Traffic{}};
        if (watch) {
          step.plan.watchpoints.push_back(watch_word(0xA000 + 4 * element, true, false));
        } else {
          step.plan.regions.push_back(deny(0xA000 + 4 * element, 1, !store, store));
        }
        steps.push_back(step);
      }
    }
  }
  return steps;
}

// ABORT while running and while trapped, each followed by the accumulator probe and a program
// that must run normally
bool trap_abort(TopBench& bench, const Options& options) {
  Program after = random_program(300, 60);
  after.name = "after_abort";
  after.tcm_init.clear();
  after.vreg_init.clear();

  bool passed = true;
  ProbeCount probes;
  for (uint64_t at : {300u, 1200u, 2500u}) {
    HostPlan plan = random_plan(options.seed + static_cast<uint32_t>(at), 6000);
    plan.abort_at_cycle = at;
    start(bench);
    bench.load(with_readout(random_program(301 + static_cast<uint32_t>(at), 300)),
               Traffic{20, 30}, false, plan);
    passed = bench.run(kCycleBound) && passed;
    if (!bench.aborted()) bench.fail("no abort at cycle " + std::to_string(at));
    passed = probe_abort_point(bench, probes) && passed;
    bench.append(after);
    passed = bench.run(kCycleBound) && passed;
  }
  for (int trap : {1, 4}) {
    HostPlan plan = random_plan(options.seed + 7 + static_cast<uint32_t>(trap), 8000);
    plan.abort_at_trap = trap;
    start(bench);
    bench.load(with_readout(random_program(310 + static_cast<uint32_t>(trap), 300)),
               Traffic{20, 30}, false, plan);
    passed = bench.run(kCycleBound) && passed;
    if (!bench.aborted()) bench.fail("no abort at trap " + std::to_string(trap));
    passed = probe_abort_point(bench, probes) && passed;
    bench.append(after);
    passed = bench.run(kCycleBound) && passed;
  }
  bench.report_traps(options.results);
  report_probes(bench, options, probes);
  return passed && bench.failures() == 0;
}

// ABORT while a slow strided load is the horizon. Two strided loads to one bank go first, and a
// VFADD of the second waits in the FMA queue with a younger VFADD behind it. A younger VADD has
// issued the groups the horizon load has issued, so its destination groups of v7 are clear when
// the squash drops them. The programs after the abort take those window slots again, and the
// second one also reads and writes v7. The accumulators are set to v1 squared first, and the
// VMAC at the end, which waits behind the loads, is squashed by every abort of the sweep.
Program abort_queues_before() {
  Program p;
  p.name = "abort_queues";
  fill(p, 0x6000, 0x400, 91);
  set_register(p, 1, 92);
  set_register(p, 7, 93);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(vmacs(0, 1, 1, 0, kSrcVector));
  c.push_back(seta(1, 0x6000));
  c.push_back(seta(2, 0x6004));
  c.push_back(vld(3, 1, kStrided, false, false, 0, 64));
  c.push_back(vld(5, 1, kStrided, false, false, 0, 64));
  c.push_back(vfp(kVfadd, 9, 5, 5, 0));
  c.push_back(vld(4, 2, kStrided, false, false, 0, 64));
  c.push_back(valu(kVadd, 7, 1, 1, kSrcVector));
  c.push_back(vfp(kVfadd, 10, 1, 1, 0));
  c.push_back(vst(9, 1));
  c.push_back(vmac(0, 4, 1, 0, kSrcVector));
  return p;
}

Program abort_queues_slots() {
  Program p;
  p.name = "abort_queues_slots";
  auto& c = p.commands;
  c.push_back(valu(kVadd, 11, 1, 1, kSrcVector));
  c.push_back(valu(kVadd, 13, 1, 1, kSrcVector));
  c.push_back(valu(kVadd, 14, 1, 11, kSrcVector));
  c.push_back(vfp(kVfadd, 12, 1, 1, 0));
  c.push_back(seta(5, 0x7000));
  c.push_back(vst(14, 5, kUnitStride, false, true, 256));
  c.push_back(vst(12, 5));
  c.push_back(ret(0x5A));
  return p;
}

Program abort_queues_ready() {
  Program p;
  p.name = "abort_queues_ready";
  auto& c = p.commands;
  c.push_back(valu(kVadd, 11, 1, 1, kSrcVector));
  c.push_back(valu(kVadd, 7, 7, 1, kSrcVector));
  c.push_back(seta(5, 0x7000));
  c.push_back(vfp(kVfadd, 12, 1, 1, 0));
  c.push_back(vst(7, 5, kUnitStride, false, true, 256));
  c.push_back(vst(11, 5, kUnitStride, false, true, 256));
  c.push_back(vst(12, 5));
  c.push_back(ret(0x5A));
  return p;
}

bool trap_abort_queues(TopBench& bench, const Options& options) {
  bool passed = true;
  ProbeCount probes;
  for (bool ready : {false, true}) {
    for (uint64_t at = 10; at <= 190; at += 12) {
      HostPlan plan;
      plan.abort_at_cycle = at;
      start(bench);
      bench.load(abort_queues_before(), Traffic{}, false, plan);
      passed = bench.run(kCycleBound) && passed;
      if (!bench.aborted()) bench.fail("no abort at cycle " + std::to_string(at));
      const bool set = bench.model()->commits() >= kClearCommits;
      bench.append(ready ? abort_queues_ready() : abort_queues_slots());
      passed = bench.run(kCycleBound) && passed;

      // The programs after the abort leave the accumulators alone, so probing after them also
      // catches a squashed VMAC that lands late
      if (set) {
        passed = probe_abort_point(bench, probes) && passed;
      } else {
        probes.skipped++;
      }
    }
  }
  bench.report_traps(options.results);
  report_probes(bench, options, probes);
  return passed && bench.failures() == 0;
}

// Reset while an interrupt entry runs and right after a RESUME, a read of TRAP_CAUSE and a
// transfer on every other port held through the release, and the whole program again. A reset
// leaves the accumulators unknown, so the program after it clears them, adds v1 times v2 and
// reads them out.
bool trap_reset(TopBench& bench, const Options& options) {
  Program program = review_2_2();
  HostPlan plan;
  int in_entry = 0;

  auto after_reset = [&bench, &program, &plan]() {
    ResetProbe probe;
    probe.apb_addr = NVP_REG_TRAP_CAUSE;
    probe.apb_expected = 0;
    probe.where = "after a reset in a trap, ";
    bool passed = release_after_trap(bench, probe);
    bench.check_reset_state();
    Program again = program;
    again.commands.push_back(vmac(0, 1, 2, 0, kSrcVector));
    bench.load(with_readout(again), Traffic{}, false, plan);
    return bench.run(kCycleBound) && passed;
  };

  bool passed = true;
  for (uint32_t delay = 0; delay < 12; delay++) {
    start(bench);
    bench.load(program, Traffic{}, false, plan);
    for (int count = 0; count < 40; count++) bench.tick();
    bench.raise_interrupt();
    for (uint32_t count = 0; count <= delay; count++) bench.tick();
    if (!bench.trap_seen()) in_entry++;
    bench.set_reset(true);
    for (int count = 0; count < 3; count++) bench.tick();
    passed = after_reset() && passed;
  }
  if (in_entry == 0) bench.fail("no reset landed inside an entry");

  // Reset one to eight cycles after the RESUME write
  program = review_r3();
  plan.regions.push_back(deny(0x6000 + 4 * 18, 1, true, false));
  for (uint32_t delay = 1; delay <= 8; delay++) {
    start(bench);
    bench.load(program, Traffic{}, false, plan);
    bench.plan().reset_after_resume = static_cast<int>(delay);
    bench.run(kCycleBound);
    if (!bench.reset_hit()) bench.fail("no trap to reset after");
    passed = after_reset() && passed;
  }
  bench.report_traps(options.results);
  return passed && bench.failures() == 0;
}

}  // namespace

void add_trap_cases(std::map<std::string, Case>& all) {
  for (uint32_t seed = 1; seed <= kTrapSeeds; seed++) {
    all["trap_random_" + std::to_string(seed)] = [seed](TopBench& bench, const Options& options) {
      return trap_random(bench, options, seed);
    };
  }
  all["trap_fir"] = [](TopBench& bench, const Options& options) {
    return trap_fir(bench, options, false);
  };
  all["trap_fir_piled"] = [](TopBench& bench, const Options& options) {
    return trap_fir(bench, options, true);
  };
  all["trap_random_3_piled"] = [](TopBench& bench, const Options& options) {
    return trap_random(bench, options, 3, true);
  };

  using Steps = std::function<std::vector<Step>(uint32_t)>;
  const std::vector<std::pair<std::string, Steps>> directed = {
      {"trap_last_iterations",
       [](uint32_t seed) { return with_interrupts(last_iterations(), seed); }},
      {"trap_last_element_wrap",
       [](uint32_t seed) { return with_interrupts(last_element_wrap(), seed); }},
      {"trap_circular_wrap", [](uint32_t seed) { return with_interrupts(circular_wrap(), seed); }},
      {"trap_chained_consumer",
       [](uint32_t seed) { return with_interrupts(chained_consumer(), seed); }},
      {"trap_buffer_fill", buffer_fill_steps},
      {"trap_r1", [](uint32_t) { return r1_steps(); }},
      {"trap_r3", [](uint32_t) { return r3_steps(); }},
      {"trap_r4", [](uint32_t) { return r4_steps(); }},
      {"trap_r5", [](uint32_t) { return r5_steps(); }},
      {"trap_r12", [](uint32_t) { return r12_steps(); }},
      {"trap_2_1", [](uint32_t) { return review_2_1_steps(); }},
      {"trap_2_2", review_2_2_steps},
      {"trap_2_3", [](uint32_t) { return review_2_3_steps(); }},
  };
  for (const auto& [name, steps] : directed) {
    const Steps make = steps;
    all[name] = [make](TopBench& bench, const Options& options) {
      return run_steps(bench, options, make(options.seed + 90));
    };
  }
  all["trap_fp_overflow_group"] = [](TopBench& bench, const Options& options) {
    return run_binary32_steps(bench, options, overflow_at_group_steps(), 1);
  };
  all["trap_fp_full_horizon"] = [](TopBench& bench, const Options& options) {
    return run_steps(bench, options, full_horizon_steps(options.seed + 91));
  };
  all["trap_2_1_binary32"] = [](TopBench& bench, const Options& options) {
    return run_binary32_steps(bench, options, review_2_1_binary32_steps(), 4);
  };
  for (const Program& program : binary32_trap_programs()) {
    all["fp_" + program.name] = [program](TopBench& bench, const Options& options) {
      return run_binary32_steps(bench, options, binary32_trap_steps(program), 1);
    };
  }
  for (uint32_t seed = 1; seed <= kTrapMixedSeeds; seed++) {
    all["trap_mixed_" + std::to_string(seed)] = [seed](TopBench& bench, const Options& options) {
      return trap_mixed(bench, options, seed);
    };
  }
  all["trap_chained_reduction"] = [](TopBench& bench, const Options& options) {
    const Program program = chained_reduction(options.test, false);
    const bool passed = permute_groups_before_trap(
        bench, options, Step{program, reduction_regions(), Traffic{}});
    const std::vector<Step> steps = reduction_steps(program, reduction_regions(), 300, 3);
    return run_counted_steps(bench, options, steps, FaultCounts{4, 0, 0}) && passed;
  };
  all["trap_chained_reduction_watch"] = [](TopBench& bench, const Options& options) {
    const Program program = chained_reduction(options.test, false);
    const std::vector<Step> steps = reduction_steps(program, reduction_watchpoints(), 300, 3);
    return run_counted_steps(bench, options, steps, FaultCounts{0, 0, 4});
  };
  all["trap_chained_reduction_random"] = [](TopBench& bench, const Options& options) {
    HostPlan both = reduction_regions();
    both.watchpoints = reduction_watchpoints().watchpoints;
    const Program program = chained_reduction(options.test, false);
    const std::vector<Step> steps =
        random_interrupt_steps(program, both, options.seed + 111, 40, 700);
    return run_counted_steps(bench, options, steps, FaultCounts{4, 0, 4});
  };
  all["trap_chained_reduction_binary32"] = [](TopBench& bench, const Options& options) {
    const Program program = binary32_reduction(options.test);
    const bool passed =
        permute_groups_before_trap(bench, options, Step{program, HostPlan{}, Traffic{}});
    const std::vector<Step> steps = reduction_steps(program, HostPlan{}, 120, 2);
    return run_counted_steps(bench, options, steps, FaultCounts{0, 2, 0}) && passed;
  };
  all["trap_chained_reduction_loops"] = [](TopBench& bench, const Options& options) {
    const Program program = loop_reduction(options.test);
    std::vector<Step> steps = reduction_steps(program, loop_reduction_faults(), 240, 4);
    const std::vector<Step> random =
        random_interrupt_steps(program, loop_reduction_faults(), options.seed + 112, 24, 1500);
    steps.insert(steps.end(), random.begin(), random.end());
    return run_counted_steps(bench, options, steps, FaultCounts{3, 0, 2});
  };
  all["trap_vmvs_interrupt"] = [](TopBench& bench, const Options& options) {
    std::vector<Step> steps;
    sweep(steps, vmvs_behind_load(), HostPlan{}, 4, 60, 1);
    sweep(steps, vmvs_before_reduction(), HostPlan{}, 4, 40, 1);
    return run_counted_steps(bench, options, steps, FaultCounts{});
  };
  all["trap_vmvs_after_reduction"] = [](TopBench& bench, const Options& options) {
    return entry_sweep(bench, options, vmvs_after_reduction(false), 4, 40);
  };
  all["trap_vmvs_after_reduction_loop"] = [](TopBench& bench, const Options& options) {
    return entry_sweep(bench, options, vmvs_after_reduction(true), 4, 40);
  };
  all["trap_chained_reduction_vmvs"] = [](TopBench& bench, const Options& options) {
    const Program program = chained_reduction(options.test, true);
    const std::vector<Step> steps = reduction_steps(program, reduction_regions(), 300, 3);
    return run_counted_steps(bench, options, steps, FaultCounts{4, 0, 0});
  };
  all["trap_perm_drain"] = [](TopBench& bench, const Options& options) {
    const bool regions =
        run_counted_steps(bench, options, perm_drain_steps(false), FaultCounts{1, 0, 0});
    const bool watch =
        run_counted_steps(bench, options, perm_drain_steps(true), FaultCounts{0, 0, 2});
    return regions && watch;
  };
  all["trap_abort"] = trap_abort;
  all["trap_abort_queues"] = trap_abort_queues;
  all["trap_reset"] = trap_reset;
}
