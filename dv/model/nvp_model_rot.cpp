// Rotator instructions of the reference model
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>

#include "nvp_model_units.h"

namespace nvp {

namespace {

using i128 = __int128;

enum RotFunc {
  kVrotk = 0, kVrota = 1, kVmagph = 2, kVln = 3, kVexp = 4, kVcrot = 5, kVcvec = 6,
  kVhrot = 7, kVhvec = 8, kVlrot = 9, kVlvec = 10
};

enum Mode { kCircular, kLinear, kHyperbolic };

constexpr int kWidth = 38;
constexpr int kCircularSteps = 31;
constexpr int kHyperbolicSteps = 32;
constexpr int64_t kLn2 = 23816355775;

uint32_t bits(uint64_t word, int lo, int width) {
  return static_cast<uint32_t>((word >> lo) & ((uint64_t{1} << width) - 1));
}

int64_t wrap(int64_t value) {
  const uint64_t low = static_cast<uint64_t>(value) & ((uint64_t{1} << kWidth) - 1);
  return static_cast<int64_t>(low << (64 - kWidth)) >> (64 - kWidth);
}

// Round half up after a right shift by n, which reaches 96 for VEXP
int64_t round_shift(int64_t value, int n) {
  if (n == 0) return value;
  const i128 sum = static_cast<i128>(value) + (i128{1} << (n - 1));
  return static_cast<int64_t>(sum >> n);
}

struct Tables {
  std::array<int64_t, kCircularSteps> circular{};
  std::array<int, kHyperbolicSteps> hyperbolic_shift{};
  std::array<int64_t, kHyperbolicSteps> hyperbolic{};

  Tables() {
    const double pi = 3.14159265358979323846;
    for (int s = 0; s < kCircularSteps; ++s) {
      circular[s] = std::llround(std::atan(std::ldexp(1.0, -s)) / (2 * pi) * std::ldexp(1.0, 36));
    }

    // Shifts 4 and 13 run twice
    int step = 0;
    for (int s = 1; s <= 30; ++s) {
      const int times = (s == 4 || s == 13) ? 2 : 1;
      for (int repeat = 0; repeat < times; ++repeat) {
        hyperbolic_shift[step] = s;
        hyperbolic[step] = std::llround(std::atanh(std::ldexp(1.0, -s)) * std::ldexp(1.0, 35));
        ++step;
      }
    }
  }
};

const Tables& tables() {
  static const Tables instance;
  return instance;
}

// Gain compensation, every term shifted on its own
int64_t circular_gain(int64_t a) {
  return (a >> 1) + (a >> 3) - (a >> 6) - (a >> 9) - (a >> 12) + (a >> 14) + (a >> 16) -
         (a >> 20) - (a >> 23) - (a >> 25) + (a >> 27) + (a >> 29) + (a >> 34);
}

int64_t hyperbolic_gain(int64_t a) {
  return a + (a >> 2) - (a >> 4) + (a >> 6) + (a >> 8) + (a >> 11) - (a >> 15) + (a >> 17) +
         (a >> 21) - (a >> 24) + (a >> 27);
}

struct Vector3 {
  int64_t x;
  int64_t y;
  int64_t z;
};

Vector3 iterate(Vector3 v, Mode mode, bool vectoring) {
  const Tables& table = tables();
  const int steps = mode == kHyperbolic ? kHyperbolicSteps : kCircularSteps;
  const int64_t m = mode == kCircular ? 1 : (mode == kLinear ? 0 : -1);
  for (int step = 0; step < steps; ++step) {
    int shift = step;
    int64_t angle;
    if (mode == kCircular) {
      angle = table.circular[step];
    } else if (mode == kLinear) {
      angle = int64_t{1} << (35 - step);
    } else {
      shift = table.hyperbolic_shift[step];
      angle = table.hyperbolic[step];
    }
    const int64_t d = vectoring ? (v.y < 0 ? 1 : -1) : (v.z >= 0 ? 1 : -1);
    const int64_t x = v.x - m * d * (v.y >> shift);
    const int64_t y = v.y + d * (v.x >> shift);
    const int64_t z = v.z - d * angle;
    v = {wrap(x), wrap(y), wrap(z)};
  }
  return v;
}

class Element {
 public:
  explicit Element(uint32_t& flags) : flags_(flags) {}

  uint32_t saturate(int64_t value) {
    if (value > INT32_MAX || value < INT32_MIN) {
      flags_ |= kFlagSaturation;
      value = value > INT32_MAX ? INT32_MAX : INT32_MIN;
    }
    return static_cast<uint32_t>(static_cast<int32_t>(value));
  }

  // Small vectors are scaled up by 2^n first and shifted back as they are rounded
  void rotate(uint32_t angle, int32_t x, int32_t y, uint32_t& out_x, uint32_t& out_y) {
    const int n = normal_shift(x, y);
    const int64_t x16 = 16 * (int64_t{x} << n);
    const int64_t y16 = 16 * (int64_t{y} << n);
    Vector3 v{x16, y16, 16 * int64_t{angle & 0x3fffffff}};
    switch (angle >> 30) {
      case 1:
        v.x = -y16;
        v.y = x16;
        break;
      case 2:
        v.x = -x16;
        v.y = -y16;
        break;
      case 3:
        v.x = y16;
        v.y = -x16;
        break;
      default:
        break;
    }
    v = iterate(v, kCircular, false);
    out_x = saturate(round_shift(circular_gain(v.x), 4 + n));
    out_y = saturate(round_shift(circular_gain(v.y), 4 + n));
  }

  void circular_vector(int32_t x, int32_t y, uint32_t z, uint32_t& magnitude, uint32_t& angle) {
    if (x == 0 && y == 0) {
      magnitude = 0;
      angle = z;
      return;
    }
    const int n = normal_shift(x, y);
    Vector3 v = folded(x, y, 0, n);
    v.z = 16 * int64_t{z} + (x < 0 ? int64_t{1} << 35 : 0);
    v = iterate(v, kCircular, true);
    magnitude = saturate(round_shift(circular_gain(v.x), 5 + n));
    angle = static_cast<uint32_t>(round_shift(v.z, 4));
  }

  // Vectoring scales x and y by 2^n, n the smaller count of redundant sign bits
  static int normal_shift(int32_t x, int32_t y) {
    return std::min(__builtin_clrsb(x), __builtin_clrsb(y));
  }

  // Start values of the vectoring forms, scaled and folded so that x is positive
  static Vector3 folded(int32_t x, int32_t y, int32_t z, int n) {
    const int64_t sign = x < 0 ? -1 : 1;
    const int64_t scale = sign * 16 * (int64_t{1} << n);
    return {scale * x, scale * y, 16 * int64_t{z}};
  }

  uint32_t logarithm(int32_t x) {
    if (x <= 0) {
      flags_ |= kFlagSaturation;
      return 0x80000000u;
    }
    int n = 0;
    while (!((static_cast<uint32_t>(x) << n) & 0x40000000u)) ++n;
    const int64_t mantissa = int64_t{x} << n;
    const int64_t half = int64_t{1} << 31;
    Vector3 v{16 * (mantissa + half), 16 * (mantissa - half), 0};
    v = iterate(v, kHyperbolic, true);
    return saturate(round_shift(2 * v.z - n * kLn2, 10));
  }

  uint32_t exponential(int32_t x) {
    if (x > 0) {
      flags_ |= kFlagSaturation;
      return 0x7fffffffu;
    }
    const int64_t t = -int64_t{x};
    const int q = static_cast<int>((1477 * t) >> 35);
    const int64_t one = int64_t{1} << 35;
    Vector3 v{one, one, q * kLn2 - 1024 * t};
    v = iterate(v, kHyperbolic, false);
    return saturate(round_shift(hyperbolic_gain(v.x), 4 + q));
  }

 private:
  uint32_t& flags_;
};

}  // namespace

int64_t rotator_constant(int table, int step) {
  switch (table) {
    case 0:
      return tables().circular[step];
    case 1:
      return tables().hyperbolic[step];
    case 2:
      return tables().hyperbolic_shift[step];
    case 3:
      return circular_gain(int64_t{1} << 62) >> 27;
    default:
      return hyperbolic_gain(int64_t{1} << 62) >> 27;
  }
}

void run_rotator(UnitState& state, const Command& command) {
  const uint64_t word = command.instr;
  const uint32_t func = bits(word, 56, 5);
  const uint32_t vd = bits(word, 51, 5);
  const uint32_t src = bits(word, 28, 2);
  const uint32_t log2n = bits(word, 7, 4);
  const auto xs = state.vregs[bits(word, 46, 5)];
  const auto ys = state.vregs[bits(word, 41, 5)];
  const auto zs = state.vregs[bits(word, 36, 5)];
  Element element(state.flags);

  for (uint32_t i = 0; i < state.vl(); ++i) {
    const int32_t x = static_cast<int32_t>(xs[i]);
    const int32_t y = static_cast<int32_t>(ys[i]);
    const uint32_t z = src == 1 ? command.scalar0 : zs[i];
    uint32_t first = 0;
    uint32_t second = 0;
    bool pair = true;

    switch (func) {
      case kVrotk: {
        const uint32_t k = z & ((1u << log2n) - 1);
        element.rotate(0u - (k << (32 - log2n)), x, y, first, second);
        break;
      }
      case kVrota:
      case kVcrot:
        element.rotate(z, x, y, first, second);
        break;
      case kVmagph:
        element.circular_vector(x, y, 0, first, second);
        break;
      case kVcvec:
        element.circular_vector(x, y, z, first, second);
        break;
      case kVln:
        first = element.logarithm(x);
        pair = false;
        break;
      case kVexp:
        first = element.exponential(x);
        pair = false;
        break;
      case kVhrot: {
        const Vector3 v = iterate({16 * int64_t{x}, 16 * int64_t{y}, 16 * int64_t{int32_t(z)}},
                                  kHyperbolic, false);
        first = element.saturate(round_shift(hyperbolic_gain(v.x), 4));
        second = element.saturate(round_shift(hyperbolic_gain(v.y), 4));
        break;
      }
      case kVhvec: {
        const int n = Element::normal_shift(x, y);
        const Vector3 v =
            iterate(Element::folded(x, y, static_cast<int32_t>(z), n), kHyperbolic, true);
        first = element.saturate(round_shift(hyperbolic_gain(v.x), 4 + n));
        second = element.saturate(round_shift(v.z, 4));
        break;
      }
      case kVlrot: {
        const Vector3 v = iterate({16 * int64_t{x}, 16 * int64_t{y}, 16 * int64_t{int32_t(z)}},
                                  kLinear, false);
        first = static_cast<uint32_t>(x);
        second = element.saturate(round_shift(v.y, 4));
        break;
      }
      case kVlvec: {
        const Vector3 v = iterate(
            Element::folded(x, y, static_cast<int32_t>(z), Element::normal_shift(x, y)), kLinear,
            true);
        first = static_cast<uint32_t>(x);
        second = element.saturate(round_shift(v.z, 4));
        break;
      }
      default:
        continue;
    }

    state.write(vd, i, first);
    if (pair) state.write(vd + 1, i, second);
  }
}

}  // namespace nvp
