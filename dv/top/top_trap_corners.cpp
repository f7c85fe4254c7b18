// Trap, abort and resume corners of the top-level testbench
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "Vtb_top.h"
#include "nvp_asm.h"
#include "nvp_asm_fp.h"
#include "nvp_asm_vector.h"
#include "nvp_regs.h"
#include "top_cases.h"

using namespace nvp;

namespace {

constexpr uint32_t kWatchedLoad = 0x6000;
constexpr uint32_t kLoadsPerRun = 6;

// Cycles from load() to the ABORT write
constexpr int kAbortDelay = 40;

constexpr uint32_t kSource = 0x6000;
constexpr uint32_t kProduct = 0x7000;
constexpr uint32_t kStored = 0x8000;
constexpr uint32_t kOne = 0x3F800000;
constexpr uint32_t kThree = 0x40400000;
constexpr uint32_t kLargest = 0x7F7FFFFF;

// Load ends both bodies
Program fill_inner_end() {
  Program p;
  p.name = "trap_fill_inner_end";
  auto& c = p.commands;
  c.push_back(setvl(8));
  c.push_back(loop(2, 4));
  c.push_back(seta(1, kWatchedLoad));
  c.push_back(loop(3, 2));
  c.push_back(valu(kVadd, 3, 4, 5, kSrcVector));
  c.push_back(vld(7, 1));
  return p;
}

// Every pass of the load traps at element 0. The handler compares FILL with the model at each
// trap, and the commit probe compares FILLING at every commit.
bool trap_fill_inner_end(TopBench& bench, const Options&) {
  HostPlan plan;
  plan.watchpoints.push_back(Watchpoint{kWatchedLoad, 0xFFFFFFFF, true, true, false});
  bool passed = true;
  for (const Traffic& traffic : {Traffic{}, Traffic{60, 0}}) {
    passed = run_program(bench, fill_inner_end(), traffic, plan) && passed;
    bench.expect_equal("watchpoint traps, one per load", kLoadsPerRun, bench.trap_log().size());
  }
  return passed && bench.failures() == 0;
}

// One of six entries sent
Program open_body() {
  Program p;
  p.name = "abort_open_body";
  p.commands = {setvl(8), loop(2, 6), valu(kVadd, 1, 10, 11, kSrcVector)};
  return p;
}

// Six RETs in the body at count 1. A larger count would take more result slots than there
// are, so its body returns a RET and A0 after four steps of it.
Program loop_after_abort(uint32_t count) {
  Program p;
  p.name = "abort_open_body_loop_" + std::to_string(count);
  auto& c = p.commands;
  c.push_back(setvl(8));
  c.push_back(loop(count, 6));
  if (count == 1) {
    for (uint32_t value = 1; value <= 6; value++) c.push_back(ret(value));
  } else {
    c.push_back(ret(1));
    for (int step = 0; step < 4; step++) c.push_back(adda(0, 4));
    c.push_back(geta(0));
  }
  c.push_back(ret(7));
  return p;
}

// The harness stops printing after 20 errors and the commit probe fails first, so ERROR and
// IRQ_STATUS are also printed as read. The count of 3 catches a body that runs only once.
bool abort_open_body(TopBench& bench, const Options&) {
  bool passed = true;
  for (uint32_t count : {1u, 3u}) {
    start(bench);
    bench.load(open_body(), Traffic{});
    for (int cycle = 0; cycle < kAbortDelay; cycle++) bench.tick();
    bench.request_abort();
    passed = bench.finish() && passed;
    bench.apb_write(NVP_REG_ERROR, 0xF);
    bench.model()->clear_errors(0xF);

    const Program program = loop_after_abort(count);
    bench.append(program);
    if (bench.run_to_commit(bench.commits() + 2)) {
      const uint32_t error = bench.apb_read(NVP_REG_ERROR);
      const uint32_t irq_status = bench.apb_read(NVP_REG_IRQ_STATUS);
      std::printf("%s: ERROR %s and IRQ_STATUS %s after the LOOP committed\n",
                  program.name.c_str(), hex(error).c_str(), hex(irq_status).c_str());
      bench.expect_equal("ERROR after the LOOP committed", 0, error);
      bench.expect_equal("IRQ_STATUS.ERROR after the LOOP committed", 0,
                         irq_status & NVP_IRQ_ERROR);
    }
    passed = bench.run(kCycleBound) && passed;
  }
  return passed && bench.failures() == 0;
}

// Overflow at element, then RET and store
Program overflow_at(uint32_t element) {
  Program p;
  p.name = "resume_vl_lowered_vfmul_" + std::to_string(element);
  for (uint32_t i = 0; i < kElems; i++) {
    p.tcm_init.push_back({kSource / 4 + i, i == element ? kLargest : kOne});
  }
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(0, kSource));
  c.push_back(vld(6, 0));
  c.push_back(setmode(mode_bits(kHalfEven, true, kFloatNearest, false, true)));
  c.push_back(vfp(kVfmul, 7, 6, 0, 0, kSrcScalar, kThree));
  c.push_back(ret(0x5EED0041));
  c.push_back(seta(1, kProduct));
  c.push_back(vst(7, 1));
  return p;
}

// Store, RET and load back
Program store_watched() {
  Program p;
  p.name = "resume_vl_lowered_vst";
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(1, kStored));
  c.push_back(vst(5, 1));
  c.push_back(ret(0x5EED0042));
  c.push_back(vld(8, 1));
  return p;
}

struct Lowered {
  bool store;
  uint32_t element;
  uint32_t vl;  // MODE written while trapped, every other bit 0
};

// A failed RTL assertion ends the simulation, so the store steps go last
constexpr Lowered kLoweredSteps[] = {{false, 42, 41}, {false, 21, 17}, {false, 42, 42},
                                     {false, 42, 45}, {true, 42, 45},  {true, 42, 41}};

bool resume_vl_lowered(TopBench& bench, const Options&) {
  bool passed = true;
  for (const Lowered& step : kLoweredSteps) {
    HostPlan plan;
    plan.mode_at_trap = step.vl;
    if (step.store) {
      plan.watchpoints.push_back(
          Watchpoint{kStored + 4 * step.element, 0xFFFFFFFC, true, false, true});
      plan.unwatch_at_trap = true;
    }
    const int before = bench.failures();
    const Program program = step.store ? store_watched() : overflow_at(step.element);
    passed = run_program(bench, program, Traffic{}, plan) && passed;

    bench.expect_equal("traps", 1, bench.trap_log().size());
    if (!bench.trap_log().empty()) {
      const uint32_t record = bench.trap_log().front().first;
      bench.expect_equal("TRAP_CAUSE cause", step.store ? kCauseWatchpoint : kCauseBinary32,
                         record & 7);
      bench.expect_equal("TRAP_CAUSE element", step.element, (record >> 8) & 63);
    }
    if (bench.failures() != before) {
      std::printf("%s with MODE.VL %u written at the trap at element %u failed\n",
                  program.name.c_str(), step.vl, step.element);
    }
  }
  return passed && bench.failures() == 0;
}

// VROTA angle in turns, an eighth
constexpr uint32_t kEighthTurn = 0x20000000;
// Last request, in cycles after the first command transfer
constexpr uint64_t kStallSweepEnd = 100;
constexpr int kSweepFailureLimit = 20;

// Four VFADDs with TRAP_OVF around a strided load and an older VROTA, on all-zero registers
Program binary32_write_stall() {
  Program p;
  p.name = "trap_binary32_write_stall";
  for (uint32_t reg = 0; reg < kRegs; reg++) {
    for (uint32_t elem = 0; elem < kElems; elem++) p.vreg_init.push_back({reg, elem, 0});
  }
  auto& c = p.commands;
  c.push_back(setmode(mode_bits(kHalfEven, true, kFloatNearest, false, true)));
  c.push_back(vfp(kVfadd, 10, 2, 6, 0));
  c.push_back(vld(2, 3, kStrided, false, false, 0, 16));
  c.push_back(vfp(kVfadd, 2, 3, 1, 0));
  c.push_back(rot(kVrota, 7, 9, 3, 0, kSrcScalar, kEighthTurn));
  c.push_back(vfp(kVfadd, 6, 11, 1, 0));
  c.push_back(vfp(kVfadd, 2, 11, 4, 0));
  for (int count = 0; count < 16; count++) c.push_back(nop());
  return p;
}

enum class Request { kInterrupt, kHalt, kAbort };

constexpr uint32_t kRequestCause[] = {kCauseInterrupt, kCauseHalt, kCauseAbort};
const char* const kRequestName[] = {"interrupt", "halt", "abort"};

// Cycles after load() of the first command transfer and of the last commit
struct Span {
  uint64_t first_command = 0;
  uint64_t last_commit = 0;
};

// The harness raises an interrupt or halt only while commits are still due, and a run ends
// before an ABORT planned after its last commit, so no request from the last commit on is
// raised. We find that cycle from a run without requests, which times the same as every run
// of the sweep up to its request.
bool measure_span(TopBench& bench, const Program& program, Span& span) {
  start(bench);
  bench.load(program, Traffic{});
  const uint64_t loaded = bench.cycle();
  const bool committed = bench.run_to_commit(bench.expected_commits());
  span.first_command = bench.first_command_cycle() - loaded;
  span.last_commit = bench.cycle() - loaded;
  if (!committed || bench.first_command_cycle() < loaded) {
    bench.fail("no span of " + program.name + " from a run without requests");
  }
  return bench.run(kCycleBound) && committed;
}

struct EntryWorst {
  uint64_t timed = 0;
  uint64_t cycles = 0;
  uint64_t offset = 0;
  uint64_t not_raised = 0;
};

// One request, then the program again after an abort
bool run_request(TopBench& bench, const Program& program, Request request, uint64_t delay,
                 bool raised) {
  HostPlan plan;
  if (request == Request::kInterrupt) plan.interrupts.push_back(delay);
  if (request == Request::kHalt) plan.halts.push_back(delay);
  if (request == Request::kAbort) plan.abort_at_cycle = delay;
  bool passed = run_program(bench, program, Traffic{}, plan);
  if (request != Request::kAbort || !raised) return passed;

  if (!bench.aborted()) bench.fail("no abort at cycle " + std::to_string(delay) + " after load");
  Program again = program;
  again.name = program.name + "_again";
  again.vreg_init.clear();
  bench.append(again);
  return bench.run(kCycleBound) && passed;
}

// The harness times every entry against its limit. The worst of each kind is taken here by
// clearing the running worst before each run and putting the larger one back after it.
bool write_stall_sweep(TopBench& bench, const Options& options) {
  const Program program = binary32_write_stall();
  Span span;
  bool passed = measure_span(bench, program, span);

  EntryWorst worst[3];
  for (Request request : {Request::kInterrupt, Request::kHalt, Request::kAbort}) {
    const size_t kind = static_cast<size_t>(request);
    const std::string name = kRequestName[kind];
    for (uint64_t offset = 1;
         offset <= kStallSweepEnd && bench.failures() < kSweepFailureLimit; offset++) {
      const uint64_t delay = span.first_command + offset;
      const bool raised = delay < span.last_commit;
      const int failures = bench.failures();
      const TrapStats before = bench.trap_stats();
      TrapStats cleared = before;
      cleared.worst = 0;
      cleared.abort_worst = 0;
      bench.set_trap_stats(cleared);

      passed = run_request(bench, program, request, delay, raised) && passed;

      TrapStats after = bench.trap_stats();
      const bool abort = request == Request::kAbort;
      const uint64_t timed =
          abort ? after.abort_measured - before.abort_measured : after.measured - before.measured;
      const uint64_t cycles = abort ? after.abort_worst : after.worst;
      after.worst = std::max(before.worst, after.worst);
      after.abort_worst = std::max(before.abort_worst, after.abort_worst);
      bench.set_trap_stats(after);

      const uint64_t want = raised ? 1 : 0;
      const uint32_t cause = kRequestCause[kind];
      bench.expect_equal(name + " run, traps taken", want, after.total() - before.total());
      bench.expect_equal(name + " run, traps of cause " + std::to_string(cause), want,
                         after.by_cause[cause] - before.by_cause[cause]);
      bench.expect_equal(name + " run, entries timed", want, timed);

      EntryWorst& entry = worst[kind];
      entry.timed += timed;
      if (!raised) entry.not_raised++;
      if (timed && cycles >= entry.cycles) {
        entry.cycles = cycles;
        entry.offset = offset;
      }
      if (bench.failures() == failures) continue;
      std::printf("%s of %s at %llu cycles after the first command failed, entry %llu cycles\n",
                  name.c_str(), program.name.c_str(), static_cast<unsigned long long>(offset),
                  static_cast<unsigned long long>(cycles));
    }
  }

  char line[480];
  std::snprintf(line, sizeof line,
                "%s requests 1 to %llu cycles after the first command, last commit at %llu: "
                "interrupt worst %llu at %llu over %llu, halt worst %llu at %llu over %llu, "
                "abort worst %llu at %llu over %llu, not raised after the last commit %llu, "
                "%llu and %llu",
                options.test.c_str(), static_cast<unsigned long long>(kStallSweepEnd),
                static_cast<unsigned long long>(span.last_commit - span.first_command),
                static_cast<unsigned long long>(worst[0].cycles),
                static_cast<unsigned long long>(worst[0].offset),
                static_cast<unsigned long long>(worst[0].timed),
                static_cast<unsigned long long>(worst[1].cycles),
                static_cast<unsigned long long>(worst[1].offset),
                static_cast<unsigned long long>(worst[1].timed),
                static_cast<unsigned long long>(worst[2].cycles),
                static_cast<unsigned long long>(worst[2].offset),
                static_cast<unsigned long long>(worst[2].timed),
                static_cast<unsigned long long>(worst[0].not_raised),
                static_cast<unsigned long long>(worst[1].not_raised),
                static_cast<unsigned long long>(worst[2].not_raised));
  note(bench, options, line);
  bench.report_traps(options.results);
  if (worst[0].timed == 0 || worst[1].timed == 0 || worst[2].timed == 0) {
    bench.fail("a request kind with no entry timed");
  }
  return passed && bench.failures() == 0;
}

}  // namespace

void add_trap_corner_cases(std::map<std::string, Case>& all) {
  all["trap_fill_inner_end"] = trap_fill_inner_end;
  all["abort_open_body"] = abort_open_body;
  all["resume_vl_lowered"] = resume_vl_lowered;
  all["trap_binary32_write_stall"] = write_stall_sweep;
}
