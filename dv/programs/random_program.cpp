// Legal random main-path programs
#include <algorithm>
#include <array>
#include <memory>
#include <utility>
#include <random>
#include <string>
#include <vector>

#include "nvp_asm.h"
#include "nvp_asm_fp.h"
#include "programs.h"
#include "random_vector.h"

namespace nvp {

namespace {

// Every address stays in [kDataLow, kDataHigh). Address registers point into
// [kPointerLow, kPointerHigh), and no access reaches further than kReach from its pointer.
constexpr uint32_t kDataLow = 0x4000;
constexpr uint32_t kDataHigh = 0xc000;
constexpr uint32_t kPointerLow = 0x5000;
constexpr uint32_t kPointerHigh = 0xb000;
constexpr int32_t kMaxStride = 64;
constexpr int32_t kReach = 4096;
constexpr uint32_t kIndexRegs = 28;  // v28 to v31 hold byte offsets and are never written
constexpr int kCircularRegs = 4;     // a0 to a3 are circular, a4 to a7 linear

class Generator {
 public:
  Generator(uint32_t seed, RandomMode mode, bool vector_units = false)
      : random_(seed), mode_(mode) {
    if (vector_units) vector_items_ = std::make_unique<VectorItems>(random_, kIndexRegs);
  }

  Program build(uint32_t seed, int items);

 private:
  struct Pointer {
    uint32_t base;
    uint32_t length;
    bool known;
    uint32_t addr;
  };

  uint32_t below(uint32_t n) { return static_cast<uint32_t>(random_() % n); }
  bool chance(uint32_t percent) { return below(100) < percent; }
  int32_t word_step(int32_t magnitude) {
    const int32_t words = magnitude / 4;
    return 4 * (static_cast<int32_t>(below(static_cast<uint32_t>(2 * words + 1))) - words);
  }
  uint32_t element_value();
  uint32_t inside(const Pointer& pointer) { return pointer.base + 4 * below(pointer.length / 4); }
  void new_buffer(int ar, std::vector<Command>& out);

  void instruction(std::vector<Command>& out, bool in_loop);
  void mixed_instruction(std::vector<Command>& out, bool in_loop);
  void mac_instruction(std::vector<Command>& out);
  int32_t readout_shift(uint32_t func, const MacOptions& options);
  void binary32_instruction(std::vector<Command>& out);
  void mode_change(std::vector<Command>& out);
  void trap_window(std::vector<Command>& out);
  void element_options(uint32_t src, uint32_t& ar, bool& postmod, bool& circ, int32_t& step);
  void memory_instruction(std::vector<Command>& out, bool in_loop);
  void address_instruction(std::vector<Command>& out, bool in_loop);
  std::vector<Command> body(int depth, int budget);

  std::mt19937 random_;
  RandomMode mode_;
  bool mixed() const { return mode_ != RandomMode::kMainPath; }
  std::array<Pointer, kAregs> pointers_{};
  std::unique_ptr<VectorItems> vector_items_;
};

uint32_t Generator::element_value() {
  static const uint32_t edges[] = {0,          1,          0xffffffff, 0x7fffffff, 0x80000000,
                                   0x40000000, 0xc0000000, 0x7fff7fff, 0x80008000, 0x00018000,
                                   0x80000001, 4,          0xfffffffc, 0x00040004, 0x7fff8000};
  if (chance(15)) return edges[below(sizeof(edges) / sizeof(edges[0]))];

  // binary32 zeros, subnormals, extremes and NaNs, and normal values near 1 so that FMAs also
  // see ordinary arithmetic
  static const uint32_t binary32_edges[] = {
      0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0x00000001,
      0x807FFFFF, 0x00800000, 0x7F7FFFFF, 0x3F800000, 0x33800000, 0x3F7FFFFF, 0x4F000000};
  if (mixed() && chance(10)) {
    return binary32_edges[below(sizeof(binary32_edges) / sizeof(binary32_edges[0]))];
  }
  if (mixed() && chance(40)) {
    const uint32_t exponent = chance(20) ? below(24) : 120 + below(16);
    return (random_() & 0x80000000u) | exponent << 23 | (random_() & 0x7FFFFF);
  }
  return static_cast<uint32_t>(random_());
}

// Circular buffer inside the pointer window, a length that allows a stride of 4
void Generator::new_buffer(int ar, std::vector<Command>& out) {
  Pointer& pointer = pointers_[ar];
  pointer.length = 4 * (8 + below(chance(50) ? 16 : 500));
  pointer.base = kPointerLow + 4 * below((kPointerHigh - kPointerLow - pointer.length) / 4);
  pointer.addr = inside(pointer);
  pointer.known = true;
  out.push_back(setab(ar, pointer.base, pointer.length));
  out.push_back(seta(ar, pointer.addr));
}

// Mostly 0, often the -1 and -2 of Q2.30 and Q3.29 coefficients, then the whole legal range. A
// readout never goes below n = 0, and other functions ignore SHIFT, so they get any value.
int32_t Generator::readout_shift(uint32_t func, const MacOptions& options) {
  const bool readout =
      func == kVmul || func == kVrdacc || (options.wb && func >= kVmac && func <= kVmsur);
  const int32_t lowest = readout ? -(options.q15 ? 15 : 31) : -32;
  const uint32_t pick = below(100);
  if (pick < 50) return 0;
  if (pick < 65) return -1 - static_cast<int32_t>(below(2));
  if (pick < 75) return static_cast<int32_t>(below(8));
  if (pick < 80) return chance(50) ? lowest : 31;
  return lowest + static_cast<int32_t>(below(static_cast<uint32_t>(32 - lowest)));
}

void Generator::mac_instruction(std::vector<Command>& out) {
  static const uint32_t functions[] = {kVmul, kVmac, kVmsu, kVmacs, kVmacr, kVmsur, kVrdacc,
                                       kVadd, kVsub, kVshl, kVshr,  kVseq,  kVslt,  kVsle,
                                       kVmin, kVmax, kVabs, kVand,  kVor,   kVxor};
  const uint32_t func = functions[below(sizeof(functions) / sizeof(functions[0]))];
  MacOptions options;
  options.q15 = chance(40);
  if (chance(60)) options.rnd = static_cast<int>(below(4));
  if (chance(60)) options.sat = static_cast<int>(below(2));
  options.wb = chance(50);
  options.shift = readout_shift(func, options);
  options.ar = below(kAregs);
  uint32_t src = below(3);
  if (func == kVabs || func == kVrdacc) src = kSrcVector;

  // Element post-modify only on circular registers, in words, so loads and stores through the
  // same register stay aligned and inside the buffer. SRC 0 and 1 ignore POSTMOD.
  const Pointer& pointer = pointers_[options.ar];
  if (src == kSrcElement && options.ar < kCircularRegs && chance(50)) {
    options.postmod = true;
    options.circ = true;
    options.step = word_step(static_cast<int32_t>(pointer.length));
  } else if (src != kSrcElement && chance(10)) {
    options.postmod = true;
    options.circ = chance(50);
    options.step = static_cast<int32_t>(random_());
  }
  out.push_back(mac(func, below(kIndexRegs), below(kRegs), below(kRegs), below(kRegs), below(8),
                    src, element_value(), options));
}

// Element post-modify only on circular registers, in words, as for the MAC
void Generator::element_options(uint32_t src, uint32_t& ar, bool& postmod, bool& circ,
                                int32_t& step) {
  ar = below(kAregs);
  postmod = false;
  circ = false;
  step = 0;
  if (src == kSrcElement && ar < kCircularRegs && chance(50)) {
    postmod = true;
    circ = true;
    step = word_step(static_cast<int32_t>(pointers_[ar].length));
  } else if (src != kSrcElement && chance(10)) {
    postmod = true;
    circ = chance(50);
    step = static_cast<int32_t>(random_());
  }
}

void Generator::binary32_instruction(std::vector<Command>& out) {
  const uint32_t func = below(kVqcvtf + 1);
  uint32_t src = below(3);
  if (func > kVfle && src == kSrcElement) src = kSrcVector;
  FpOptions options;
  if (chance(40)) options.rnd = static_cast<int>(below(4));
  element_options(src, options.ar, options.postmod, options.circ, options.step);
  out.push_back(vfp(func, below(kIndexRegs), below(kRegs), below(kRegs), below(kRegs), src,
                    element_value(), options));
}

// Every mode field at random, trap enables off
void Generator::mode_change(std::vector<Command>& out) {
  out.push_back(setmode(mode_bits(below(4), chance(50), below(4), chance(30))));
}

// Trap enables on around instructions that cannot raise overflow or invalid, then off again,
// so the enables change with binary32 work in flight and nothing traps. With traps drawn, most
// windows hold binary32 instructions that can trap. VQCVTF is drawn more often there, because a
// register element at or above 1.0 in magnitude raises invalid.
void Generator::trap_window(std::vector<Command>& out) {
  static const uint32_t quiet[] = {kVfabs, kVfneg, kVfcvtq};
  out.push_back(setmode(mode_bits(below(4), chance(50), below(4), chance(30), chance(70),
                                  chance(70))));
  for (uint32_t count = 1 + below(6); count > 0; --count) {
    const uint32_t pick = below(3);
    if (pick == 0) {
      mac_instruction(out);
    } else if (pick == 1) {
      memory_instruction(out, false);
    } else if (mode_ == RandomMode::kMixedTraps && chance(30)) {
      out.push_back(vfp(kVqcvtf, below(kIndexRegs), below(kRegs), 0, 0, kSrcVector));
    } else if (mode_ == RandomMode::kMixedTraps && chance(60)) {
      binary32_instruction(out);
    } else {
      out.push_back(vfp(quiet[below(3)], below(kIndexRegs), below(kRegs), 0, 0, kSrcVector));
    }
  }
  mode_change(out);
}

void Generator::memory_instruction(std::vector<Command>& out, bool in_loop) {
  const bool load = chance(60);
  const uint32_t reg = load ? below(kIndexRegs) : below(kRegs);
  const uint32_t ar = below(kAregs);
  const Pointer& pointer = pointers_[ar];
  const bool circular_ar = ar < kCircularRegs;
  uint32_t amode = below(3);

  if (amode == kIndexed) {
    const uint32_t index = kIndexRegs + below(kRegs - kIndexRegs);
    out.push_back(load ? vld(reg, ar, kIndexed, false, false, 0, 0, index)
                       : vst(reg, ar, kIndexed, false, false, 0, 0, index));
    return;
  }

  // Circular form of a circular register, or a plain form whose reach stays in the window
  const bool circ = circular_ar && chance(70);
  int32_t stride = 4;
  if (amode == kStrided) {
    const int32_t limit =
        circ ? std::min<int32_t>(kMaxStride, static_cast<int32_t>(pointer.length / 8))
             : kMaxStride;
    stride = word_step(limit);
  }
  bool postmod = false;
  int32_t step = 0;
  if (circ) {
    postmod = chance(70);
    step = word_step(static_cast<int32_t>(pointer.length));
  } else if (!circular_ar && !in_loop && pointer.known && chance(50)) {
    step = word_step(256);
    const int64_t next = static_cast<int64_t>(pointer.addr) + step;
    postmod = next >= kPointerLow && next < kPointerHigh;
    if (postmod) pointers_[ar].addr = static_cast<uint32_t>(next);
  }
  out.push_back(load ? vld(reg, ar, amode, circ, postmod, step, stride)
                     : vst(reg, ar, amode, circ, postmod, step, stride));
}

void Generator::address_instruction(std::vector<Command>& out, bool in_loop) {
  const uint32_t ar = below(kAregs);
  Pointer& pointer = pointers_[ar];
  const bool circular_ar = ar < kCircularRegs;
  const uint32_t choice = below(4);

  // SETA is safe anywhere because its value does not depend on the history
  if (choice == 0) {
    if (circular_ar) {
      const uint32_t addr = inside(pointer);
      const bool postmod = chance(40);
      out.push_back(seta(ar, addr, postmod, word_step(static_cast<int32_t>(pointer.length)),
                         true));
    } else {
      const uint32_t addr = kPointerLow + 4 * below((kPointerHigh - kPointerLow) / 4);
      out.push_back(seta(ar, addr));
      pointer.addr = addr;
      pointer.known = !in_loop;
    }
    return;
  }

  if (choice == 1 && circular_ar && !in_loop) {
    new_buffer(static_cast<int>(ar), out);
    return;
  }

  // ADDA or GETA with a post-modify that keeps the pointer in its window
  const bool get = choice == 3 || chance(30);
  if (circular_ar) {
    const int32_t step = word_step(static_cast<int32_t>(pointer.length));
    out.push_back(get ? geta(ar, chance(60), step, true) : adda(ar, step, true));
    return;
  }
  int32_t step = 0;
  bool moves = false;
  if (!in_loop && pointer.known) {
    step = word_step(512);
    const int64_t next = static_cast<int64_t>(pointer.addr) + step;
    moves = next >= kPointerLow && next < kPointerHigh;
    if (moves) pointer.addr = static_cast<uint32_t>(next);
  }
  if (get) {
    out.push_back(geta(ar, moves, step));
  } else if (moves) {
    out.push_back(adda(ar, step));
  } else {
    out.push_back(geta(ar));
  }
}

void Generator::instruction(std::vector<Command>& out, bool in_loop) {
  if (vector_items_ && chance(35)) {
    vector_items_->item(out);
    return;
  }
  const uint32_t pick = below(100);
  if (pick < 40) {
    mac_instruction(out);
  } else if (pick < 65) {
    memory_instruction(out, in_loop);
  } else if (pick < 71) {
    out.push_back(setvl(1 + below(64)));
  } else if (pick < 75) {
    out.push_back(setmode(mode_bits(below(4), chance(50))));
  } else if (pick < 92) {
    address_instruction(out, in_loop);
  } else if (pick < 96) {
    out.push_back(ret(static_cast<uint32_t>(random_())));
  } else if (pick < 98) {
    out.push_back(sync());
  } else {
    out.push_back(nop());
  }
}

// Weighted pick of the mixed-format mode. Another unit joins with a row and its own emitter.
void Generator::mixed_instruction(std::vector<Command>& out, bool in_loop) {
  if (vector_items_ && chance(30)) {
    vector_items_->item(out);
    return;
  }
  enum Kind { kMac, kBinary32, kMemory, kVl, kMode, kAddress, kResult, kSync };
  static const std::pair<Kind, uint32_t> weights[] = {
      {kMac, 26}, {kBinary32, 28}, {kMemory, 22}, {kVl, 5}, {kMode, 6}, {kAddress, 8},
      {kResult, 3}, {kSync, 2}};
  uint32_t pick = below(100);
  Kind kind = kSync;
  for (const auto& [candidate, weight] : weights) {
    if (pick < weight) {
      kind = candidate;
      break;
    }
    pick -= weight;
  }

  switch (kind) {
    case kMac:
      mac_instruction(out);
      break;
    case kBinary32:
      binary32_instruction(out);
      break;
    case kMemory:
      memory_instruction(out, in_loop);
      break;
    case kVl:
      out.push_back(setvl(1 + below(64)));
      break;
    case kMode:
      mode_change(out);
      break;
    case kAddress:
      address_instruction(out, in_loop);
      break;
    case kResult:
      out.push_back(ret(static_cast<uint32_t>(random_())));
      break;
    case kSync:
      out.push_back(sync());
      break;
  }
}

// Body of at most budget entries at nesting depth (1 for an outermost body)
std::vector<Command> Generator::body(int depth, int budget) {
  std::vector<Command> out;
  const int target = 1 + static_cast<int>(below(static_cast<uint32_t>(std::min(budget, 8))));
  while (static_cast<int>(out.size()) < target) {
    const int room = std::min(budget, target + 4) - static_cast<int>(out.size());
    if (depth < kLevels && room >= 3 && chance(20)) {
      std::vector<Command> inner = body(depth + 1, room - 1);
      const uint32_t count = chance(15) ? 0 : (chance(25) ? 1 : 2 + below(3));
      out.push_back(loop(count, static_cast<uint32_t>(inner.size())));
      out.insert(out.end(), inner.begin(), inner.end());
    } else {
      std::vector<Command> one;
      if (mixed()) {
        mixed_instruction(one, true);
      } else {
        instruction(one, true);
      }
      if (static_cast<int>(out.size() + one.size()) <= budget) {
        out.insert(out.end(), one.begin(), one.end());
      }
    }
  }
  return out;
}

// A host keeps at most kResultSlots results outstanding, so a loop that would return more has its
// RET turned into a NOP and its GETA into the ADDA of the same post-modify. Each loop then stays
// within the slots on its own and no random draw moves.
void limit_results(std::vector<Command>& loop_and_body) {
  const std::vector<uint32_t> counts = result_counts(loop_and_body);
  uint64_t total = 0;
  for (uint32_t count : counts) total += count;
  if (total <= kResultSlots) return;
  for (size_t index = 0; index < loop_and_body.size(); ++index) {
    if (counts[index] == 0) continue;
    Command& command = loop_and_body[index];
    const uint64_t word = command.instr;
    const uint32_t ar = static_cast<uint32_t>((word >> 33) & 7);
    const bool postmod = (word >> 22) & 1;
    const bool circ = (word >> 11) & 1;
    const uint32_t func = static_cast<uint32_t>((word >> 56) & 31);
    if (func == kGeta && postmod) {
      command = adda(ar, static_cast<int32_t>(command.scalar1), circ);
    } else {
      command = nop();
    }
  }
}

Program Generator::build(uint32_t seed, int items) {
  Program p;
  p.name = (mixed() ? "mixed_" : "random_") + std::to_string(seed);

  // Initial image
  for (uint32_t word = kDataLow / 4; word < kDataHigh / 4; ++word) {
    p.tcm_init.push_back({word, static_cast<uint32_t>(random_())});
  }
  for (uint32_t reg = 0; reg < kIndexRegs; ++reg) {
    for (uint32_t elem = 0; elem < kElems; ++elem) {
      p.vreg_init.push_back({reg, elem, element_value()});
    }
  }

  // Index registers hold distinct word offsets within the reach
  std::vector<uint32_t> offsets;
  for (int32_t offset = -(kReach - 4); offset < kReach; offset += 4) {
    offsets.push_back(static_cast<uint32_t>(offset));
  }
  for (uint32_t reg = kIndexRegs; reg < kRegs; ++reg) {
    for (uint32_t elem = 0; elem < kElems; ++elem) {
      std::swap(offsets[elem], offsets[elem + below(static_cast<uint32_t>(offsets.size()) - elem)]);
      p.vreg_init.push_back({reg, elem, offsets[elem]});
    }
  }

  // Preamble: VL, modes, every accumulator entry and every address register
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(setmode(mode_bits(kHalfEven, true)));
  c.push_back(vmacs(0, 0, 0, 0, kSrcScalar, 0));
  for (int ar = 0; ar < kAregs; ++ar) {
    if (ar < kCircularRegs) {
      new_buffer(ar, c);
    } else {
      Pointer& pointer = pointers_[ar];
      pointer = {0, 0, true, kPointerLow + 4 * below((kPointerHigh - kPointerLow) / 4)};
      c.push_back(setab(static_cast<uint32_t>(ar), 0, 0));
      c.push_back(seta(static_cast<uint32_t>(ar), pointer.addr));
    }
  }

  for (int item = 0; item < items; ++item) {
    if (chance(12)) {
      std::vector<Command> inner = body(1, 24);
      const uint32_t count = chance(10) ? 0 : (chance(20) ? 1 : 2 + below(4));
      std::vector<Command> whole = {loop(count, static_cast<uint32_t>(inner.size()))};
      whole.insert(whole.end(), inner.begin(), inner.end());
      limit_results(whole);
      c.insert(c.end(), whole.begin(), whole.end());
      for (int ar = kCircularRegs; ar < kAregs; ++ar) {
        if (!pointers_[ar].known) {
          pointers_[ar].known = true;
          pointers_[ar].addr = kPointerLow + 4 * below((kPointerHigh - kPointerLow) / 4);
          c.push_back(seta(static_cast<uint32_t>(ar), pointers_[ar].addr));
        }
      }
    } else if (mixed()) {
      if (chance(4)) {
        trap_window(c);
      } else {
        mixed_instruction(c, false);
      }
    } else {
      instruction(c, false);
    }
  }
  return p;
}

}  // namespace

Program random_program(uint32_t seed, int items, RandomMode mode) {
  Generator generator(seed, mode);
  return generator.build(seed, items);
}

Program random_vector_program(uint32_t seed, int items, RandomMode mode) {
  Generator generator(seed, mode, true);
  Program program = generator.build(seed, items);
  program.name = (mode == RandomMode::kMixed ? "random_all_" : "random_vector_") + std::to_string(seed);
  return program;
}

}  // namespace nvp
