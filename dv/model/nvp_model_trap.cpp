// Reference model: protection, watchpoints, trap records, resume and ABORT
#include <algorithm>
#include <cstdio>
#include <string>

#include "nvp_model.h"
#include "nvp_model_impl.h"

namespace nvp {

namespace {

constexpr uint32_t kUnitCtrl = 0;
constexpr uint32_t kUnitBinary32 = 2;
constexpr uint32_t kUnitLsu = 5;
constexpr uint32_t kTcmBytes = 4 * kTcmWords;
constexpr uint32_t kModeTrapEnables = 3u << 13;

}  // namespace

// Fault detail of one element, in the order alignment, range, region, circular bound
uint32_t Model::Impl::check_protection(uint32_t address, bool store, bool circular_ok) const {
  if (address & 3) return kFaultAlignment;
  if (address >= kTcmBytes) return kFaultRange;
  for (const Region& region : regions) {
    const bool denied = store ? region.deny_store : region.deny_load;
    if (region.enable && denied && address >= region.base && address < region.limit) {
      return kFaultRegion;
    }
  }
  if (!circular_ok) return kFaultCircular;
  return kFaultNone;
}

bool Model::Impl::watch_hit(uint32_t address, bool store) const {
  for (const Watchpoint& watch : watchpoints) {
    const bool kind = store ? watch.on_store : watch.on_load;
    if (watch.enable && kind && ((address ^ watch.addr) & watch.mask) == 0) return true;
  }
  return false;
}

Pass Model::Impl::resume_pass() const {
  Pass pass;
  pass.first = resume_element;
  pass.suppress_binary32 = taken_binary32;
  pass.suppress_watch = taken_watch;
  pass.scalar_saved = scalar_saved;
  pass.scalar = saved_scalar;
  return pass;
}

void Model::Impl::clear_resume() {
  resume_element = 0;
  taken_binary32 = false;
  taken_watch = false;
  scalar_saved = false;
  saved_scalar = 0;
}

// A point past the last pushed command is the next command to arrive
Point Model::Impl::point_at_pc() const {
  Point point{};
  point.commit = commits;
  point.arrival = arrivals_before + static_cast<uint32_t>(pc);
  point.slot = (arrivals_before + static_cast<uint32_t>(std::max(frontier, pc))) % kCmdqDepth;
  point.in_body = loop[0].active;
  point.position = point.in_body ? static_cast<uint32_t>(pc - base) : 0;
  point.from_buffer = point.in_body && (!filling || point.position < fill);
  point.resume = resume_element;
  if (pc >= entries.size()) return point;
  point.arrived = true;
  const Entry& entry = entries[pc];
  const Fields f = decode(entry.command.instr);
  point.instr = entry.command.instr;
  point.skipped = entry.rejected || skip > 0;
  const bool vector = !point.skipped && f.unit != kUnitCtrl;
  point.elements = vector ? vl() : 0;
  point.may_trap = vector && (f.unit == kUnitLsu ||
                              (f.unit == kUnitBinary32 && (mode & kModeTrapEnables) != 0));
  return point;
}

// The trapping instruction stays at pc. Its taken flags survive a later trap at the same element
// and are dropped once that element has completed.
void Model::Impl::take_trap(const PassEnd& end, const Pass& pass) {
  record = {};
  record.cause = end.cause;
  record.element = end.element;
  record.detail = end.detail;
  record.point = point_at_pc();
  record.state = committed_state(record.point.instr);

  const bool nothing_issued = end.element == pass.first &&
                              (end.cause == kCauseInterrupt || end.cause == kCauseHalt);
  record.scalar_valid = pass.scalar_saved || (end.scalar_valid && !nothing_issued);
  record.scalar = pass.scalar_saved ? pass.scalar : end.scalar;

  if (end.element != resume_element) {
    taken_binary32 = false;
    taken_watch = false;
  }
  if (end.cause == kCauseBinary32) taken_binary32 = true;
  if (end.cause == kCauseWatchpoint) taken_watch = true;
  record.watch_taken = taken_watch;
  record.binary32_taken = taken_binary32;
  if (!record.scalar_valid) record.scalar = 0;
  resume_element = end.element;
  scalar_saved = record.scalar_valid;
  saved_scalar = record.scalar;
  trapped = true;
  ++traps;
}

void Model::set_region(int index, const Region& region) { impl_->regions[index] = region; }

void Model::set_watchpoint(int index, const Watchpoint& watchpoint) {
  impl_->watchpoints[index] = watchpoint;
}

Region Model::region(int index) const { return impl_->regions[index]; }

Watchpoint Model::watchpoint(int index) const { return impl_->watchpoints[index]; }

bool Model::trapped() const { return impl_->trapped; }

const TrapRecord& Model::trap_record() const { return impl_->record; }

uint64_t Model::traps() const { return impl_->traps; }

bool Model::next_point(Point& point) const {
  point = impl_->point_at_pc();
  return point.arrived;
}

void Model::set_arrival_base(uint32_t arrivals) { impl_->arrivals_before = arrivals; }

bool Model::element_address(uint32_t elem, uint32_t& address, bool& store) const {
  const Impl& m = *impl_;
  if (m.pc >= m.entries.size()) return false;
  const Command& command = m.entries[m.pc].command;
  const Fields f = decode(command.instr);
  if (f.unit != kUnitLsu || m.entries[m.pc].rejected || m.skip > 0) return false;
  const Areg& reg = m.areg[f.ar];
  const int64_t stride = f.amode == 0 ? 4 : static_cast<int32_t>(command.scalar0);
  if (f.amode == 2) {
    address = reg.addr + m.vregs[f.vs2][elem];
  } else if (f.circ && reg.length > 0) {
    const int64_t offset = static_cast<int64_t>(reg.addr) - reg.base + stride * elem;
    const int64_t len = reg.length;
    address = static_cast<uint32_t>(reg.base + ((offset % len) + len) % len);
  } else {
    address = static_cast<uint32_t>(reg.addr + stride * static_cast<int64_t>(elem));
  }
  store = f.func == 1;
  return true;
}

bool Model::interrupt(uint32_t cause, uint32_t element, std::string& reason) {
  Impl& m = *impl_;
  if (m.trapped) {
    reason = "the model is already trapped";
    return false;
  }

  // The point is the resume element, or a later group boundary of an instruction that can trap
  const Point point = m.point_at_pc();
  const bool at_resume = element == point.resume;
  const bool at_group = point.may_trap && element > point.resume && element % kLanes == 0 &&
                        element < point.elements;
  // An abort whose entry meets a fault ends at the fault's element
  bool at_fault = false;
  if (!at_resume && !at_group && cause == kCauseAbort && point.arrived && point.elements > 0) {
    Impl trial = m;
    const Impl::Entry& entry = m.entries[m.pc];
    const PassEnd end = trial.run(decode(entry.command.instr), entry.command, m.resume_pass());
    at_fault = end.cause != kCauseNone && end.cause != kCauseInterrupt && end.element == element;
  }
  if (!at_resume && !at_group && !at_fault) {
    reason = "element " + std::to_string(element) + " is not a legal point (resume element " +
             std::to_string(point.resume) + ", VL " + std::to_string(point.elements) +
             (point.may_trap ? ")" : ", instruction cleared at dispatch)");
    return false;
  }

  const Pass pass = [&] {
    Pass resumed = m.resume_pass();
    resumed.stop = element;
    return resumed;
  }();
  PassEnd end;
  end.cause = cause;
  end.element = element;
  if (point.arrived && point.elements > 0 && element > pass.first) {
    const Impl::Entry& entry = m.entries[m.pc];
    end = m.run(decode(entry.command.instr), entry.command, pass);
    if (end.cause != kCauseInterrupt) {
      m.take_trap(end, pass);
      reason = "the model traps with cause " + std::to_string(end.cause) + " at element " +
               std::to_string(end.element) + ", below the recorded point";
      return false;
    }
    end.cause = cause;
  } else if (point.elements > 0) {
    // Nothing issued, but the element operand of a resumed instruction is still saved
    end.scalar_valid = pass.scalar_saved;
    end.scalar = pass.scalar;
  }
  m.take_trap(end, pass);
  return true;
}

void Model::resume() { impl_->trapped = false; }

// An and MODE keep their committed values, and the loop state reads 0
void Model::abort(size_t accepted) {
  Impl& m = *impl_;
  m.arrivals_before += static_cast<uint32_t>(accepted);
  m.entries.clear();
  m.decode_bodies.clear();
  m.pc = 0;
  m.frontier = 0;
  m.base = 0;
  m.skip = 0;
  m.loop = {};
  m.fill = 0;
  m.filling = false;
  m.results.clear();
  m.trapped = false;
  m.clear_resume();
}

}  // namespace nvp
