// Instruction-level reference model of Nyssa-VPU
#include "nvp_model.h"
#include "nvp_model_fp.h"
#include "nvp_model_impl.h"
#include "nvp_model_units.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace nvp {

namespace {

// Instruction word fields
uint32_t field(uint64_t word, int lo, int width) {
  return static_cast<uint32_t>((word >> lo) & ((uint64_t{1} << width) - 1));
}

enum Unit { kCtrl = 0, kMac = 1, kFma = 2, kRot = 3, kPerm = 4, kLsu = 5 };

enum CtrlFunc {
  kNop = 0, kLoop = 1, kSetvl = 2, kSetmode = 3, kSeta = 4,
  kSetab = 5, kGeta = 6, kRet = 7, kSync = 8, kAdda = 9
};

enum MacFunc {
  kVmul = 0, kVmac = 1, kVmsu = 2, kVmacs = 3, kVmacr = 4, kVmsur = 5, kVrdacc = 6,
  kVadd = 8, kVsub = 9, kVshl = 10, kVshr = 11, kVseq = 12, kVslt = 13, kVsle = 14,
  kVmin = 15, kVmax = 16, kVabs = 17, kVand = 18, kVor = 19, kVxor = 20
};

constexpr uint32_t kVrotk = 0;
constexpr uint32_t kVbfly = 7;

enum Rounding { kFloor = 0, kHalfUp = 1, kHalfEven = 2, kTowardZero = 3 };

}  // namespace

Fields decode(uint64_t word) {
  Fields f;
  f.unit = field(word, 61, 3);
  f.func = field(word, 56, 5);
  f.vd = field(word, 51, 5);
  f.vs1 = field(word, 46, 5);
  f.vs2 = field(word, 41, 5);
  f.vs3 = field(word, 36, 5);
  f.ar = field(word, 33, 3);
  f.acc = field(word, 30, 3);
  f.src = field(word, 28, 2);
  f.rnd_en = field(word, 27, 1);
  f.rnd = field(word, 25, 2);
  f.sat_en = field(word, 24, 1);
  f.sat = field(word, 23, 1);
  f.postmod = field(word, 22, 1);
  f.wb = field(word, 21, 1);
  f.shift = static_cast<int>(field(word, 15, 6)) - (field(word, 20, 1) ? 64 : 0);
  f.q15 = field(word, 14, 1);
  f.amode = field(word, 12, 2);
  f.circ = field(word, 11, 1);
  f.log2n = field(word, 7, 4);
  f.imm = field(word, 0, 7);
  return f;
}

namespace {

bool mac_uses_b(uint32_t func) { return func != kVabs && func != kVrdacc; }

bool fma_uses_b(uint32_t func) { return func <= 10; }

bool mac_readout(const Fields& f) {
  return f.func == kVmul || f.func == kVrdacc || (f.wb && f.func >= kVmac && f.func <= kVmsur);
}

bool undefined_encoding(const Command& command) {
  const Fields f = decode(command.instr);
  if (f.unit >= 6 || f.src == 3 || f.amode == 3) return true;

  // SRC 2 only where a MAC or binary32 function has a b operand
  bool elem_ok = false;
  switch (f.unit) {
    case kCtrl:
      if (f.func > kAdda) return true;
      if (f.func == kLoop && (f.imm == 0 || f.imm > 64)) return true;
      if (f.func == kSetvl) {
        const uint32_t vl = command.scalar0 & 0x7f;
        if (vl == 0 || vl > 64) return true;
      }
      break;
    case kMac:
      if (f.func == 7 || f.func > kVxor) return true;
      if (mac_readout(f) && (f.q15 ? 15 : 31) + f.shift < 0) return true;
      elem_ok = mac_uses_b(f.func);
      break;
    case kFma:
      if (f.func > 14) return true;
      elem_ok = fma_uses_b(f.func);
      break;
    case kRot:
      if (f.func > 10) return true;
      if (f.func == kVrotk && (f.log2n == 0 || f.log2n > 12)) return true;
      break;
    case kPerm:
      if (f.func > 11) return true;
      if (f.func == kVbfly && f.imm > 5) return true;
      break;
    case kLsu:
      if (f.func > 1) return true;
      if (f.circ && f.amode == 2) return true;
      break;
  }
  return f.src == 2 && !elem_ok;
}

// Two's complement wrap of x to width bits
i128 wrap(i128 x, int width) {
  const i128 one = 1;
  const i128 mask = (one << width) - 1;
  i128 low = x & mask;
  if (low & (one << (width - 1))) low -= (one << width);
  return low;
}

i128 round_shift(i128 x, int n, uint32_t mode) {
  if (n == 0) return x;
  const i128 one = 1;
  const i128 floor_q = x >> n;
  const i128 rem = x - (floor_q << n);
  const i128 half = one << (n - 1);
  switch (mode) {
    case kFloor:
      return floor_q;
    case kHalfUp:
      return rem >= half ? floor_q + 1 : floor_q;
    case kHalfEven:
      if (rem > half) return floor_q + 1;
      if (rem == half) return floor_q + (floor_q & 1);
      return floor_q;
    default:
      return (x < 0 && rem != 0) ? floor_q + 1 : floor_q;
  }
}

int32_t sext16(uint32_t value) { return static_cast<int16_t>(value & 0xffff); }

}  // namespace

void Model::Impl::reset_control() {
  entries.clear();
  decode_bodies.clear();
  pc = 0;
  frontier = 0;
  base = 0;
  skip = 0;
  loop = {};
  fill = 0;
  filling = false;
  areg = {};
  mode = 64 | (kHalfEven << 7) | (1u << 9);
  error = 0;
  flags = 0;
  results.clear();
  commits = 0;
  arrivals_before = 0;
  regions = {};
  watchpoints = {};
  trapped = false;
  record = {};
  traps = 0;
  clear_resume();
}

// Decode checks the static loop structure as commands arrive, so a rejection never depends on
// the counts.
void Model::Impl::decode_push(const Command& command) {
  const size_t index = entries.size();
  while (!decode_bodies.empty() && decode_bodies.back().last < index) decode_bodies.pop_back();

  uint32_t reject = undefined_encoding(command) ? kErrorUndefined : 0;
  const Fields f = decode(command.instr);
  if (!reject && f.unit == kCtrl && f.func == kLoop) {
    const size_t depth = decode_bodies.size();
    const size_t end = index + f.imm;
    if (depth >= kLevels) {
      reject = kErrorNesting;
    } else if (depth > 0) {
      if (end - decode_bodies.front().first >= 64) {
        reject = kErrorBody;
      } else if (end > decode_bodies.back().last) {
        reject = kErrorOverlap;
      }
    }
    if (!reject) decode_bodies.push_back({index + 1, end});
  }
  error |= reject;
  entries.push_back({command, reject != 0});
}

uint32_t Model::Impl::post_modify(const Areg& reg, uint32_t step, bool circ) const {
  const uint32_t sum = reg.addr + step;
  if (!circ) return sum;
  const int64_t value = static_cast<int64_t>(reg.addr) + static_cast<int32_t>(step);
  const int64_t base_value = reg.base;
  const int64_t end = base_value + reg.length;
  if (value >= end) return static_cast<uint32_t>(value - reg.length);
  if (value < base_value) return static_cast<uint32_t>(value + reg.length);
  return static_cast<uint32_t>(value);
}

uint32_t Model::Impl::saturate(int64_t x, bool sat, int width) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  const int64_t low = -(int64_t{1} << (width - 1));
  const uint32_t mask = width == 32 ? 0xffffffffu : ((1u << width) - 1);
  if (!sat) return static_cast<uint32_t>(x) & mask;
  if (x > high) {
    flags |= kFlagSaturation;
    return static_cast<uint32_t>(high) & mask;
  }
  if (x < low) {
    flags |= kFlagSaturation;
    return static_cast<uint32_t>(low) & mask;
  }
  return static_cast<uint32_t>(x) & mask;
}

uint32_t Model::Impl::readout(i128 x, const Fields& f, int width, int fraction) {
  const i128 shifted = round_shift(x, fraction + f.shift, rounding(f));
  const uint32_t mask = width == 32 ? 0xffffffffu : ((1u << width) - 1);
  if (!saturating(f)) return static_cast<uint32_t>(shifted) & mask;
  const i128 high = (i128{1} << (width - 1)) - 1;
  const i128 low = -(i128{1} << (width - 1));
  if (shifted > high) {
    flags |= kFlagSaturation;
    return static_cast<uint32_t>(high) & mask;
  }
  if (shifted < low) {
    flags |= kFlagSaturation;
    return static_cast<uint32_t>(low) & mask;
  }
  return static_cast<uint32_t>(shifted) & mask;
}

// One Q31 element or one Q15 half. acc_value is the 80-bit entry or a 40-bit half.
uint32_t Model::Impl::mac_lane(const Fields& f, uint32_t a_bits, uint32_t b_bits,
                               uint32_t c_bits, i128& acc_value, bool& writes_vd) {
  const int width = f.q15 ? 16 : 32;
  const int fraction = f.q15 ? 15 : 31;
  const int acc_width = f.q15 ? 40 : 80;
  const int64_t a = f.q15 ? sext16(a_bits) : static_cast<int32_t>(a_bits);
  const int64_t b = f.q15 ? sext16(b_bits) : static_cast<int32_t>(b_bits);
  const int64_t c = f.q15 ? sext16(c_bits) : static_cast<int32_t>(c_bits);
  const i128 p = static_cast<i128>(a) * b;
  const uint32_t k = f.q15 ? (b_bits & 0xf) : (b_bits & 0x1f);
  const uint32_t ones = f.q15 ? 0xffffu : 0xffffffffu;
  const bool sat = saturating(f);
  writes_vd = true;

  switch (f.func) {
    case kVmul:
      return readout(p, f, width, fraction);
    case kVmac:
    case kVmsu:
    case kVmacs:
    case kVmacr:
    case kVmsur: {
      const i128 scaled_c = static_cast<i128>(c) << fraction;
      if (f.func == kVmac) acc_value = wrap(acc_value + p, acc_width);
      if (f.func == kVmsu) acc_value = wrap(acc_value - p, acc_width);
      if (f.func == kVmacs) acc_value = wrap(p, acc_width);
      if (f.func == kVmacr) acc_value = wrap(scaled_c + p, acc_width);
      if (f.func == kVmsur) acc_value = wrap(scaled_c - p, acc_width);
      writes_vd = f.wb;
      return f.wb ? readout(acc_value, f, width, fraction) : 0;
    }
    case kVrdacc:
      return readout(acc_value, f, width, fraction);
    case kVadd:
      return saturate(a + b, sat, width);
    case kVsub:
      return saturate(a - b, sat, width);
    case kVshl:
      return saturate(a * (int64_t{1} << k), sat, width);
    case kVshr:
      return saturate(static_cast<int64_t>(round_shift(a, k, rounding(f))), sat, width);
    case kVseq:
      return a == b ? ones : 0;
    case kVslt:
      return a < b ? ones : 0;
    case kVsle:
      return a <= b ? ones : 0;
    case kVmin:
      return static_cast<uint32_t>(a < b ? a : b) & ones;
    case kVmax:
      return static_cast<uint32_t>(a > b ? a : b) & ones;
    case kVabs:
      return saturate(a < 0 ? -a : a, sat, width);
    case kVand:
      return (a_bits & b_bits) & ones;
    case kVor:
      return (a_bits | b_bits) & ones;
    default:
      return (a_bits ^ b_bits) & ones;
  }
}

PassEnd Model::Impl::run_mac(const Fields& f, const Command& command, const Pass& pass) {
  // The element operand is read once, before any element of this instruction writes VD, and
  // its index may lie at or above VL. A resumed pass takes it from TRAP_SCALAR.
  PassEnd end;
  uint32_t scalar = command.scalar0;
  if (f.src == 2) {
    const Areg& reg = areg[f.ar];
    const uint32_t vreg = (f.vs2 + ((reg.addr >> 6) & 3)) & 31;
    scalar = pass.scalar_saved ? pass.scalar : vregs[vreg][reg.addr & 63];
    end.scalar_valid = true;
    end.scalar = scalar;
  }

  const uint32_t length = vl();
  const uint32_t last = std::min(length, pass.stop);
  for (uint32_t i = pass.first; i < last; ++i) {
    const uint32_t a = vregs[f.vs1][i];
    const uint32_t b = f.src == 0 ? vregs[f.vs2][i] : scalar;
    const uint32_t c = vregs[f.vs3][i];
    const int lane = static_cast<int>(i % kLanes);
    const int group = static_cast<int>(i / kLanes);
    i128& entry = acc[lane][(f.acc + group) % 8];
    bool writes_vd = true;
    uint32_t result;
    if (!f.q15) {
      result = mac_lane(f, a, b, c, entry, writes_vd);
    } else {
      i128 low = wrap(entry, 40);
      i128 high = wrap(entry >> 40, 40);
      const uint32_t result_low = mac_lane(f, a & 0xffff, b & 0xffff, c & 0xffff, low, writes_vd);
      const uint32_t result_high = mac_lane(f, a >> 16, b >> 16, c >> 16, high, writes_vd);
      const i128 mask40 = (i128{1} << 40) - 1;
      entry = wrap(((high & mask40) << 40) | (low & mask40), 80);
      result = (result_high << 16) | (result_low & 0xffff);
    }
    if (writes_vd) write_vreg(f.vd, static_cast<int>(i), result);
  }

  if (pass.stop < length) {
    end.cause = kCauseInterrupt;
    end.element = pass.stop;
    return end;
  }
  if (f.src == 2 && f.postmod) areg[f.ar].addr = post_modify(areg[f.ar], command.scalar1, f.circ);
  return end;
}

// An enabled overflow or invalid ends the pass at its element, with the lanes below written and
// their flags kept. A resumed pass at that element writes the default result instead.
PassEnd Model::Impl::run_fma(const Fields& f, const Command& command, const Pass& pass) {
  PassEnd end;
  uint32_t scalar = command.scalar0;
  if (f.src == 2) {
    const Areg& reg = areg[f.ar];
    const uint32_t vreg = (f.vs2 + ((reg.addr >> 6) & 3)) & 31;
    scalar = pass.scalar_saved ? pass.scalar : vregs[vreg][reg.addr & 63];
    end.scalar_valid = true;
    end.scalar = scalar;
  }

  const uint32_t rounding = f.rnd_en ? f.rnd : (mode >> 10) & 3;
  const bool ftz = (mode >> 12) & 1;
  const uint32_t trap_enables = ((mode >> 13) & 1 ? binary32::kOverflow : 0) |
                                ((mode >> 14) & 1 ? binary32::kInvalid : 0);
  const uint32_t length = vl();
  const uint32_t last = std::min(length, pass.stop);
  for (uint32_t i = pass.first; i < last; ++i) {
    const uint32_t b = f.src == 0 ? vregs[f.vs2][i] : scalar;
    uint32_t element_flags = 0;
    const uint32_t result = binary32::execute(f.func, vregs[f.vs1][i], b, vregs[f.vs3][i],
                                              rounding, ftz, element_flags);
    const bool suppressed = pass.suppress_binary32 && i == pass.first;
    if ((element_flags & trap_enables) && !suppressed) {
      end.cause = kCauseBinary32;
      end.element = i;
      return end;
    }
    flags |= element_flags;
    write_vreg(f.vd, static_cast<int>(i), result);
  }

  if (pass.stop < length) {
    end.cause = kCauseInterrupt;
    end.element = pass.stop;
    return end;
  }
  if (f.src == 2 && f.postmod) areg[f.ar].addr = post_modify(areg[f.ar], command.scalar1, f.circ);
  return end;
}

PassEnd Model::Impl::run_lsu(const Fields& f, const Command& command, const Pass& pass) {
  const Areg reg = areg[f.ar];
  const uint32_t length = vl();
  const int64_t stride = f.amode == 0 ? 4 : static_cast<int32_t>(command.scalar0);
  const bool store = f.func == 1;

  // The circular bound is a property of the instruction and fails every element
  bool circular_ok = true;
  if (f.circ) {
    const int64_t magnitude = stride < 0 ? -stride : stride;
    const bool inside = reg.addr >= reg.base && static_cast<uint64_t>(reg.addr) <
                                                    static_cast<uint64_t>(reg.base) + reg.length;
    circular_ok = 8 * magnitude <= reg.length && inside;
  }

  // Addresses and checks in element order, up to the first element with a cause
  PassEnd end;
  std::array<uint32_t, kElems> address{};
  uint32_t last = std::min(length, pass.stop);
  for (uint32_t i = pass.first; i < last; ++i) {
    uint32_t a;
    if (f.amode == 2) {
      a = reg.addr + vregs[f.vs2][i];
    } else if (f.circ) {
      const int64_t offset = static_cast<int64_t>(reg.addr) - reg.base + stride * i;
      const int64_t len = reg.length;
      const int64_t wrapped = len > 0 ? ((offset % len) + len) % len : offset;
      a = static_cast<uint32_t>(reg.base + wrapped);
    } else {
      a = static_cast<uint32_t>(reg.addr + stride * static_cast<int64_t>(i));
    }
    address[i] = a;

    const uint32_t detail = check_protection(a, store, circular_ok);
    const bool watched = watch_hit(a, store) && !(i == pass.first && pass.suppress_watch);
    if (detail != kFaultNone || watched) {
      end.cause = detail != kFaultNone ? kCauseProtection : kCauseWatchpoint;
      end.element = i;
      end.detail = detail;
      last = i;
      break;
    }
  }

  // Element order, so the higher of two elements on one word wins
  for (uint32_t i = pass.first; i < last; ++i) {
    const uint32_t word = address[i] >> 2;
    if (!store) {
      vregs[f.vd][i] = tcm[word];
      vreg_written[f.vd][i] = tcm_written[word];
    } else {
      tcm[word] = vregs[f.vs1][i];
      tcm_written[word] = vreg_written[f.vs1][i];
    }
  }

  if (end.cause != kCauseNone) return end;
  if (pass.stop < length) {
    end.cause = kCauseInterrupt;
    end.element = pass.stop;
    return end;
  }
  if (f.postmod) areg[f.ar].addr = post_modify(reg, command.scalar1, f.circ);
  return end;
}

void Model::Impl::run_ctrl(const Fields& f, const Command& command, int position) {
  Areg& reg = areg[f.ar];
  switch (f.func) {
    case kLoop: {
      const uint32_t count = command.scalar0 & 0xffff;
      if (count == 0) {
        skip = f.imm;
        break;
      }
      int level = 0;
      while (level < kLevels && loop[level].active) ++level;
      if (level == 0) {
        base = pc + 1;
        fill = 0;
        filling = true;
        loop[0] = {true, 0, f.imm - 1, count};
      } else {
        loop[level] = {true, static_cast<uint32_t>(position + 1),
                       static_cast<uint32_t>(position) + f.imm, count};
      }
      break;
    }
    case kSetvl:
      mode = (mode & ~0x7fu) | (command.scalar0 & 0x7f);
      break;
    case kSetmode:
      mode = (mode & 0x7f) | (command.scalar0 & 0x7f80);
      break;
    case kSeta:
      reg.addr = command.scalar0;
      if (f.postmod) reg.addr = post_modify(reg, command.scalar1, f.circ);
      break;
    case kSetab:
      reg.base = command.scalar0;
      reg.length = command.scalar1;
      break;
    case kGeta:
      results.push_back(reg.addr);
      if (f.postmod) reg.addr = post_modify(reg, command.scalar1, f.circ);
      break;
    case kRet:
      results.push_back(command.scalar0);
      break;
    case kAdda:
      reg.addr = post_modify(reg, command.scalar1, f.circ);
      break;
    default:
      break;
  }
}

PassEnd Model::Impl::run(const Fields& f, const Command& command, const Pass& pass) {
  switch (f.unit) {
    case kMac:
      return run_mac(f, command, pass);
    case kLsu:
      return run_lsu(f, command, pass);
    case kFma:
      return run_fma(f, command, pass);
    case kRot:
    case kPerm: {
      // Cleared at dispatch, so a pass always runs whole
      UnitState state{vregs, vreg_written, mode, flags, results};
      if (f.unit == kRot) {
        run_rotator(state, command);
      } else {
        run_permute(state, command);
      }
      return PassEnd{};
    }
    default:
      break;
  }
  std::fprintf(stderr,
               "nvp model: unit %u function %u is not modelled, instruction 0x%016llx\n", f.unit,
               f.func, static_cast<unsigned long long>(command.instr));
  std::abort();
}

bool Model::Impl::step(Committed& out) {
  if (trapped || pc >= entries.size()) return false;
  const Entry& entry = entries[pc];
  const Command command = entry.command;
  const Fields f = decode(command.instr);
  const bool in_body = loop[0].active;
  const int position = in_body ? static_cast<int>(pc - base) : -1;

  // Rejected commands and skipped body entries commit as NOPs
  const bool skipped = skip > 0;
  const bool executes = !entry.rejected && !skipped;
  if (executes && f.unit == kCtrl) {
    run_ctrl(f, command, position);
  } else if (executes) {
    const Pass pass = resume_pass();
    const PassEnd end = run(f, command, pass);
    if (end.cause != kCauseNone) {
      take_trap(end, pass);
      return false;
    }
  }
  if (skipped) --skip;
  clear_resume();

  // Loop sequencing
  size_t next = pc + 1;
  if (in_body) {
    if (filling && static_cast<uint32_t>(position) + 1 > fill) fill = position + 1;
    // The fill ends at the first commit of the outermost body's last entry, even when an inner
    // level that ends on the same entry branches back and level 0 does not step yet
    if (loop[0].last == static_cast<uint32_t>(position)) filling = false;
    for (int level = kLevels - 1; level >= 0; --level) {
      if (!loop[level].active) continue;
      if (loop[level].last != static_cast<uint32_t>(position)) break;
      --loop[level].remaining;
      if (loop[level].remaining > 0) {
        next = base + loop[level].start;
        break;
      }
      loop[level].active = false;
      if (level == 0) fill = 0;
    }
  }
  frontier = std::max(frontier, pc + 1);
  pc = next;
  ++commits;
  out = committed_state(executes ? command.instr : 0);
  return true;
}

Committed Model::Impl::committed_state(uint64_t instr) const {
  Committed state;
  state.instr = instr;
  state.loop = loop;
  state.fill = fill;
  state.filling = filling;
  state.areg = areg;
  state.mode = mode;
  return state;
}

Model::Model() : impl_(new Impl) { impl_->reset_control(); }

Model::~Model() { delete impl_; }

std::unique_ptr<Model> Model::clone() const {
  std::unique_ptr<Model> copy(new Model());
  *copy->impl_ = *impl_;
  return copy;
}

void Model::reset() { impl_->reset_control(); }

void Model::push(const Command& command) { impl_->decode_push(command); }

bool Model::commit(Committed& out) { return impl_->step(out); }

bool Model::pop_result(uint32_t& value) {
  if (impl_->results.empty()) return false;
  value = impl_->results.front();
  impl_->results.pop_front();
  return true;
}

uint32_t Model::vreg(int reg, int elem) const { return impl_->vregs[reg][elem]; }

void Model::set_vreg(int reg, int elem, uint32_t value) { impl_->write_vreg(reg, elem, value); }

uint32_t Model::tcm(uint32_t word) const { return impl_->tcm[word]; }

void Model::set_tcm(uint32_t word, uint32_t value) {
  impl_->tcm[word] = value;
  impl_->tcm_written[word] = true;
}

uint32_t Model::error_bits() const { return impl_->error; }

uint32_t Model::flag_bits() const { return impl_->flags; }

uint32_t Model::mode() const { return impl_->mode; }

void Model::set_mode(uint32_t mode) { impl_->mode = mode & 0x7fff; }

Areg Model::areg(int index) const { return impl_->areg[index]; }

void Model::accumulator(int vec, int elem, uint64_t& low, uint16_t& high) const {
  const i128 value = impl_->acc[elem % kLanes][(vec + elem / kLanes) % 8];
  low = static_cast<uint64_t>(value);
  high = static_cast<uint16_t>(static_cast<uint64_t>(value >> 64));
}

bool Model::vreg_defined(int reg, int elem) const { return impl_->vreg_written[reg][elem]; }

bool Model::tcm_defined(uint32_t word) const { return impl_->tcm_written[word]; }

void Model::clear_errors(uint32_t bits) { impl_->error &= ~bits; }

void Model::clear_flags(uint32_t bits) { impl_->flags &= ~bits; }


uint32_t Model::trap_cause() const {
  const TrapRecord& record = impl_->record;
  return (record.cause & 7) | (record.detail & 7) << 4 | (record.element & 63) << 8 |
         uint32_t{record.watch_taken} << 16 | uint32_t{record.binary32_taken} << 17 |
         uint32_t{record.scalar_valid} << 20;
}

uint64_t Model::commits() const { return impl_->commits; }

size_t Model::pending_results() const { return impl_->results.size(); }

}  // namespace nvp
