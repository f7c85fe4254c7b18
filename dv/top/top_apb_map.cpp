// Top-level cases that read every word of the APB space
#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "nvp_asm.h"
#include "nvp_asm_fp.h"
#include "nvp_asm_vector.h"
#include "nvp_regs.h"
#include "top_cases.h"

using namespace nvp;

namespace {

constexpr uint32_t kMapWords = 1024;
constexpr int kReportedMismatches = 32;
constexpr int kStatusPolls = 4000;
constexpr uint64_t kTrapWait = 20000;
constexpr uint32_t kSettledMask = NVP_STATUS_BUSY | NVP_STATUS_IDLE | NVP_STATUS_QUIESCENT;
constexpr uint32_t kSettled = NVP_STATUS_IDLE | NVP_STATUS_QUIESCENT;

// Named bits of the registers the host writes
constexpr uint32_t kIrqBits = NVP_IRQ_TRAP | NVP_IRQ_HALT | NVP_IRQ_IDLE | NVP_IRQ_ERROR;
constexpr uint32_t kModeBits = 0x7FFF;
constexpr uint32_t kControlBits = 0x7;
constexpr uint32_t kRequestBits = NVP_CTRL_HALT | NVP_CTRL_RESUME | NVP_CTRL_ABORT;
constexpr uint32_t kErrorBits = 0xF;
constexpr uint32_t kFlagBits = 0x1F;

// binary32 operands
constexpr uint32_t kOne = 0x3F800000;
constexpr uint32_t kOneHalf = 0x3FC00000;
constexpr uint32_t kTwo = 0x40000000;
constexpr uint32_t kFour = 0x40800000;
constexpr uint32_t kHuge = 0x7F000000;

// Loop program. The VFMUL reads its b operand from v2 at a3.ADDR, which steps by one per pass,
// so only pass 21 (counting from 0, outer 1, middle 1 and inner 1) reads 4.0 and overflows on
// v1[13].
constexpr uint32_t kLoopVl = 32;
constexpr uint32_t kOuterCount = 2;
constexpr uint32_t kMiddleCount = 3;
constexpr uint32_t kInnerCount = 5;
constexpr uint32_t kOverflowElement = 13;
constexpr uint32_t kTrapPass = 1 * kMiddleCount * kInnerCount + 1 * kInnerCount + 1;
constexpr uint32_t kTrapPosition = 4;
constexpr uint32_t kElementBase = 0xC00;

// MODE written at the end: VL 31, half up, wrap, FRM up, FTZ and TRAP_INV
constexpr uint32_t kFinalMode = 31 | 1u << 7 | 3u << 10 | NVP_MODE_FTZ | NVP_MODE_TRAP_INV;

// ADDR, BASE and LENGTH of a0 to a7. a1 and a2 point into the TCM for the counted load and
// store, and the loop program sets a3.ADDR again.
constexpr std::array<std::array<uint32_t, 3>, kAregs> kAregValues = {{
    {0x5A5AA5A5u, 0x89ABCDEFu, 0x0F1E2D3Cu},
    {0x00004000u, 0xFEDCBA98u, 0x13579BDFu},
    {0x00005000u, 0x2468ACE0u, 0xECA86420u},
    {0x3C3CC3C3u, 0x76543210u, 0xF0E1D2C3u},
    {0xA5A55A5Au, 0x01234567u, 0xC0F0E1D2u},
    {0x0FF00FF0u, 0x9E3779B9u, 0x7F4A7C15u},
    {0xF00FF00Fu, 0x6A09E667u, 0xBB67AE85u},
    {0x12481248u, 0x3C6EF372u, 0xA54FF53Au},
}};

// PROTn and WATCHn words as the host writes them, with the unnamed control bits set
struct HostWords {
  std::array<std::array<uint32_t, 3>, kRegions> region;
  std::array<std::array<uint32_t, 3>, kWatchpoints> watch;
};

// Every region base lies above the TCM, and every watchpoint compares a high address bit that
// is 1 (bit 31 of WATCH0, bit 30 of WATCH1), so no program access meets them.
constexpr HostWords kFirstWords = {
    {{{0x3C965A0Fu, 0xC369A5F1u, ~kControlBits | 7},
      {0xA55A0FF0u, 0x5AA5F00Fu, ~kControlBits | 5},
      {0x6B4CC3A5u, 0x94B33C5Au, ~kControlBits | 3},
      {0xF00F9669u, 0x0FF06997u, ~kControlBits | 6}}},
    {{{0xC3A56B4Cu, 0xF0F0FF0Fu, ~kControlBits | 7},
      {0x5A0F3C96u, 0x4C3AF0F0u, ~kControlBits | 3}}},
};

// Every named bit the other way round
HostWords complement(const HostWords& words) {
  HostWords flipped = words;
  for (auto& region : flipped.region) {
    region = {~region[0], ~region[1], ~kControlBits | (~region[2] & kControlBits)};
  }
  for (auto& watch : flipped.watch) {
    watch = {~watch[0], ~watch[1], ~kControlBits | (~watch[2] & kControlBits)};
  }
  return flipped;
}

// What the map must show
struct MapState {
  uint32_t status = kSettled;
  uint32_t error = 0;
  uint32_t flags = 0;
  uint32_t irq_enable = 0;
  uint32_t irq_status = 0;
  uint32_t mode = kModeReset;
  TrapRecord record{};
  std::array<LoopLevel, kLevels> loop{};
  uint32_t fill = 0;
  bool filling = false;
  std::array<Areg, kAregs> areg{};
  HostWords host{};
  std::array<uint32_t, NVP_COUNTERS> count{};
  bool count0_known = true;
  uint32_t count_ctrl = 0;
};

void take_committed(MapState& state, const Committed& committed) {
  state.mode = committed.mode;
  state.loop = committed.loop;
  state.fill = committed.fill;
  state.filling = committed.filling;
  state.areg = committed.areg;
}

struct MapImage {
  std::array<uint32_t, kMapWords> word{};
  std::array<bool, kMapWords> known{};
};

MapImage image_of(const MapState& state) {
  MapImage image;
  image.known.fill(true);
  auto put = [&image](uint32_t offset, uint32_t value) { image.word[offset / 4] = value; };

  put(NVP_REG_ID, kIdValue);
  put(NVP_REG_STATUS, state.status);
  put(NVP_REG_ERROR, state.error);
  put(NVP_REG_FLAGS, state.flags);
  put(NVP_REG_IRQ_EN, state.irq_enable & kIrqBits);
  put(NVP_REG_IRQ_STATUS, state.irq_status);
  put(NVP_REG_MODE, state.mode & kModeBits);

  // Trap record
  const TrapRecord& record = state.record;
  put(NVP_REG_TRAP_CAUSE,
      (record.cause & NVP_TRAP_CAUSE_MASK) | record.detail << NVP_TRAP_CAUSE_DETAIL_SHIFT |
          record.element << NVP_TRAP_CAUSE_ELEMENT_SHIFT |
          (record.watch_taken ? NVP_TRAP_CAUSE_WATCH_TAKEN : 0) |
          (record.binary32_taken ? NVP_TRAP_CAUSE_FP_TAKEN : 0) |
          (record.scalar_valid ? NVP_TRAP_CAUSE_SCALAR_VALID : 0));
  put(NVP_REG_TRAP_POS, record.point.position | record.point.slot << NVP_TRAP_POS_SLOT_SHIFT |
                            (record.point.from_buffer ? NVP_TRAP_POS_FROM_BUFFER : 0));
  put(NVP_REG_TRAP_SCALAR, record.scalar_valid ? record.scalar : 0);

  // Committed state
  for (uint32_t n = 0; n < kLevels; n++) {
    const LoopLevel& level = state.loop[n];
    put(NVP_REG_LOOP_REMAINING(n), level.remaining | (level.active ? NVP_LOOP_ACTIVE : 0));
    put(NVP_REG_LOOP_START(n), level.start);
    put(NVP_REG_LOOP_LAST(n), level.last);
  }
  put(NVP_REG_FILL, state.fill | (state.filling ? NVP_FILL_FILLING : 0));
  for (uint32_t n = 0; n < kAregs; n++) {
    put(NVP_REG_AREG_ADDR(n), state.areg[n].addr);
    put(NVP_REG_AREG_BASE(n), state.areg[n].base);
    put(NVP_REG_AREG_LENGTH(n), state.areg[n].length);
  }

  // Regions, watchpoints and counters
  for (uint32_t n = 0; n < kRegions; n++) {
    put(NVP_REG_PROT_BASE(n), state.host.region[n][0]);
    put(NVP_REG_PROT_LIMIT(n), state.host.region[n][1]);
    put(NVP_REG_PROT_CONTROL(n), state.host.region[n][2] & kControlBits);
  }
  for (uint32_t n = 0; n < kWatchpoints; n++) {
    put(NVP_REG_WATCH_ADDR(n), state.host.watch[n][0]);
    put(NVP_REG_WATCH_MASK(n), state.host.watch[n][1]);
    put(NVP_REG_WATCH_CONTROL(n), state.host.watch[n][2] & kControlBits);
  }
  for (uint32_t n = 0; n < NVP_COUNTERS; n++) put(NVP_REG_COUNT(n), state.count[n]);
  put(NVP_REG_COUNT_CTRL, state.count_ctrl & NVP_COUNT_CTRL_FREEZE);
  image.known[NVP_REG_COUNT(NVP_COUNT_CYCLES) / 4] = state.count0_known;
  return image;
}

std::string register_name(uint32_t offset) {
  switch (offset) {
    case NVP_REG_ID: return "ID";
    case NVP_REG_CTRL: return "CTRL";
    case NVP_REG_STATUS: return "STATUS";
    case NVP_REG_ERROR: return "ERROR";
    case NVP_REG_FLAGS: return "FLAGS";
    case NVP_REG_IRQ_EN: return "IRQ_EN";
    case NVP_REG_IRQ_STATUS: return "IRQ_STATUS";
    case NVP_REG_MODE: return "MODE";
    case NVP_REG_TRAP_CAUSE: return "TRAP_CAUSE";
    case NVP_REG_TRAP_POS: return "TRAP_POS";
    case NVP_REG_TRAP_SCALAR: return "TRAP_SCALAR";
    case NVP_REG_FILL: return "FILL";
    case NVP_REG_COUNT_CTRL: return "COUNT_CTRL";
    default: break;
  }

  static const char* const kLoopWords[] = {" remaining", ".start", ".last"};
  static const char* const kAregWords[] = {".ADDR", ".BASE", ".LENGTH"};
  static const char* const kRegionWords[] = {".BASE", ".LIMIT", " control"};
  static const char* const kWatchWords[] = {".ADDR", ".MASK", " control"};
  if (offset >= NVP_REG_LOOP_REMAINING(0) && offset < NVP_REG_LOOP_REMAINING(kLevels)) {
    const uint32_t relative = offset - NVP_REG_LOOP_REMAINING(0);
    return "LOOP" + std::to_string(relative / 12) + kLoopWords[relative % 12 / 4];
  }
  if (offset >= NVP_REG_AREG_ADDR(0) && offset < NVP_REG_AREG_ADDR(kAregs)) {
    const uint32_t relative = offset - NVP_REG_AREG_ADDR(0);
    return "A" + std::to_string(relative / 12) + kAregWords[relative % 12 / 4];
  }
  if (offset >= NVP_REG_PROT_BASE(0) && offset < NVP_REG_PROT_BASE(kRegions) && offset % 16 < 12) {
    const uint32_t relative = offset - NVP_REG_PROT_BASE(0);
    return "PROT" + std::to_string(relative / 16) + kRegionWords[relative % 16 / 4];
  }
  if (offset >= NVP_REG_WATCH_ADDR(0) && offset < NVP_REG_WATCH_ADDR(kWatchpoints) &&
      offset % 16 < 12) {
    const uint32_t relative = offset - NVP_REG_WATCH_ADDR(0);
    return "WATCH" + std::to_string(relative / 16) + kWatchWords[relative % 16 / 4];
  }
  if (offset >= NVP_REG_COUNT(0) && offset < NVP_REG_COUNT(NVP_COUNTERS)) {
    return "COUNT" + std::to_string((offset - NVP_REG_COUNT(0)) / 4);
  }
  return "unlisted";
}

bool host_writable(uint32_t offset) {
  const std::string name = register_name(offset);
  return offset == NVP_REG_CTRL || offset == NVP_REG_ERROR || offset == NVP_REG_FLAGS ||
         offset == NVP_REG_IRQ_EN || offset == NVP_REG_IRQ_STATUS || offset == NVP_REG_MODE ||
         offset == NVP_REG_COUNT_CTRL || name.rfind("PROT", 0) == 0 ||
         name.rfind("WATCH", 0) == 0;
}

// Another offset whose expected word the read matches, the likely source of a wrong select
std::string likely_source(const MapImage& expected, uint32_t index, uint32_t actual) {
  if (actual == 0) return "";
  for (uint32_t other = 0; other < kMapWords; other++) {
    if (other != index && expected.known[other] && expected.word[other] == actual) {
      return ", the value expected at " + register_name(4 * other) + " (" + hex(4 * other) + ")";
    }
  }
  return "";
}

// Every word offset read once, in address order. Each mismatch is printed, and the sweep
// counts as one failure, so that the later steps of a case still run.
bool sweep(TopBench& bench, const MapImage& expected, const std::string& when) {
  int mismatches = 0;
  std::string first;
  for (uint32_t index = 0; index < kMapWords; index++) {
    const uint32_t offset = 4 * index;
    const uint32_t actual = bench.apb_read(offset);
    if (!expected.known[index] || actual == expected.word[index]) continue;

    const std::string name = register_name(offset) + " (" + hex(offset) + ")";
    if (mismatches == 0) first = name;
    if (++mismatches <= kReportedMismatches) {
      std::printf("map %s: %s expected %s actual %s%s\n", when.c_str(), name.c_str(),
                  hex(expected.word[index]).c_str(), hex(actual).c_str(),
                  likely_source(expected, index, actual).c_str());
    }
  }
  if (mismatches > 0) {
    bench.fail(when + ": " + std::to_string(mismatches) +
               " words of the APB space differ from the register map, the first at " + first);
  }
  return mismatches == 0;
}

void model_region(TopBench& bench, uint32_t n, const std::array<uint32_t, 3>& region) {
  bench.model()->set_region(static_cast<int>(n),
                            Region{region[0], region[1], (region[2] & NVP_PROT_ENABLE) != 0,
                                   (region[2] & NVP_PROT_DENY_LOAD) != 0,
                                   (region[2] & NVP_PROT_DENY_STORE) != 0});
}

void model_watchpoint(TopBench& bench, uint32_t n, const std::array<uint32_t, 3>& watch) {
  bench.model()->set_watchpoint(static_cast<int>(n),
                                Watchpoint{watch[0], watch[1], (watch[2] & NVP_WATCH_ENABLE) != 0,
                                           (watch[2] & NVP_WATCH_ON_LOAD) != 0,
                                           (watch[2] & NVP_WATCH_ON_STORE) != 0});
}

void write_host_words(TopBench& bench, const HostWords& words, MapState& state) {
  for (uint32_t n = 0; n < kRegions; n++) {
    const auto& region = words.region[n];
    bench.apb_write(NVP_REG_PROT_BASE(n), region[0]);
    bench.apb_write(NVP_REG_PROT_LIMIT(n), region[1]);
    bench.apb_write(NVP_REG_PROT_CONTROL(n), region[2]);
    model_region(bench, n, region);
  }
  for (uint32_t n = 0; n < kWatchpoints; n++) {
    const auto& watch = words.watch[n];
    bench.apb_write(NVP_REG_WATCH_ADDR(n), watch[0]);
    bench.apb_write(NVP_REG_WATCH_MASK(n), watch[1]);
    bench.apb_write(NVP_REG_WATCH_CONTROL(n), watch[2]);
    model_watchpoint(bench, n, watch);
  }
  state.host = words;
}

Program image_program() {
  Program p;
  p.name = "apb_map_image";
  for (uint32_t elem = 0; elem < kElems; elem++) {
    p.vreg_init.push_back({1, elem, elem == kOverflowElement ? kHuge : kOneHalf});
    p.vreg_init.push_back({2, elem, elem == kTrapPass ? kFour : kOne});
    p.vreg_init.push_back({11, elem, 0x40000000u + elem});
    p.vreg_init.push_back({12, elem, 0x40000000u});
    p.vreg_init.push_back({14, elem, 0x00010002u});
    p.vreg_init.push_back({15, elem, 0x00030004u});
    p.vreg_init.push_back({17, elem, kOne});
    p.vreg_init.push_back({18, elem, kTwo});
    p.vreg_init.push_back({25, elem, 0x10000000u});
    p.vreg_init.push_back({26, elem, 0});
    p.vreg_init.push_back({27, elem, 0x10000000u});
  }
  return p;
}

// One instruction per counter at its own VL, so that every group count differs. The Q31 VADD
// saturates on every element, and nothing else raises a flag.
struct CountedStep {
  uint32_t vl;
  Command command;
  uint32_t counter;
};

std::vector<CountedStep> counted_steps() {
  MacOptions q15;
  q15.q15 = true;
  return {
      {64, valu(kVadd, 10, 11, 12, kSrcVector), NVP_COUNT_MAC_Q31},
      {40, valu(kVadd, 13, 14, 15, kSrcVector, 0, q15), NVP_COUNT_MAC_Q15},
      {56, vfp(kVfadd, 16, 17, 18, 0), NVP_COUNT_FMA},
      {24, rot(kVlrot, 20, 25, 26, 27), NVP_COUNT_ROT},
      {16, perm(kVmv, 22, 23, 0, 0), NVP_COUNT_PERM},
      {48, vld(24, 1, kUnitStride, false, true, 0x100), NVP_COUNT_LOAD},
      {8, vst(24, 2, kUnitStride, false, true, -0x40), NVP_COUNT_STORE},
  };
}

Program loop_program() {
  Program p;
  p.name = "apb_map_loops";
  FpOptions element;
  element.ar = 3;
  element.postmod = true;
  element.step = 1;

  auto& c = p.commands;
  c.push_back(setmode(mode_bits(kHalfEven, true, kFloatNearest, false, true)));
  c.push_back(setvl(kLoopVl));
  c.push_back(seta(3, kElementBase));
  c.push_back(loop(kOuterCount, 8));
  c.push_back(valu(kVadd, 5, 5, 6, kSrcVector));
  c.push_back(loop(kMiddleCount, 5));
  c.push_back(valu(kVxor, 9, 9, 6, kSrcVector));
  c.push_back(loop(kInnerCount, 2));
  c.push_back(vfp(kVfmul, 4, 1, 2, 0, kSrcElement, 0, element));
  c.push_back(valu(kVadd, 7, 7, 8, kSrcVector));
  c.push_back(valu(kVor, 9, 9, 8, kSrcVector));
  c.push_back(valu(kVand, 5, 5, 8, kSrcVector));
  c.push_back(setmode(mode_bits(kHalfEven, true)));
  return p;
}

// A few commands sent, committed and settled before anything else is sent. Nothing then waits
// at dispatch, which is what lets STALL_ISSUE, STALL_SYNC and STALL_RESULT be expected at 0.
bool run_alone(TopBench& bench, const std::vector<Command>& commands) {
  Program step;
  step.name = "apb_map_counted";
  step.commands = commands;
  bench.append(step);
  const bool committed = bench.run_to_commit(bench.expected_commits());
  bench.wait_status(kSettledMask, kSettled, kStatusPolls, "after a counted step");
  return committed;
}

bool apb_map_reset(TopBench& bench, const Options&) {
  bench.reset(4);
  MapState state;
  state.count0_known = false;
  bool passed = sweep(bench, image_of(state), "after reset");

  // COUNT0 counts from the cycle after edge 2, when the internal reset ends, and a read returns
  // the count up to two cycles before its access phase
  const uint32_t first = bench.apb_read(NVP_REG_COUNT(NVP_COUNT_CYCLES));
  const uint64_t first_access = bench.cycle() - 1;
  const uint32_t second = bench.apb_read(NVP_REG_COUNT(NVP_COUNT_CYCLES));
  const uint64_t second_access = bench.cycle() - 1;
  bench.expect_equal("COUNT0 after reset, cycles from edge 3 to two before the access phase",
                     first_access - bench.release_cycle() - 3, first);
  bench.expect_equal("COUNT0 between two reads", second_access - first_access,
                     uint32_t(second - first));

  // FREEZE and CLEAR together
  bench.apb_write(NVP_REG_COUNT_CTRL, NVP_COUNT_CTRL_FREEZE | NVP_COUNT_CTRL_CLEAR);
  state.count0_known = true;
  state.count_ctrl = NVP_COUNT_CTRL_FREEZE | NVP_COUNT_CTRL_CLEAR;
  passed = sweep(bench, image_of(state), "after COUNT_CTRL FREEZE and CLEAR") && passed;
  return passed && bench.failures() == 0;
}

// Counted work, then the loop program trapped once and resumed to the end, with the map swept
// while trapped and once idle. False when the run stops before the end of the loops.
bool run_to_loop_end(TopBench& bench, MapState& state, bool& passed) {
  start(bench);
  bench.load(image_program(), Traffic{});
  // load() and append() enable TRAP and HALT for the harness's trap handler
  state.irq_enable = NVP_IRQ_TRAP | NVP_IRQ_HALT;
  write_host_words(bench, kFirstWords, state);

  // Counted work
  bench.apb_write(NVP_REG_COUNT_CTRL, NVP_COUNT_CTRL_CLEAR);
  const uint64_t clear_access = bench.cycle() - 1;
  for (uint32_t n = 0; n < kAregs; n++) {
    passed = run_alone(bench, {setab(n, kAregValues[n][1], kAregValues[n][2])}) && passed;
    passed = run_alone(bench, {seta(n, kAregValues[n][0])}) && passed;
  }
  for (const CountedStep& step : counted_steps()) {
    passed = run_alone(bench, {setvl(step.vl)}) && passed;
    passed = run_alone(bench, {step.command}) && passed;
    state.count[step.counter] += (step.vl + kLanes - 1) / kLanes;
  }

  // Rejections: an undefined unit, and a nested LOOP that runs past the body around it
  passed = run_alone(bench, {Command{uint64_t{6} << 61, 0, 0}}) && passed;
  passed = run_alone(bench, {loop(1, 2), loop(1, 5), nop()}) && passed;

  // FREEZE with every unnamed bit set stops the counters until the end of the case
  bench.apb_write(NVP_REG_COUNT_CTRL, ~NVP_COUNT_CTRL_CLEAR);
  const uint64_t freeze_access = bench.cycle() - 1;
  state.count[NVP_COUNT_CYCLES] = static_cast<uint32_t>(freeze_access - clear_access);
  state.count_ctrl = ~NVP_COUNT_CTRL_CLEAR;
  if (!passed) return false;

  // The loops, first through a copy of the model that resumes its one trap
  bench.append(loop_program());
  const std::unique_ptr<Model> reference = bench.model()->clone();
  Committed last{};
  TrapRecord record{};
  uint32_t trap_flags = 0;
  int traps = 0;
  for (;;) {
    Committed committed{};
    if (reference->commit(committed)) {
      last = committed;
      continue;
    }
    if (!reference->trapped() || traps > 0) break;
    record = reference->trap_record();
    trap_flags = reference->flag_bits();
    traps++;
    reference->resume();
  }

  // The state the program was written to reach, so that the sweeps below are not vacuous
  const uint32_t errors = bench.model()->error_bits();
  const uint32_t final_flags = reference->flag_bits();
  auto construction = [&bench](bool holds, const std::string& what) {
    if (!holds) bench.fail("test construction: in the model, " + what);
  };
  construction(traps == 1 && !reference->trapped(), "the loops do not trap exactly once");
  construction(record.cause == kCauseBinary32 && record.element == kOverflowElement,
               "the trap is not binary32 at element " + std::to_string(kOverflowElement));
  construction(record.point.from_buffer && record.point.position == kTrapPosition,
               "the trap is not from the loop buffer at position " +
                   std::to_string(kTrapPosition));
  construction(record.scalar_valid && record.scalar == kFour, "TRAP_SCALAR is not 4.0");
  construction(record.state.loop[0].active && record.state.loop[0].remaining == 1 &&
                   record.state.loop[1].active && record.state.loop[1].remaining == 2 &&
                   record.state.loop[2].active && record.state.loop[2].remaining == 4,
               "the trapped loop levels do not have 1, 2 and 4 passes left");
  construction(errors == (kErrorUndefined | kErrorOverlap), "ERROR is not UNDEFINED and OVERLAP");
  construction(trap_flags == kFlagSaturation &&
                   final_flags == (kFlagSaturation | kFlagOverflow | kFlagInexact),
               "FLAGS are not saturation at the trap, and overflow and inexact after it");

  // Trapped from the buffer with every level active
  const uint64_t limit = bench.cycle() + kTrapWait;
  while (!bench.trap_seen() && bench.cycle() < limit) bench.tick();
  if (!bench.trap_seen()) {
    bench.fail("no trap within " + std::to_string(kTrapWait) + " cycles of the loop program");
    return false;
  }
  bench.wait_status(NVP_STATUS_QUIESCENT, NVP_STATUS_QUIESCENT, kStatusPolls,
                    "after the trap entry");
  state.status = NVP_STATUS_BUSY | NVP_STATUS_TRAPPED | NVP_STATUS_QUIESCENT;
  state.error = errors;
  state.flags = trap_flags;
  // IDLE has been set since the first counted step went idle
  state.irq_status = NVP_IRQ_TRAP | NVP_IRQ_IDLE | (errors ? NVP_IRQ_ERROR : 0);
  state.record = record;
  take_committed(state, record.state);
  passed = sweep(bench, image_of(state), "trapped in the loops") && passed;

  // Resumed to the end. The handler clears IRQ_STATUS.TRAP.
  if (!bench.handle_trap()) {
    bench.fail("the harness did not resume the trap");
    return false;
  }
  if (!bench.run_to_commit(bench.expected_commits())) return false;
  bench.wait_status(kSettledMask, kSettled, kStatusPolls, "after the loops");
  state.status = kSettled;
  state.flags = final_flags;
  state.irq_status = NVP_IRQ_IDLE | (errors ? NVP_IRQ_ERROR : 0);
  take_committed(state, last);
  passed = sweep(bench, image_of(state), "idle after the loops") && passed;
  return true;
}

bool apb_map_state(TopBench& bench, const Options&) {
  MapState state;
  bool passed = true;
  if (!run_to_loop_end(bench, state, passed)) return false;

  // Every named bit of IRQ_EN, PROTn and WATCHn the other way, a new MODE, and writes that must
  // change nothing: MODE with VL out of range, COUNT_CTRL with FREEZE again, and unnamed bits
  // alone to CTRL and the write-one-to-clear registers
  bench.apb_write(NVP_REG_IRQ_EN, ~(NVP_IRQ_TRAP | NVP_IRQ_HALT));
  state.irq_enable = NVP_IRQ_IDLE | NVP_IRQ_ERROR;
  bench.apb_write(NVP_REG_MODE, ~kModeBits | kFinalMode);
  state.mode = kFinalMode;
  for (uint32_t vl : {0u, 65u, 127u}) {
    bench.apb_write(NVP_REG_MODE, (kFinalMode & ~NVP_MODE_VL_MASK) | vl, 0xF, true);
  }
  write_host_words(bench, complement(kFirstWords), state);
  bench.apb_write(NVP_REG_COUNT_CTRL, ~NVP_COUNT_CTRL_CLEAR);
  bench.apb_write(NVP_REG_CTRL, ~kRequestBits);
  bench.apb_write(NVP_REG_ERROR, ~kErrorBits);
  bench.apb_write(NVP_REG_FLAGS, ~kFlagBits);
  bench.apb_write(NVP_REG_IRQ_STATUS, ~kIrqBits);
  passed = sweep(bench, image_of(state), "after the host's writes") && passed;

  // All ones to every offset the host cannot write
  for (uint32_t offset = 0; offset < 4 * kMapWords; offset += 4) {
    if (!host_writable(offset)) bench.apb_write(offset, ~0u);
  }
  passed = sweep(bench, image_of(state), "after writes to the read-only and unlisted offsets") &&
           passed;

  bench.apb_write(NVP_REG_COUNT_CTRL, ~0u);
  state.count.fill(0);
  state.count_ctrl = ~0u;
  passed = sweep(bench, image_of(state), "after COUNT_CTRL FREEZE and CLEAR") && passed;

  // The usual end-of-run checks, against the MODE written above
  bench.model()->set_mode(kFinalMode);
  return bench.finish() && passed;
}


// Read select

// Listed words that hold a value no other word of the map holds. A select that swaps two of
// them returns a wrong value.
constexpr uint32_t kDistinctWords = 40;
constexpr int kMaxGap = 3;

// prdata_o against the map in single evaluations, with PADDR and, outside a read, PSEL and
// PWRITE set for the evaluation alone. Each mismatch is printed, and a phase counts as one
// failure.
class SelectCheck {
 public:
  SelectCheck(TopBench& bench, const MapImage& expected) : bench_(bench), expected_(expected) {}

  void set_image(const MapImage& expected) { expected_ = expected; }
  void begin(const std::string& phase) {
    phase_ = phase;
    mismatches_ = 0;
    first_.clear();
  }
  uint64_t evaluations() const { return evaluations_; }

  void at(uint32_t addr, bool force_read, const char* cycle) {
    const uint32_t actual = bench_.prdata_at(addr, force_read);
    const uint32_t index = (addr & (4 * kMapWords - 1)) / 4;
    evaluations_++;
    if (!expected_.known[index] || actual == expected_.word[index]) return;

    const std::string name = register_name(4 * index) + " (PADDR " + hex(addr) + ")";
    if (mismatches_ == 0) first_ = name + " in " + cycle;
    if (++mismatches_ <= kReportedMismatches) {
      std::printf("read select, %s, %s: %s expected %s actual %s%s\n", phase_.c_str(), cycle,
                  name.c_str(), hex(expected_.word[index]).c_str(), hex(actual).c_str(),
                  likely_source(expected_, index, actual).c_str());
    }
  }

  // The offset on PADDR, the offsets of the transfers before and after, a neighbour in the
  // select tree, a random word and the same word with byte offset bits set
  void around(uint32_t addr, uint32_t before, uint32_t after, bool force_read, const char* cycle) {
    std::mt19937& rng = bench_.rng();
    at(addr, force_read, cycle);
    at(before, force_read, cycle);
    at(after, force_read, cycle);
    at(addr ^ (4u << rng() % 10), force_read, cycle);
    at(4 * (rng() % kMapWords), force_read, cycle);
    at(addr | (1 + rng() % 3), force_read, cycle);
  }

  void every_offset(bool force_read, const char* cycle) {
    for (uint32_t index = 0; index < kMapWords; index++) at(4 * index, force_read, cycle);
  }

  bool end() {
    if (mismatches_ > 0) {
      bench_.fail(phase_ + ": " + std::to_string(mismatches_) +
                  " evaluations of prdata_o differ from the register map, the first at " + first_);
    }
    return mismatches_ == 0;
  }

 private:
  TopBench& bench_;
  MapImage expected_;
  std::string phase_;
  std::string first_;
  int mismatches_ = 0;
  uint64_t evaluations_ = 0;
};

// One transfer driven a cycle at a time, with prdata_o checked in its setup and access phases.
// During a write PWRITE is lowered for each evaluation, and the map is the one before the write.
bool transfer(TopBench& bench, SelectCheck& check, bool write, uint32_t addr, uint32_t data,
              uint32_t before, uint32_t after, bool every_offset = false) {
  bench.apb_start(write, addr, data, 0xF);
  check.around(addr, before, after, write, write ? "write setup phase" : "read setup phase");
  if (every_offset) check.every_offset(write, write ? "write setup phase" : "read setup phase");
  bench.tick();
  check.around(addr, before, after, write, write ? "write access phase" : "read access phase");
  if (every_offset) check.every_offset(write, write ? "write access phase" : "read access phase");
  bench.tick();

  if (bench.apb_busy()) {
    bench.fail("APB transfer to " + hex(addr) + " still open after its access phase");
    bench.apb_abort();
    return false;
  }
  if (bench.apb_error()) {
    bench.fail("PSLVERR on the APB " + std::string(write ? "write" : "read") + " of " + hex(addr));
    return false;
  }
  return true;
}

std::vector<uint32_t> shuffled_offsets(std::mt19937& rng) {
  std::vector<uint32_t> offsets(kMapWords);
  for (uint32_t index = 0; index < kMapWords; index++) offsets[index] = 4 * index;
  std::shuffle(offsets.begin(), offsets.end(), rng);
  return offsets;
}

// A word for offset that changes no register, except a PROTn or WATCHn word, which takes the
// random value
uint32_t neighbour_word(const MapState& state, uint32_t offset, uint32_t random) {
  switch (offset) {
    case NVP_REG_CTRL: return random & ~kRequestBits;
    case NVP_REG_ERROR: return random & ~kErrorBits;
    case NVP_REG_FLAGS: return random & ~kFlagBits;
    case NVP_REG_IRQ_STATUS: return random & ~kIrqBits;
    case NVP_REG_IRQ_EN: return (random & ~kIrqBits) | (state.irq_enable & kIrqBits);
    case NVP_REG_MODE: return (random & ~kModeBits) | (state.mode & kModeBits);
    case NVP_REG_COUNT_CTRL:
      return (random & ~(NVP_COUNT_CTRL_FREEZE | NVP_COUNT_CTRL_CLEAR)) | NVP_COUNT_CTRL_FREEZE;
    default: return random;
  }
}

// The map and the model after a write of a PROTn or WATCHn word
void take_host_word(TopBench& bench, MapState& state, uint32_t offset, uint32_t value) {
  const std::string name = register_name(offset);
  if (name.rfind("PROT", 0) == 0) {
    const uint32_t n = (offset - NVP_REG_PROT_BASE(0)) / 16;
    state.host.region[n][offset % 16 / 4] = value;
    model_region(bench, n, state.host.region[n]);
  } else if (name.rfind("WATCH", 0) == 0) {
    const uint32_t n = (offset - NVP_REG_WATCH_ADDR(0)) / 16;
    state.host.watch[n][offset % 16 / 4] = value;
    model_watchpoint(bench, n, state.host.watch[n]);
  }
}

bool apb_read_phases(TopBench& bench, const Options&) {
  MapState state;
  bool passed = true;
  if (!run_to_loop_end(bench, state, passed)) return false;
  std::mt19937& rng = bench.rng();

  // A map in which a swapped pair of offsets shows
  MapImage image = image_of(state);
  uint32_t distinct = 0;
  for (uint32_t index = 0; index < kMapWords; index++) {
    if (register_name(4 * index) == "unlisted" || image.word[index] == 0) continue;
    const auto count = std::count(image.word.begin(), image.word.end(), image.word[index]);
    if (count == 1) distinct++;
  }
  if (distinct < kDistinctWords) {
    bench.fail("test construction: " + std::to_string(distinct) +
               " listed words hold a value of their own, fewer than " +
               std::to_string(kDistinctWords));
  }
  SelectCheck check(bench, image);

  // Reads in random order with no idle cycle between them, every offset in one cycle of one of
  // them
  check.begin("reads back to back");
  std::vector<uint32_t> order = shuffled_offsets(rng);
  const size_t full = rng() % kMapWords;
  for (size_t n = 0; n < order.size(); n++) {
    const uint32_t before = order[n > 0 ? n - 1 : order.size() - 1];
    const uint32_t after = order[n + 1 < order.size() ? n + 1 : 0];
    if (!transfer(bench, check, false, order[n], 0, before, after, n == full)) return false;
  }
  passed = check.end() && passed;

  // Each read right after a write to the word below or above it. The writes leave the map as it
  // is, apart from new PROTn and WATCHn words.
  check.begin("reads after writes to the next word");
  order = shuffled_offsets(rng);
  const size_t full_write = rng() % kMapWords;
  for (size_t n = 0; n < order.size(); n++) {
    const uint32_t offset = order[n];
    const uint32_t neighbour = (offset + (rng() % 2 ? 4 : 4 * kMapWords - 4)) % (4 * kMapWords);
    const uint32_t value = neighbour_word(state, neighbour, rng());
    if (!transfer(bench, check, true, neighbour, value, offset, offset, n == full_write)) {
      return false;
    }
    take_host_word(bench, state, neighbour, value);
    image = image_of(state);
    check.set_image(image);
    if (!transfer(bench, check, false, offset, 0, neighbour, neighbour)) return false;
  }
  passed = check.end() && passed;

  // Reads with one to three idle cycles before each, and PSEL raised for an evaluation in every
  // idle cycle
  check.begin("reads after idle cycles");
  order = shuffled_offsets(rng);
  const size_t full_idle = rng() % kMapWords;
  for (size_t n = 0; n < order.size(); n++) {
    const int gap = 1 + static_cast<int>(rng() % kMaxGap);
    for (int cycle = 0; cycle < gap; cycle++) {
      check.at(4 * (rng() % kMapWords), true, "idle cycle");
      if (n == full_idle && cycle == 0) check.every_offset(true, "idle cycle");
      bench.tick();
    }
    const uint32_t before = order[n > 0 ? n - 1 : order.size() - 1];
    const uint32_t after = order[n + 1 < order.size() ? n + 1 : 0];
    if (!transfer(bench, check, false, order[n], 0, before, after)) return false;
  }
  passed = check.end() && passed;

  // Nothing above changed the map beyond the PROTn and WATCHn words
  passed = sweep(bench, image, "after the read select phases") && passed;
  std::printf("read select: %u listed words of their own, %llu evaluations of prdata_o\n", distinct,
              static_cast<unsigned long long>(check.evaluations()));
  return bench.finish() && passed;
}

}  // namespace

void add_apb_map_cases(std::map<std::string, Case>& all) {
  all["apb_map_reset"] = apb_map_reset;
  all["apb_map_state"] = apb_map_state;
  all["apb_read_phases"] = apb_read_phases;
}
