// Permute instructions of the reference model
#include <algorithm>
#include <array>
#include <cstdint>

#include "nvp_model_units.h"

namespace nvp {

namespace {

enum PermFunc {
  kVslup = 0, kVsldn = 1, kVredsum = 2, kVredmax = 3, kVredmin = 4, kVzip = 5, kVunzip = 6,
  kVbfly = 7, kVmv = 8, kVsplat = 9, kVmvs = 10, kVins = 11
};

uint32_t bits(uint64_t word, int lo, int width) {
  return static_cast<uint32_t>((word >> lo) & ((uint64_t{1} << width) - 1));
}

using Vector = std::array<uint32_t, kElems>;

// Sum of one 32-bit or 16-bit field over the vector, then saturated or wrapped
uint32_t reduce_sum(UnitState& state, const Vector& source, uint32_t length, int lo, int width,
                    bool saturate) {
  int64_t sum = 0;
  for (uint32_t i = 0; i < length; ++i) {
    const uint32_t field = source[i] >> lo;
    sum += width == 16 ? static_cast<int16_t>(field) : static_cast<int32_t>(field);
  }
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  const int64_t low = -(int64_t{1} << (width - 1));
  const uint32_t mask = width == 32 ? 0xffffffffu : 0xffffu;
  if (saturate && (sum > high || sum < low)) {
    state.flags |= kFlagSaturation;
    sum = sum > high ? high : low;
  }
  return (static_cast<uint32_t>(sum) & mask) << lo;
}

// Signed maximum or minimum of one 32-bit or 16-bit field over the vector
uint32_t reduce_extreme(const Vector& source, uint32_t length, int lo, int width, bool largest) {
  auto field = [&](uint32_t i) -> int32_t {
    const uint32_t value = source[i] >> lo;
    return width == 16 ? static_cast<int16_t>(value) : static_cast<int32_t>(value);
  };
  int32_t best = field(0);
  for (uint32_t i = 1; i < length; ++i) {
    best = largest ? std::max(best, field(i)) : std::min(best, field(i));
  }
  const uint32_t mask = width == 32 ? 0xffffffffu : 0xffffu;
  return (static_cast<uint32_t>(best) & mask) << lo;
}

}  // namespace

void run_permute(UnitState& state, const Command& command) {
  const uint64_t word = command.instr;
  const uint32_t func = bits(word, 56, 5);
  const uint32_t vd = bits(word, 51, 5);
  const uint32_t src = bits(word, 28, 2);
  const bool sat_en = bits(word, 24, 1);
  const bool saturate = sat_en ? bits(word, 23, 1) : (state.mode >> 9) & 1;
  const bool q15 = bits(word, 14, 1);
  const uint32_t imm = bits(word, 0, 7);
  const uint32_t length = state.vl();

  // Sources are read whole before any element is written, as the hardware holds back an
  // output group until every input group it needs has been read. Elements at and above VL
  // read as 0 (a VBFLY partner past VL, VMVS past VL).
  Vector first = state.vregs[bits(word, 46, 5)];
  Vector second = state.vregs[bits(word, 41, 5)];
  for (uint32_t i = length; i < kElems; ++i) {
    first[i] = 0;
    second[i] = 0;
  }
  const uint32_t amount = std::min(src == 1 ? command.scalar0 & 0x7f : imm, length);

  switch (func) {
    case kVslup:
      for (uint32_t i = 0; i < length; ++i) {
        state.write(vd, i, i >= amount ? first[i - amount] : second[length - amount + i]);
      }
      break;
    case kVsldn:
      for (uint32_t i = 0; i < length; ++i) {
        state.write(vd, i, i + amount < length ? first[i + amount] : second[i + amount - length]);
      }
      break;
    case kVredsum: {
      const uint32_t sum =
          q15 ? reduce_sum(state, first, length, 0, 16, saturate) |
                    reduce_sum(state, first, length, 16, 16, saturate)
              : reduce_sum(state, first, length, 0, 32, saturate);
      for (uint32_t i = 0; i < length; ++i) state.write(vd, i, sum);
      break;
    }
    case kVredmax:
    case kVredmin: {
      const bool largest = func == kVredmax;
      const uint32_t extreme =
          q15 ? reduce_extreme(first, length, 0, 16, largest) |
                    reduce_extreme(first, length, 16, 16, largest)
              : reduce_extreme(first, length, 0, 32, largest);
      for (uint32_t i = 0; i < length; ++i) state.write(vd, i, extreme);
      break;
    }
    case kVzip:
      for (uint32_t i = 0; i < 2 * length; ++i) {
        const uint32_t value = (i & 1) ? second[i / 2] : first[i / 2];
        if (i < length) {
          state.write(vd, i, value);
        } else {
          state.write(vd + 1, i - length, value);
        }
      }
      break;
    case kVunzip:
      for (uint32_t i = 0; i < length; ++i) {
        const uint32_t even = 2 * i;
        const uint32_t odd = 2 * i + 1;
        state.write(vd, i, even < length ? first[even] : second[even - length]);
        state.write(vd + 1, i, odd < length ? first[odd] : second[odd - length]);
      }
      break;
    case kVbfly: {
      const uint32_t distance = 1u << std::min(imm, 5u);
      for (uint32_t i = 0; i < length; ++i) {
        const bool upper = i & distance;
        const uint32_t partner = i ^ distance;
        state.write(vd, i, upper ? second[partner] : first[i]);
        state.write(vd + 1, i, upper ? second[i] : first[partner]);
      }
      break;
    }
    case kVmv:
      for (uint32_t i = 0; i < length; ++i) state.write(vd, i, first[i]);
      break;
    case kVsplat:
      for (uint32_t i = 0; i < length; ++i) state.write(vd, i, command.scalar0);
      break;
    case kVmvs:
      state.results.push_back(first[imm & 63]);
      break;
    case kVins:
      for (uint32_t i = 0; i < length; ++i) {
        state.write(vd, i, i == (imm & 63) ? command.scalar0 : first[i]);
      }
      break;
    default:
      break;
  }
}

}  // namespace nvp
