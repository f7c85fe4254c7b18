// Top-level cases: interrupt, halt and abort entries behind held groups
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vtb_top.h"
#include "nvp_asm.h"
#include "nvp_asm_fp.h"
#include "nvp_asm_vector.h"
#include "nvp_regs.h"
#include "top_cases.h"
#include "top_trap_steps.h"
#include "verilated.h"

using namespace nvp;

namespace {

constexpr uint32_t kTailLength = 15;

// Detections are swept at every cycle around H's dispatch, and from before H's first group
// clears, which covers its issue, to after its last has cleared and the tail behind it has
// committed
constexpr uint64_t kAroundDispatch = 8;
constexpr uint64_t kBeforeFirstClear = 16;
constexpr uint64_t kAfterLastClear = 24;

// A held load or store runs at VL 16, which keeps its sweep short. The older work stays at
// VL 64, because 16 groups are needed to fill the store buffer and the bank queues.
constexpr uint32_t kHeldLength = 16;

// Addresses. A stride of 64 words keeps every element in the bank of its first word, and
// bases 16 words apart share that bank.
constexpr int32_t kOneBank = 256;
constexpr uint32_t kStoreBase = 0x4000;   // words 0x1000 to 0x1FD0, bank 0
constexpr uint32_t kBankBase = 0x8000;    // words 0x2000 to 0x2FC0, bank 0
constexpr uint32_t kRangeBase = 0xC000;   // the indexed store's range, words 0x3000 to 0x33F0
constexpr uint32_t kFastBase = 0x10000;   // unit-stride loads
constexpr uint32_t kResultBase = 0x14000;

// One entry as the ports show it, timed from its detection
struct EntryTimes {
  uint32_t cause = 0;
  int64_t detection = 0;   // cycles from the first command of the run
  uint64_t latency = 0;    // to irq_o, or to cmd_ready_o for an abort
  int64_t squash = -1;     // first squash from detection, -1 for none
  int64_t last_clear = -1; // last group clear reported during the entry, -1 for none
  uint64_t commits = 0;    // commits during the entry
};

// H's dispatch and clears in one run
struct RunTimes {
  bool started = false;
  uint64_t origin = 0;
  bool held_seen = false;
  uint64_t held_dispatch = 0;
  uint32_t held_tag = 0;
  uint32_t held_groups = 0;
  uint64_t held_first_clear = 0;
  uint64_t held_last_clear = 0;
};

// Watches the ports and the dispatch, clear and commit reports. The first interrupt, halt or
// abort of each run since reset is timed, and an entry is kept per cause and detection cycle,
// so the probe run again from the same seed adds nothing new.
class EntryLog : public PortAgent {
 public:
  explicit EntryLog(TopBench& bench) : bench_(bench) {}

  void watch(uint32_t held) {
    held_index_ = held;
    entries_.clear();
  }
  const RunTimes& run() const { return run_; }
  const std::map<std::pair<uint32_t, int64_t>, EntryTimes>& entries() const { return entries_; }

  void sample() override {
    const Vtb_top& top = bench_.dut();
    const uint64_t now = bench_.cycle();
    if (!top.rst_ni) {
      run_ = RunTimes{};
      uncleared_ = 0;
      requested_ = false;
      timing_ = false;
      last_irq_req_ = false;
      return;
    }
    if (!run_.started && top.cmd_valid_i && top.cmd_ready_o) {
      run_.started = true;
      run_.origin = now;
    }

    // H's dispatch and clears
    if (top.dispatch_valid_o && top.dispatch_may_trap_o && top.dispatch_groups_o > 0) {
      if (uncleared_ == held_index_ && !run_.held_seen) {
        run_.held_seen = true;
        run_.held_dispatch = now;
        run_.held_tag = top.dispatch_tag_o;
        run_.held_groups = top.dispatch_groups_o;
      }
      uncleared_++;
    }
    for (int port = 0; port < kClearPorts; port++) {
      if (!((top.clear_valid_o >> port) & 1) || ((top.clear_fault_o >> port) & 1)) continue;
      if (timing_) current_.last_clear = static_cast<int64_t>(now - detection_);
      const uint32_t tag = (top.clear_tag_o >> (kTagBits * port)) & kTagMask;
      if (run_.held_seen && tag == run_.held_tag) {
        if (!run_.held_first_clear) run_.held_first_clear = now;
        run_.held_last_clear = now;
      }
    }
    if (top.commit_valid_o && timing_) current_.commits++;

    // requests
    const bool access = top.psel_i && top.penable_i && top.pwrite_i && top.pready_o &&
                        top.paddr_i == NVP_REG_CTRL;
    uint32_t cause = 0;
    if (top.irq_req_i && !last_irq_req_) cause = kCauseInterrupt;
    if (access && (top.pwdata_i & NVP_CTRL_ABORT)) {
      cause = kCauseAbort;
    } else if (access && (top.pwdata_i & NVP_CTRL_HALT)) {
      cause = kCauseHalt;
    }
    last_irq_req_ = top.irq_req_i;
    if (cause && !requested_ && run_.started) {
      requested_ = true;
      timing_ = true;
      detection_ = now + 1;
      current_ = EntryTimes{};
      current_.cause = cause;
      current_.detection = static_cast<int64_t>(detection_ - run_.origin);
    }

    // end of the entry
    if (!timing_ || now < detection_) return;
    if (top.squash_valid_o && current_.squash < 0) {
      current_.squash = static_cast<int64_t>(now - detection_);
    }
    const bool ended = current_.cause == kCauseAbort ? bool(top.cmd_ready_o) : bool(top.irq_o);
    if (ended) {
      current_.latency = now - detection_;
      entries_[{current_.cause, current_.detection}] = current_;
      timing_ = false;
    }
  }
  void drive() override {}

 private:
  TopBench& bench_;
  uint32_t held_index_ = 0;
  RunTimes run_;
  uint32_t uncleared_ = 0;
  bool requested_ = false;
  bool timing_ = false;
  bool last_irq_req_ = false;
  uint64_t detection_ = 0;
  EntryTimes current_;
  std::map<std::pair<uint32_t, int64_t>, EntryTimes> entries_;
};

// A program whose horizon instruction H is held, and what the sweep needs to find it
struct Probe {
  Program program;
  uint32_t held = 0;  // uncleared instructions dispatched ahead of H
};

enum class Tail { kNops, kMacs, kConsumers };

const char* tail_name(Tail tail) {
  switch (tail) {
    case Tail::kNops: return "_nops";
    case Tail::kMacs: return "_macs";
    case Tail::kConsumers: return "_consumers";
  }
  return "";
}

void random_words(Program& program, uint32_t byte_address, uint32_t words, int32_t stride,
                  uint32_t seed) {
  std::mt19937 random(seed);
  for (uint32_t i = 0; i < words; ++i) {
    program.tcm_init.push_back({(byte_address + i * stride) / 4, static_cast<uint32_t>(random())});
  }
}

void random_register(Program& program, uint32_t reg, uint32_t seed) {
  std::mt19937 random(seed);
  for (uint32_t elem = 0; elem < kElems; ++elem) {
    program.vreg_init.push_back({reg, elem, static_cast<uint32_t>(random())});
  }
}

// binary32 values in [low, 2 low), so that no product overflows
void float_register(Program& program, uint32_t reg, uint32_t exponent, uint32_t seed) {
  std::mt19937 random(seed);
  for (uint32_t elem = 0; elem < kElems; ++elem) {
    const uint32_t fraction = static_cast<uint32_t>(random()) & 0x7FFFFF;
    program.vreg_init.push_back({reg, elem, exponent << 23 | fraction});
  }
}

void register_values(Program& program, uint32_t reg,
                     const std::function<uint32_t(uint32_t)>& value) {
  for (uint32_t elem = 0; elem < kElems; ++elem) {
    program.vreg_init.push_back({reg, elem, value(elem)});
  }
}

// Shared set-up: MAC operands, store data and the address registers
Program base_program(const std::string& name, uint32_t seed) {
  Program p;
  p.name = name;
  random_register(p, 1, seed);
  random_register(p, 2, seed + 1);
  random_register(p, 5, seed + 2);
  random_register(p, 6, seed + 3);
  random_register(p, 7, seed + 4);
  random_words(p, kBankBase, kElems, kOneBank, seed + 5);
  random_words(p, kStoreBase, kElems, kOneBank, seed + 6);
  random_words(p, kRangeBase, 0x400, 4, seed + 7);
  random_words(p, kFastBase, 2 * kElems, 4, seed + 8);
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, kStoreBase));
  c.push_back(seta(2, kStoreBase + 0x40));
  c.push_back(seta(3, kBankBase));
  c.push_back(seta(4, kResultBase));
  c.push_back(seta(5, kFastBase));
  c.push_back(seta(6, kRangeBase));
  c.push_back(seta(7, kRangeBase + 0x800));
  return p;
}

// H, then the cleared tail behind it, then an uncleared instruction that ends the window. A
// length other than 0 is set ahead of H.
Probe finish_probe(Program p, uint32_t held, const Command& horizon, Tail tail, uint32_t source,
                   const Command& last, uint32_t length = 0) {
  auto& c = p.commands;
  if (length) c.push_back(setvl(length));
  c.push_back(horizon);
  for (uint32_t index = 0; index < kTailLength; ++index) {
    if (tail == Tail::kNops) c.push_back(nop());
    if (tail == Tail::kMacs) c.push_back(vmac(0, 1, 2, 0, kSrcVector));
    if (tail == Tail::kConsumers) c.push_back(vmac(0, source, 2, 0, kSrcVector));
  }
  c.push_back(last);
  Probe probe;
  probe.held = held;
  probe.program = p;
  return probe;
}

// Two stores or loads of 64 words each into bank 0, then H: a unit-stride load, a bank-0 load or
// a bank-0 store far from them
enum class Held { kLoad, kBankLoad, kBankStore };

Probe behind_queue(bool older_stores, Held held, Tail tail) {
  const char* held_names[] = {"load", "bank_load", "bank_store"};
  Program p = base_program(std::string("entry_") + held_names[static_cast<int>(held)] +
                               (older_stores ? "_behind_stores" : "_behind_loads") +
                               tail_name(tail),
                           700 + static_cast<uint32_t>(held));
  auto& c = p.commands;
  if (older_stores) {
    c.push_back(vst(5, 1, kStrided, false, false, 0, kOneBank));
    c.push_back(vst(6, 2, kStrided, false, false, 0, kOneBank));
  } else {
    c.push_back(vld(9, 1, kStrided, false, false, 0, kOneBank));
    c.push_back(vld(10, 2, kStrided, false, false, 0, kOneBank));
  }
  if (held == Held::kBankStore) {
    return finish_probe(p, 2, vst(7, 3, kStrided, false, false, 0, kOneBank), tail, 1,
                        vst(2, 4), kHeldLength);
  }
  const Command horizon = held == Held::kLoad ? vld(8, 5)
                                              : vld(8, 3, kStrided, false, false, 0, kOneBank);
  return finish_probe(p, 2, horizon, tail, 8, vst(8, 4), kHeldLength);
}

// An indexed store group whose range spans 1,009 words of bank 0 waits in the store buffer
// behind a 64-word store into bank 0. H is either a load inside that range, which shares no word
// with it, or a load behind such a load.
enum class Range { kLoadInside, kLoadBehind };

Probe store_range(Range range, Tail tail) {
  const char* names[] = {"entry_load_in_store_range", "entry_load_behind_held_load"};
  Program p = base_program(names[static_cast<int>(range)] + std::string(tail_name(tail)), 720);
  register_values(p, 20, [](uint32_t elem) { return 4 * 144 * (elem % kLanes); });
  auto& c = p.commands;
  c.push_back(vst(5, 1, kStrided, false, false, 0, kOneBank));
  c.push_back(setvl(8));
  c.push_back(vst(6, 6, kIndexed, false, false, 0, 0, 20));
  c.push_back(setvl(64));
  if (range == Range::kLoadInside) {
    return finish_probe(p, 2, vld(8, 7), tail, 8, vst(8, 4), kHeldLength);
  }
  c.push_back(vld(9, 7));
  return finish_probe(p, 3, vld(8, 5), tail, 8, vst(8, 4), kHeldLength);
}

// Indexed stores and a load whose eight words of every group lie in bank 0, 16 words apart
Probe crowded(Tail tail) {
  Program p = base_program(std::string("entry_crowded_load_behind_crowded_stores") +
                               tail_name(tail),
                           740);
  register_values(p, 21, [](uint32_t elem) { return 64 * elem; });
  auto& c = p.commands;
  c.push_back(vst(6, 1, kIndexed, false, false, 0, 0, 21));
  c.push_back(vst(7, 2, kIndexed, false, false, 0, 0, 21));
  return finish_probe(p, 2, vld(8, 3, kIndexed, false, false, 0, 0, 21), tail, 8, vst(8, 4),
                      kHeldLength);
}

uint32_t trap_mode(bool invalid) {
  return mode_bits(kHalfEven, true, kFloatNearest, false, !invalid, invalid);
}

// Three VFMAs without trap enables fill the FMA ahead of H, a VQCVTF with TRAP_INV
Probe fp_queue(Tail tail) {
  Program p = base_program(std::string("entry_fp_inv_behind_fp") + tail_name(tail), 760);
  float_register(p, 3, 127, 761);
  float_register(p, 4, 128, 762);
  float_register(p, 11, 126, 763);
  auto& c = p.commands;
  c.push_back(vfp(kVfma, 12, 3, 4, 11));
  c.push_back(vfp(kVfma, 13, 4, 3, 11));
  c.push_back(vfp(kVfma, 14, 11, 4, 3));
  c.push_back(setmode(trap_mode(true)));
  return finish_probe(p, 0, vfp(kVqcvtf, 16, 11, 0, 0), tail, 16, vst(16, 4));
}

// Three VCROTs ahead of H, a VFMUL with TRAP_OVF. The third VCROT, some 32 cycles behind the
// first two at two cycles a group, reads H's destination or writes it. With a VFADD of that
// register ahead of H instead, H writes a register of its own and follows the VFADD through the
// FMA while the rotator's writes go on.
enum class Stall { kReadLate, kWriteLate, kOlderFp };

Probe fp_write(Stall stall, Tail tail) {
  const char* names[] = {"entry_fp_write_after_read", "entry_fp_write_after_write",
                         "entry_fp_behind_stalled_fp"};
  Program p = base_program(names[static_cast<int>(stall)] + std::string(tail_name(tail)), 780);
  float_register(p, 3, 127, 781);
  float_register(p, 4, 128, 782);
  random_register(p, 16, 783);
  random_register(p, 17, 784);
  auto& c = p.commands;
  c.push_back(rot(kVcrot, 18, 5, 6, 7));
  c.push_back(rot(kVcrot, 20, 6, 7, 5));
  if (stall == Stall::kWriteLate) {
    c.push_back(rot(kVcrot, 16, 5, 7, 6));
  } else {
    c.push_back(rot(kVcrot, 22, 16, 7, 6));
  }
  if (stall == Stall::kOlderFp) c.push_back(vfp(kVfadd, 16, 3, 4, 0));
  c.push_back(setmode(trap_mode(false)));
  const uint32_t destination = stall == Stall::kOlderFp ? 24 : 16;
  return finish_probe(p, 0, vfp(kVfmul, destination, 3, 4, 0), tail, destination,
                      vst(destination, 4));
}

// Three reductions ahead of a load H that needs nothing of them. Every instruction older than
// the trap point must commit before the entry ends.
Probe beside_reductions(Tail tail) {
  Program p = base_program(std::string("entry_load_beside_reductions") + tail_name(tail), 800);
  auto& c = p.commands;
  for (uint32_t index = 0; index < 3; ++index) {
    c.push_back(perm(kVredsum, 18 + index, 5 + index, 0, 0));
  }
  return finish_probe(p, 0, vld(8, 5), tail, 8, vst(8, 4));
}

// The sweep of one probe, in request delays after load(), found by a baseline run
struct Sweep {
  std::vector<std::pair<uint64_t, uint64_t>> ranges;  // first and last delay, in order
  int64_t dispatch = 0;  // H's dispatch in the baseline, from the first command
};

bool baseline(TopBench& bench, EntryLog& log, const Probe& probe, Sweep& sweep_out) {
  log.watch(probe.held);
  bench.drop_traffic();
  start(bench);
  bench.load(with_readout(probe.program), Traffic{}, false, HostPlan{});
  const uint64_t load = bench.cycle();
  const bool passed = bench.run(kCycleBound);
  const RunTimes& run = log.run();
  if (!run.held_seen || !run.held_last_clear) {
    bench.fail(probe.program.name + ": the baseline run shows no dispatch or clear of H");
    return false;
  }

  // An interrupt raised at delay d is detected at load() + d + 1
  const uint64_t dispatch = run.held_dispatch - load - 1;
  const uint64_t first_clear = run.held_first_clear - load - 1;
  const uint64_t last_clear = run.held_last_clear - load - 1;
  sweep_out.ranges.clear();
  sweep_out.ranges.push_back({dispatch > kAroundDispatch ? dispatch - kAroundDispatch : 1,
                              dispatch + kAroundDispatch});
  const uint64_t issue = first_clear > kBeforeFirstClear ? first_clear - kBeforeFirstClear : 1;
  if (issue <= sweep_out.ranges.back().second + 1) {
    sweep_out.ranges.back().second = last_clear + kAfterLastClear;
  } else {
    sweep_out.ranges.push_back({issue, last_clear + kAfterLastClear});
  }
  sweep_out.dispatch = static_cast<int64_t>(run.held_dispatch - run.origin);
  std::printf("%s baseline: H dispatched at %lld with %u groups, cleared from %lld to %lld "
              "(cycles from the first command)\n",
              probe.program.name.c_str(), static_cast<long long>(sweep_out.dispatch),
              run.held_groups, static_cast<long long>(run.held_first_clear - run.origin),
              static_cast<long long>(run.held_last_clear - run.origin));
  return passed;
}

const char* cause_word(uint32_t cause) {
  return cause == kCauseInterrupt ? "interrupt" : cause == kCauseHalt ? "halt" : "abort";
}

// The length of an entry. An abort shows its end only through the squash, so it is timed to
// the squash plus the cycles from squash to irq_o that the halts of the same program took.
uint64_t entry_length(const EntryTimes& entry, int64_t squash_to_end) {
  if (entry.cause != kCauseAbort) return entry.latency;
  return static_cast<uint64_t>(entry.squash + squash_to_end);
}

// The entries of one cause, their worst and every one over the limit, in the results file.
// Returns the most cycles any of them took from its squash to its end.
int64_t report_entries(TopBench& bench, const Options& options, const Probe& probe,
                       const EntryLog& log, const Sweep& sweep, uint32_t cause, uint64_t requests,
                       int64_t squash_to_end = 0) {
  uint64_t count = 0;
  const EntryTimes* worst = nullptr;
  uint64_t worst_length = 0;
  int64_t most_after_squash = 0;
  std::string late;
  const bool listed = Verilated::threadContextp()->commandArgsPlusMatch("entries")[0] != 0;
  for (const auto& [key, entry] : log.entries()) {
    if (entry.cause != cause) continue;
    count++;
    const int64_t offset = entry.detection - sweep.dispatch;
    if (listed) {
      std::printf("%s %s at %+lld: %llu cycles, squash %+lld, last clear %+lld, %llu commits\n",
                  probe.program.name.c_str(), cause_word(cause), static_cast<long long>(offset),
                  static_cast<unsigned long long>(entry.latency),
                  static_cast<long long>(entry.squash), static_cast<long long>(entry.last_clear),
                  static_cast<unsigned long long>(entry.commits));
    }
    if (entry.squash < 0 && cause == kCauseAbort) {
      bench.fail(probe.program.name + ": abort entry at " + std::to_string(offset) +
                 " from H's dispatch without a squash to time it by");
      continue;
    }
    if (entry.squash >= 0) {
      most_after_squash =
          std::max(most_after_squash, static_cast<int64_t>(entry.latency) - entry.squash);
    }
    const uint64_t length = entry_length(entry, squash_to_end);
    if (!worst || length > worst_length) {
      worst = &entry;
      worst_length = length;
    }
    if (length > kEntryLimit) {
      late += " " + std::to_string(offset) + ":" + std::to_string(length);
      if (cause == kCauseAbort) {
        bench.fail(probe.program.name + ": abort entry at " + std::to_string(offset) +
                   " from H's dispatch took " + std::to_string(length) +
                   " cycles to its squash and record, limit " + std::to_string(kEntryLimit));
      }
    }
  }
  if (count != requests) {
    bench.fail(probe.program.name + ": " + std::to_string(count) + " " + cause_word(cause) +
               " entries timed for " + std::to_string(requests) + " requests");
  }
  if (!worst) return most_after_squash;
  char line[400];
  std::snprintf(line, sizeof line,
                "%s %s: %llu %s entries, detections %+lld to %+lld from H's dispatch, worst %llu "
                "cycles at %+lld (squash %+lld, last clear %+lld, %llu commits in the entry)",
                options.test.c_str(), probe.program.name.c_str(),
                static_cast<unsigned long long>(count), cause_word(cause),
                static_cast<long long>(log.entries().begin()->second.detection - sweep.dispatch),
                static_cast<long long>(log.entries().rbegin()->second.detection - sweep.dispatch),
                static_cast<unsigned long long>(worst_length),
                static_cast<long long>(worst->detection - sweep.dispatch),
                static_cast<long long>(worst->squash), static_cast<long long>(worst->last_clear),
                static_cast<unsigned long long>(worst->commits));
  std::string text = line;
  if (cause == kCauseAbort) {
    text += ", abort complete " + std::to_string(worst->latency) + " cycles after detection";
  }
  if (!late.empty()) text += ", over " + std::to_string(kEntryLimit) + " at (offset:cycles)" + late;
  note(bench, options, text);
  return most_after_squash;
}

// An interrupt at every delay of the probe's sweep
bool interrupt_sweep(TopBench& bench, const Options& options, EntryLog& log, const Probe& probe) {
  Sweep window;
  bool passed = baseline(bench, log, probe, window);
  if (!passed) return false;
  log.watch(probe.held);
  std::vector<Step> steps;
  for (const auto& [first, last] : window.ranges) {
    sweep(steps, probe.program, HostPlan{}, first, last, 1);
  }
  passed = run_counted_steps(bench, options, steps, FaultCounts{}) && passed;
  report_entries(bench, options, probe, log, window, kCauseInterrupt, steps.size());
  return passed;
}

// CTRL.HALT at every delay of the sweep, then CTRL.ABORT at every delay, each abort followed by
// the accumulator probe
bool request_sweep(TopBench& bench, const Options& options, EntryLog& log, const Probe& probe) {
  Sweep window;
  bool passed = baseline(bench, log, probe, window);
  if (!passed) return false;

  log.watch(probe.held);
  std::vector<Step> steps;
  for (const auto& [first, last] : window.ranges) {
    for (uint64_t delay = first; delay <= last; ++delay) {
      Step step{probe.program, HostPlan{}, Traffic{}};
      step.plan.halts.push_back(delay);
      steps.push_back(step);
    }
  }
  passed = run_counted_steps(bench, options, steps, FaultCounts{}) && passed;
  bench.expect_equal(probe.program.name + ": halt traps", steps.size(),
                     bench.trap_stats().by_cause[kCauseHalt]);
  const int64_t squash_to_end =
      report_entries(bench, options, probe, log, window, kCauseHalt, steps.size());

  log.watch(probe.held);
  uint64_t probed = 0;
  uint64_t aborts = 0;
  std::vector<uint64_t> delays;
  for (const auto& [first, last] : window.ranges) {
    for (uint64_t delay = first; delay <= last; ++delay) delays.push_back(delay);
  }
  const int failures = bench.failures();
  for (uint64_t delay : delays) {
    HostPlan plan;
    plan.abort_at_cycle = delay;
    bench.drop_traffic();
    start(bench);
    bench.load(with_readout(probe.program), Traffic{}, false, plan);
    passed = bench.run(kCycleBound) && passed;
    if (!bench.aborted()) bench.fail("no abort at delay " + std::to_string(delay));
    passed = probe_accumulators(bench, probed) && passed;
    aborts++;
    if (bench.failures() > failures) break;
  }
  report_entries(bench, options, probe, log, window, kCauseAbort, aborts, squash_to_end);
  return passed && bench.failures() == 0;
}

bool run_probe(TopBench& bench, const Options& options, const Probe& probe) {
  EntryLog log(bench);
  bench.attach(&log);
  const bool passed = interrupt_sweep(bench, options, log, probe);
  bench.detach(&log);
  return passed && bench.failures() == 0;
}

}  // namespace

void add_trap_entry_cases(std::map<std::string, Case>& all) {
  const std::vector<std::pair<std::string, std::function<Probe()>>> probes = {
      {"trap_entry_load_queue", [] { return behind_queue(true, Held::kLoad, Tail::kNops); }},
      {"trap_entry_bank_load",
       [] { return behind_queue(false, Held::kBankLoad, Tail::kConsumers); }},
      {"trap_entry_bank_store", [] { return behind_queue(true, Held::kBankStore, Tail::kMacs); }},
      {"trap_entry_store_range", [] { return store_range(Range::kLoadInside, Tail::kConsumers); }},
      {"trap_entry_held_load", [] { return store_range(Range::kLoadBehind, Tail::kConsumers); }},
      {"trap_entry_crowded", [] { return crowded(Tail::kConsumers); }},
      {"trap_entry_fp_queue", [] { return fp_queue(Tail::kConsumers); }},
      {"trap_entry_fp_read", [] { return fp_write(Stall::kReadLate, Tail::kConsumers); }},
      {"trap_entry_fp_write", [] { return fp_write(Stall::kWriteLate, Tail::kConsumers); }},
      {"trap_entry_fp_stall", [] { return fp_write(Stall::kOlderFp, Tail::kConsumers); }},
      {"trap_entry_reductions", [] { return beside_reductions(Tail::kNops); }},
  };
  for (const auto& [name, probe] : probes) {
    const std::function<Probe()> make = probe;
    all[name] = [make](TopBench& bench, const Options& options) {
      return run_probe(bench, options, make());
    };
  }

  // Halts and aborts on the program with the longest interrupt entry
  all["trap_entry_requests"] = [](TopBench& bench, const Options& options) {
    EntryLog log(bench);
    bench.attach(&log);
    const bool passed =
        request_sweep(bench, options, log, fp_write(Stall::kOlderFp, Tail::kConsumers));
    bench.detach(&log);
    return passed;
  };
}
