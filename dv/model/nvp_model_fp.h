// binary32 element operations of the reference model
#pragma once

#include <cstdint>

namespace nvp {
namespace binary32 {

// FLAGS register bits
constexpr uint32_t kInvalid = 1u << 0;
constexpr uint32_t kOverflow = 1u << 1;
constexpr uint32_t kUnderflow = 1u << 2;
constexpr uint32_t kInexact = 1u << 3;

constexpr uint32_t kQuietNan = 0x7FC00000;

enum Func : uint32_t {
  kVfadd = 0, kVfsub = 1, kVfmul = 2, kVfma = 3, kVfms = 4, kVfnma = 5, kVfmin = 6, kVfmax = 7,
  kVfeq = 8, kVflt = 9, kVfle = 10, kVfabs = 11, kVfneg = 12, kVfcvtq = 13, kVqcvtf = 14
};

enum Rounding : uint32_t { kNearestEven = 0, kTowardZero = 1, kDown = 2, kUp = 3 };

// One element of a UNIT 2 instruction. flags collects the element's own flags.
uint32_t execute(uint32_t func, uint32_t a, uint32_t b, uint32_t c, uint32_t rounding, bool ftz,
                 uint32_t& flags);

}  // namespace binary32
}  // namespace nvp
