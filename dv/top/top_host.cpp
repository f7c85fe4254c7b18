// Top-level testbench: the host's requests and its trap handler
#include <algorithm>
#include <cstdio>

#include "Vtb_top.h"
#include "nvp_regs.h"
#include "top_bench.h"
#include "verilated.h"

namespace {

constexpr uint32_t kStatusStopped = NVP_STATUS_TRAPPED | NVP_STATUS_HALTED;

constexpr int kQuiescentPolls = 4000;
constexpr int kAbortCycles = 34;

const char* cause_name(uint32_t cause) {
  static const char* names[] = {"none",      "protection", "binary32", "watchpoint",
                                "interrupt", "halt",       "abort",    "cause 7"};
  return names[cause & 7];
}

}  // namespace

uint32_t TopBench::wait_status(uint32_t mask, uint32_t value, int limit, const std::string& what) {
  uint32_t status = 0;
  for (int poll = 0; poll < limit; poll++) {
    status = apb_read(NVP_REG_STATUS);
    if ((status & mask) == value) return status;
  }
  fail("STATUS " + hex(status) + " " + what + ", waiting for " + hex(value) + " under mask " +
       hex(mask));
  return status;
}

void TopBench::write_region(int index, const nvp::Region& region) {
  const uint32_t base = NVP_REG_PROT_BASE(index);
  apb_write(base, region.base);
  apb_write(base + 4, region.limit);
  apb_write(base + 8, uint32_t{region.enable} | uint32_t{region.deny_load} << 1 |
                          uint32_t{region.deny_store} << 2);
  model_->set_region(index, region);
}

void TopBench::write_watchpoint(int index, const nvp::Watchpoint& watchpoint) {
  const uint32_t base = NVP_REG_WATCH_ADDR(index);
  apb_write(base, watchpoint.addr);
  apb_write(base + 4, watchpoint.mask);
  apb_write(base + 8, uint32_t{watchpoint.enable} | uint32_t{watchpoint.on_load} << 1 |
                          uint32_t{watchpoint.on_store} << 2);
  model_->set_watchpoint(index, watchpoint);
}

// Requests at their planned cycles. An interrupt is raised only while the unit has work, and is
// held until a trap with cause 4 is taken.
void TopBench::host_requests() {
  if (aborted_ || !model_) return;
  const uint64_t now = cycle_ - load_cycle_;

  while (next_interrupt_ < plan_.interrupts.size() && plan_.interrupts[next_interrupt_] <= now) {
    next_interrupt_++;
    if (!interrupt_pending_ && next_command_ > 0 && commits_ < expected_commits_) {
      raise_interrupt();
    }
  }
  if (next_halt_ < plan_.halts.size() && plan_.halts[next_halt_] <= now && !halt_pending_ &&
      !irq_seen_) {
    next_halt_++;
    if (next_command_ > 0 && commits_ < expected_commits_) request_halt();
  }
  if (plan_.abort_at_cycle && now >= plan_.abort_at_cycle && !irq_seen_) {
    plan_.abort_at_cycle = 0;
    request_abort();
  }
}

// Detection is the cycle after the sampling edge, cycle_ + 1 in the harness's count
void TopBench::raise_interrupt() {
  if (trace_) std::printf("irq_req_i up at cycle %llu\n", static_cast<unsigned long long>(cycle_));
  dut_->irq_req_i = 1;
  interrupt_pending_ = true;
  interrupt_detect_ = cycle_ + 1;
}

// Detection is the cycle after the access phase, which the write ends with
void TopBench::request_halt() {
  if (trace_) std::printf("HALT at cycle %llu\n", static_cast<unsigned long long>(cycle_));
  apb_write(NVP_REG_CTRL, NVP_CTRL_HALT);
  halt_pending_ = true;
  halt_detect_ = cycle_;
}

// ABORT while running. The host stops sending, so no command is accepted after the write.
void TopBench::request_abort() {
  stop_sending();
  aborting_ = true;
  const uint64_t write_cycle = cycle_ + 2;
  apb_write(NVP_REG_CTRL, NVP_CTRL_ABORT);

  int waited = 0;
  while (!dut_->cmd_ready_o && waited < 2 * kAbortCycles) {
    tick();
    waited++;
  }
  if (cycle_ - write_cycle > kAbortCycles) {
    fail("abort took " + std::to_string(cycle_ - write_cycle) + " cycles, limit " +
         std::to_string(kAbortCycles));
  }
  if (dut_->res_valid_o) fail("res_valid_o high after the abort");
  aborting_ = false;

  // A trap that ended just before the write makes this an abort while trapped, which keeps
  // that trap's record
  const uint32_t cause_word = apb_read(NVP_REG_TRAP_CAUSE);
  const uint32_t cause = cause_word & 7;
  const uint32_t element = (cause_word >> 8) & 63;
  if (trace_) {
    std::printf("abort written at cycle %llu, complete at %llu: TRAP_CAUSE %s, commit %llu, %zu "
                "commands sent\n",
                static_cast<unsigned long long>(write_cycle),
                static_cast<unsigned long long>(cycle_), hex(cause_word).c_str(),
                static_cast<unsigned long long>(commits_), next_command_);
  }
  if (irq_seen_ && cause != nvp::kCauseAbort) {
    if (cause >= nvp::kCauseProtection && cause <= nvp::kCauseWatchpoint) {
      check_fault_entry(cause, element, irq_seen_cycle_);
    }
    check_trap_point(cause, element, (cause_word >> 4) & 7, apb_read(NVP_REG_TRAP_POS), cause_word,
                     apb_read(NVP_REG_TRAP_SCALAR));
    apb_write(NVP_REG_IRQ_STATUS, NVP_IRQ_TRAP | NVP_IRQ_HALT);
    irq_seen_ = false;
    stats_.by_cause[cause]++;
  } else {
    expect_equal("TRAP_CAUSE cause after an abort", nvp::kCauseAbort, cause);
    std::string reason;
    if (!model_->interrupt(nvp::kCauseAbort, element, reason)) {
      fail("abort point element " + std::to_string(element) + ": " + reason);
    }
    stats_.by_cause[nvp::kCauseAbort]++;
  }
  expect_equal("STATUS.TRAPPED and HALTED after an abort", 0,
               apb_read(NVP_REG_STATUS) & kStatusStopped);
  model_->abort(next_command_);
  after_abort();
  aborted_ = true;
  dut_->irq_req_i = 0;
  interrupt_pending_ = false;
  halt_pending_ = false;
}

// An ABORT while running or idle is an entry that ends when the record is written, with TRAPPED
// and HALTED left low. The record is read at the ports every cycle and compared with its value in
// the access phase of the write. A unit trapped or halted at the detection keeps its record.
void TopBench::time_abort_entry() {
  if (!abort_entry_.open) {
    if (!ctrl_access(NVP_CTRL_ABORT)) return;
    abort_entry_.open = true;
    abort_entry_.detection = cycle_ + 1;
    abort_entry_.cause = prdata_at(NVP_REG_TRAP_CAUSE, true);
    abort_entry_.position = prdata_at(NVP_REG_TRAP_POS, true);
    abort_entry_.scalar = prdata_at(NVP_REG_TRAP_SCALAR, true);
    return;
  }

  const uint64_t detection = abort_entry_.detection;
  const uint64_t latency = cycle_ - detection;
  const uint32_t stopped = prdata_at(NVP_REG_STATUS, true) & kStatusStopped;
  if (latency == 0 && stopped) {
    abort_entry_.open = false;
    return;
  }

  const uint32_t cause_word = prdata_at(NVP_REG_TRAP_CAUSE, true);
  const bool written = cause_word != abort_entry_.cause ||
                       prdata_at(NVP_REG_TRAP_POS, true) != abort_entry_.position ||
                       prdata_at(NVP_REG_TRAP_SCALAR, true) != abort_entry_.scalar;
  const std::string what = "ABORT requested at cycle " +
                           std::to_string(detection - std::min(detection, load_cycle_ + 2)) +
                           " after load, detected in cycle " + std::to_string(detection);
  if (!written && !stopped) {
    if (latency > 0 && dut_->cmd_ready_o) {
      fail(what + ", complete after " + std::to_string(latency) +
           " cycles with the trap record unchanged");
      abort_entry_.open = false;
    } else if (latency > 4 * kEntryLimit) {
      fail(what + ", no entry end within " + std::to_string(latency) + " cycles");
      abort_entry_.open = false;
    }
    return;
  }

  abort_entry_.open = false;
  stats_.abort_measured++;
  stats_.abort_worst = std::max(stats_.abort_worst, latency);
  if (trace_) {
    std::printf("abort entry from cycle %llu ended after %llu cycles: TRAP_CAUSE %s\n",
                static_cast<unsigned long long>(detection),
                static_cast<unsigned long long>(latency), hex(cause_word).c_str());
  }
  expect_equal(what + ", TRAP_CAUSE cause at the entry end", nvp::kCauseAbort, cause_word & 7);
  expect_equal(what + ", STATUS.TRAPPED and HALTED at the entry end", 0, stopped);
  if (latency > kEntryLimit) {
    fail(what + ", entry took " + std::to_string(latency) + " cycles, limit " +
         std::to_string(kEntryLimit));
  }
}

// Nothing more is offered, so no command arrives after the ABORT write
void TopBench::stop_sending() {
  command_offered_ = false;
  dut_->cmd_valid_i = 0;
  commands_.resize(next_command_);
  result_counts_.resize(next_command_);
}

// The loop state reads 0 after an abort, and the result counts start again
void TopBench::after_abort() {
  last_state_.loop = {};
  last_state_.fill = 0;
  last_state_.filling = false;
  results_outstanding_ = 0;
  result_held_ = false;
  detection_ = Detection{};
}

// Entry of a protection, binary32 or watchpoint trap, timed from the detection that the window
// tracking found for exactly this cause and element
void TopBench::check_fault_entry(uint32_t cause, uint32_t element, uint64_t entry) {
  const Detection found = detection_;
  detection_ = Detection{};
  const std::string what = std::string(cause_name(cause)) + " trap at element " +
                           std::to_string(element) + ", entered at cycle " +
                           std::to_string(entry);
  if (!found.valid) {
    fail(what + ", with no detection at the unit boundaries");
    return;
  }
  if (found.cause != cause || found.element != element || found.cycle > entry) {
    fail(what + ", but the detection at the unit boundaries is a " + cause_name(found.cause) +
         " at element " + std::to_string(found.element) + " in cycle " +
         std::to_string(found.cycle));
    return;
  }

  const uint64_t latency = entry - found.cycle;
  stats_.fault_measured[cause]++;
  stats_.fault_worst[cause] = std::max(stats_.fault_worst[cause], latency);
  if (latency > kEntryLimit) {
    fail(what + ", took " + std::to_string(latency) + " cycles from its detection in cycle " +
         std::to_string(found.cycle) + " (tag " + std::to_string(found.tag) + "), limit " +
         std::to_string(kEntryLimit));
  }
}

// The record against the model. For protection, binary32 and watchpoint causes the model
// predicts the point. For the others the point must be one the interrupt rule allows at the
// instruction the model commits next, and the model then stops there.
void TopBench::check_trap_point(uint32_t cause, uint32_t element, uint32_t detail,
                                uint32_t position, uint32_t flags, uint32_t scalar) {
  const std::string at = std::string(cause_name(cause)) + " trap at element " +
                         std::to_string(element) + ", commit " + std::to_string(commits_);
  if (cause == nvp::kCauseProtection || cause == nvp::kCauseBinary32 ||
      cause == nvp::kCauseWatchpoint) {
    nvp::Committed state{};
    if (model_->commit(state)) {
      fail(at + ": the model commits that instruction instead");
      return;
    }
    if (!model_->trapped()) {
      fail(at + ": the model has nothing left to run");
      return;
    }
  } else if (cause == nvp::kCauseInterrupt || cause == nvp::kCauseHalt) {
    std::string reason;
    if (!model_->interrupt(cause, element, reason)) {
      fail(at + ": " + reason);
      if (!model_->trapped()) return;
    }
  } else {
    fail(at + ": cause " + std::to_string(cause) + " while trapped or halted");
    return;
  }

  const nvp::TrapRecord& want = model_->trap_record();
  if (want.state.filling) stats_.filling++;
  if (want.point.from_buffer) stats_.from_buffer++;
  expect_equal(at + ": TRAP_CAUSE cause", want.cause, cause);
  expect_equal(at + ": TRAP_CAUSE element", want.element, element);
  expect_equal(at + ": TRAP_CAUSE detail", want.detail, detail);
  expect_equal(at + ": WATCH_TAKEN", want.watch_taken, (flags & NVP_TRAP_CAUSE_WATCH_TAKEN) != 0);
  expect_equal(at + ": FP_TAKEN", want.binary32_taken, (flags & NVP_TRAP_CAUSE_FP_TAKEN) != 0);
  expect_equal(at + ": SCALAR_VALID", want.scalar_valid,
               (flags & NVP_TRAP_CAUSE_SCALAR_VALID) != 0);
  expect_equal(at + ": TRAP_SCALAR", want.scalar, scalar);
  expect_equal(at + ": TRAP_POS position", want.point.position, position & 63);
  expect_equal(at + ": TRAP_POS slot", want.point.slot, (position >> 8) & 15);
  expect_equal(at + ": TRAP_POS FROM_BUFFER", want.point.from_buffer, (position >> 16) & 1);
  expect_equal(at + ": TRAP_POS other bits", 0, position & ~0x10F3Fu);
  check_stopped_state(want.state);
}

// LOOPn, FILL, An and MODE read live while stopped and show the state before T
void TopBench::check_stopped_state(const nvp::Committed& want) {
  check_loop_registers(want, "trapped ");
  expect_equal("trapped MODE", want.mode, apb_read(NVP_REG_MODE));
}

// A region fault is removed by opening every region that denies the element. The other details
// cannot be fixed by the host, which then aborts.
void TopBench::remove_cause(uint32_t cause, uint32_t element) {
  if (cause != nvp::kCauseProtection) return;
  uint32_t address = 0;
  bool store = false;
  if (!model_->element_address(element, address, store)) return;
  for (int index = 0; index < nvp::kRegions; index++) {
    nvp::Region region = model_->region(index);
    const bool denied = store ? region.deny_store : region.deny_load;
    if (region.enable && denied && address >= region.base && address < region.limit) {
      region.enable = false;
      write_region(index, region);
    }
  }
}

// A new region or watchpoint somewhere in the plan's range, never on the trap element itself
void TopBench::rearm() {
  if (plan_.rearm_percent == 0 || int(rng_() % 100) >= plan_.rearm_percent) return;
  const uint32_t span = plan_.rearm_high - plan_.rearm_low;
  const uint32_t start = plan_.rearm_low + 4 * (rng_() % (span / 4));
  uint32_t address = 0;
  bool store = false;
  const bool known = model_->element_address(model_->trap_record().element, address, store);

  if (rng_() % 2) {
    nvp::Region region{};
    region.base = start;
    region.limit = start + 4 * (1 + rng_() % 64);
    region.enable = true;
    region.deny_load = rng_() % 2;
    region.deny_store = !region.deny_load || rng_() % 2;
    if (known && address >= region.base && address < region.limit) return;
    write_region(static_cast<int>(rng_() % nvp::kRegions), region);
  } else {
    nvp::Watchpoint watch{};
    watch.addr = start;
    watch.mask = rng_() % 4 ? 0xFFFFFFFCu : 0xFFFFFFC0u;
    watch.enable = true;
    watch.on_load = rng_() % 2;
    watch.on_store = !watch.on_load || rng_() % 2;
    if (known && ((address ^ watch.addr) & watch.mask) == 0) return;
    write_watchpoint(static_cast<int>(rng_() % nvp::kWatchpoints), watch);
  }
}

// One trap, from irq_o to the resume. False when the run must end here.
bool TopBench::handle_trap() {
  const uint64_t entry = irq_seen_cycle_;
  const uint32_t status = apb_read(NVP_REG_STATUS);
  const uint32_t irq_status = apb_read(NVP_REG_IRQ_STATUS);
  const uint32_t cause_word = apb_read(NVP_REG_TRAP_CAUSE);
  const uint32_t position = apb_read(NVP_REG_TRAP_POS);
  const uint32_t scalar = apb_read(NVP_REG_TRAP_SCALAR);
  const uint32_t cause = cause_word & 7;
  const uint32_t element = (cause_word >> 8) & 63;
  const uint32_t detail = (cause_word >> 4) & 7;
  const bool halted = cause == nvp::kCauseHalt;
  stats_.by_cause[cause]++;
  trap_log_.push_back({cause_word, position});
  if (trace_) {
    std::printf("trap %s at cycle %llu: cause %s element %u detail %u TRAP_POS %s flags %s, "
                "commit %llu\n",
                program_name_.c_str(), static_cast<unsigned long long>(entry), cause_name(cause),
                element, detail, hex(position).c_str(), hex(cause_word >> 16).c_str(),
                static_cast<unsigned long long>(commits_));
  }

  expect_equal("STATUS.TRAPPED and HALTED at a " + std::string(cause_name(cause)) + " trap",
               halted ? NVP_STATUS_HALTED : NVP_STATUS_TRAPPED, status & kStatusStopped);
  expect_equal("IRQ_STATUS.TRAP and HALT at a " + std::string(cause_name(cause)) + " trap",
               halted ? NVP_IRQ_HALT : NVP_IRQ_TRAP, irq_status & (NVP_IRQ_TRAP | NVP_IRQ_HALT));
  const uint32_t cause_bits = NVP_TRAP_CAUSE_MASK | NVP_TRAP_CAUSE_DETAIL_MASK |
                              NVP_TRAP_CAUSE_ELEMENT_MASK | NVP_TRAP_CAUSE_WATCH_TAKEN |
                              NVP_TRAP_CAUSE_FP_TAKEN | NVP_TRAP_CAUSE_SCALAR_VALID;
  expect_equal("TRAP_CAUSE other bits", 0, cause_word & ~cause_bits);

  // Entry latency of the request that this trap answers. A fault that wins instead loses a halt
  // and leaves an interrupt level to be sampled again after the resume.
  uint64_t detect = 0;
  if (cause == nvp::kCauseInterrupt && interrupt_pending_) detect = interrupt_detect_;
  if (cause == nvp::kCauseHalt && halt_pending_) detect = halt_detect_;
  if (detect) {
    const uint64_t latency = entry - detect;
    stats_.measured++;
    stats_.total_latency += latency;
    stats_.worst = std::max(stats_.worst, latency);
    if (latency > kEntryLimit) {
      fail(std::string(cause_name(cause)) + " entry took " + std::to_string(latency) +
           " cycles from detection, limit " + std::to_string(kEntryLimit));
    }
  }
  if (cause >= nvp::kCauseProtection && cause <= nvp::kCauseWatchpoint) {
    check_fault_entry(cause, element, entry);
  } else {
    detection_ = Detection{};
  }
  if (cause == nvp::kCauseHalt && !halt_pending_) fail("halt trap with no halt requested");
  if (cause == nvp::kCauseInterrupt && !interrupt_pending_) {
    fail("interrupt trap with irq_req_i low");
  }
  halt_pending_ = false;
  const bool hold = cause == nvp::kCauseInterrupt && !hold_request_ &&
                    int(rng_() % 100) < plan_.hold_request_percent;
  if (cause == nvp::kCauseInterrupt) interrupt_pending_ = hold;
  hold_request_ = hold;
  if (!hold) dut_->irq_req_i = 0;

  check_trap_point(cause, element, detail, position, cause_word, scalar);

  // Everything allowed before the squash lands. FLAGS is read in the access right after the
  // STATUS read that shows QUIESCENT, and the backdoor images are compared in between.
  wait_status(NVP_STATUS_QUIESCENT, NVP_STATUS_QUIESCENT, kQuiescentPolls, "after trap entry");
  check_images();
  expect_equal("FLAGS in the access after STATUS.QUIESCENT at the trap point",
               model_->flag_bits(), apb_read(NVP_REG_FLAGS));

  // Writes the specification accepts while stopped, and a HALT that must do nothing
  if (int(rng_() % 100) < plan_.stopped_writes_percent) {
    const uint32_t mode = apb_read(NVP_REG_MODE);
    apb_write(NVP_REG_MODE, mode);
    const uint32_t clear = rng_() & 0x1F;
    apb_write(NVP_REG_FLAGS, clear);
    model_->clear_flags(clear);
    flags_cleared_ |= clear;
    expect_equal("FLAGS after a write while stopped", model_->flag_bits(), apb_read(NVP_REG_FLAGS));
    apb_write(NVP_REG_CTRL, NVP_CTRL_HALT);
    expect_equal("STATUS after HALT while stopped", status & kStatusStopped,
                 apb_read(NVP_REG_STATUS) & kStatusStopped);
  }

  const bool fixable = cause != nvp::kCauseProtection || detail == nvp::kFaultRegion;
  // The trap count runs over the whole case, so the plan's trap number counts from load()
  const bool abort_here =
      plan_.abort_at_trap >= 0 &&
      stats_.total() - traps_at_load_ == static_cast<uint64_t>(plan_.abort_at_trap);
  if (!fixable || abort_here) {
    if (!fixable && !expect_trap_end_) {
      fail("fault detail " + std::to_string(detail) + " that the host cannot remove");
    }
    stop_sending();
    dut_->irq_req_i = 0;
    interrupt_pending_ = false;
    aborting_ = true;
    apb_write(NVP_REG_CTRL, NVP_CTRL_ABORT);
    tick();
    expect_equal("STATUS.TRAPPED and HALTED after ABORT while stopped", 0,
                 apb_read(NVP_REG_STATUS) & kStatusStopped);
    expect_equal("TRAP_CAUSE kept by ABORT while stopped", cause_word,
                 apb_read(NVP_REG_TRAP_CAUSE));
    for (int count = 0; count < 2 * kAbortCycles && !dut_->cmd_ready_o; count++) tick();
    aborting_ = false;
    model_->abort(next_command_);
    after_abort();
    apb_write(NVP_REG_IRQ_STATUS, NVP_IRQ_TRAP | NVP_IRQ_HALT);
    irq_seen_ = false;
    aborted_ = true;
    return false;
  }

  remove_cause(cause, element);
  rearm();
  if (plan_.mode_at_trap != 0) {
    apb_write(NVP_REG_MODE, plan_.mode_at_trap);
    model_->set_mode(plan_.mode_at_trap);
    expect_equal("MODE written while stopped", plan_.mode_at_trap, apb_read(NVP_REG_MODE));
  }
  if (plan_.unwatch_at_trap) {
    for (int index = 0; index < nvp::kWatchpoints; index++) {
      write_watchpoint(index, nvp::Watchpoint{});
    }
  }

  apb_write(NVP_REG_IRQ_STATUS, NVP_IRQ_TRAP | NVP_IRQ_HALT);
  tick();
  if (dut_->irq_o) fail("irq_o high after clearing IRQ_STATUS.TRAP and HALT");
  irq_seen_ = false;

  apb_write(NVP_REG_CTRL, NVP_CTRL_RESUME);
  if (plan_.reset_after_resume > 0) {
    for (int count = 1; count < plan_.reset_after_resume; count++) tick();
    set_reset(true);
    for (int count = 0; count < 3; count++) tick();
    reset_hit_ = true;
    return false;
  }
  resume_scalar_ = model_->trap_record().scalar_valid;
  model_->resume();
  last_commit_cycle_ = cycle_;

  // The resume is pending from the second cycle after the access phase and takes effect at once,
  // since QUIESCENT is high. A request left high is sampled at the next edge. A quick trap after
  // the resume can hide the low STATUS, so irq_o ends the wait as well.
  if (hold) interrupt_detect_ = cycle_ + 2;
  uint32_t after = kStatusStopped;
  for (int poll = 0; poll < 64 && (after & kStatusStopped) && !irq_seen_; poll++) {
    after = apb_read(NVP_REG_STATUS);
  }
  if ((after & kStatusStopped) && !irq_seen_) fail("STATUS " + hex(after) + " after RESUME");
  if (trace_) {
    std::printf("resumed at cycle %llu, STATUS %s\n", static_cast<unsigned long long>(cycle_),
                hex(after).c_str());
  }

  // A request that was lowered while a fault trap was handled goes up again now. The request
  // schedule stands still while the unit is stopped, so that requests do not pile up behind a
  // trap and hold the unit at one point.
  if (interrupt_pending_ && !dut_->irq_req_i) raise_interrupt();
  if (plan_.schedule_stops) load_cycle_ += cycle_ - entry;
  return true;
}

void TopBench::check_against_reference() {
  if (!reference_) return;
  int mismatches = 0;
  auto compare = [&](const std::string& what, uint64_t expected, uint64_t actual) {
    if (expected != actual && ++mismatches <= 8) {
      fail("against the run without traps: " + what + " expected " + hex(expected) +
           " actual " + hex(actual));
    }
  };
  for (uint32_t word = 0; word < nvp::kTcmWords; word++) {
    compare("TCM word " + hex(word), reference_->tcm(word), model_->tcm(word));
  }
  for (int reg = 0; reg < nvp::kRegs; reg++) {
    for (int elem = 0; elem < nvp::kElems; elem++) {
      compare("v" + std::to_string(reg) + "[" + std::to_string(elem) + "]",
              reference_->vreg(reg, elem), model_->vreg(reg, elem));
    }
  }
  for (int vec = 0; vec < 8; vec++) {
    for (int elem = 0; elem < nvp::kLanes; elem++) {
      uint64_t low[2];
      uint16_t high[2];
      reference_->accumulator(vec, elem, low[0], high[0]);
      model_->accumulator(vec, elem, low[1], high[1]);
      const std::string name = "acc" + std::to_string(vec) + "[" + std::to_string(elem) + "]";
      compare(name + " low", low[0], low[1]);
      compare(name + " high", high[0], high[1]);
    }
  }
  for (int n = 0; n < nvp::kAregs; n++) {
    compare("A" + std::to_string(n) + ".ADDR", reference_->areg(n).addr, model_->areg(n).addr);
  }
  compare("MODE", reference_->mode(), model_->mode());
  // A flag the handler cleared while stopped may be missing, never extra
  compare("FLAGS the handler left alone", reference_->flag_bits() & ~flags_cleared_,
          model_->flag_bits() & ~flags_cleared_);
  compare("FLAGS beyond the run without traps", 0, model_->flag_bits() & ~reference_->flag_bits());
  compare("commits", reference_->commits(), model_->commits());
}

void TopBench::report_traps(const std::string& results_file) {
  auto count = [](uint64_t value) { return static_cast<unsigned long long>(value); };
  char line[720];
  std::snprintf(line, sizeof line,
                "%s trap points %llu (protection %llu, binary32 %llu, watchpoint %llu, "
                "interrupt %llu, halt "
                "%llu, abort %llu; %llu while the loop buffer fills, %llu from the buffer), entry "
                "latency worst %llu cycles over %llu interrupts and halts and %llu over %llu abort "
                "entries, from detection at the "
                "unit boundaries worst %llu over %llu protection, %llu over %llu binary32 and "
                "%llu over %llu watchpoint traps, limit %llu\n",
                test_.c_str(), count(stats_.total()), count(stats_.by_cause[1]),
                count(stats_.by_cause[2]), count(stats_.by_cause[3]), count(stats_.by_cause[4]),
                count(stats_.by_cause[5]), count(stats_.by_cause[6]), count(stats_.filling),
                count(stats_.from_buffer), count(stats_.worst), count(stats_.measured),
                count(stats_.abort_worst), count(stats_.abort_measured),
                count(stats_.fault_worst[nvp::kCauseProtection]),
                count(stats_.fault_measured[nvp::kCauseProtection]),
                count(stats_.fault_worst[nvp::kCauseBinary32]),
                count(stats_.fault_measured[nvp::kCauseBinary32]),
                count(stats_.fault_worst[nvp::kCauseWatchpoint]),
                count(stats_.fault_measured[nvp::kCauseWatchpoint]), count(kEntryLimit));
  std::fputs(line, stdout);
  if (FILE* file = std::fopen(results_file.c_str(), "a")) {
    std::fputs(line, file);
    std::fclose(file);
  } else {
    fail("cannot write " + results_file);
  }
}
