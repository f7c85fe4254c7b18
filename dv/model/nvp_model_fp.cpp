// binary32 element operations of the reference model, from exact values
#include "nvp_model_fp.h"

namespace nvp {
namespace binary32 {

namespace {

using u128 = unsigned __int128;

// An operand after flush-to-zero, finite values as sig * 2^exp
struct Operand {
  bool sign;
  bool nan;
  bool signalling;
  bool inf;
  bool zero;
  uint32_t sig;
  int exp;
  uint32_t bits;
};

Operand unpack(uint32_t bits, bool ftz) {
  Operand x{};
  const uint32_t exponent = (bits >> 23) & 0xFF;
  uint32_t fraction = bits & 0x7FFFFF;
  x.sign = bits >> 31;
  if (exponent == 0 && fraction != 0 && ftz) {
    fraction = 0;
    bits &= 0x80000000u;
  }
  x.bits = bits;
  if (exponent == 0xFF) {
    x.nan = fraction != 0;
    x.signalling = x.nan && !(fraction & 0x400000);
    x.inf = fraction == 0;
    return x;
  }
  if (exponent == 0 && fraction == 0) {
    x.zero = true;
    return x;
  }
  x.sig = exponent ? (fraction | 0x800000) : fraction;
  x.exp = (exponent ? static_cast<int>(exponent) : 1) - 150;
  return x;
}

int msb(u128 value) {
  int position = 0;
  while (value >>= 1) ++position;
  return position;
}

uint32_t zero(bool sign) { return sign ? 0x80000000u : 0; }

uint32_t infinity(bool sign) { return zero(sign) | 0x7F800000; }

// Rounding increment of a magnitude q with the dropped part compared with one half
bool round_up(uint32_t rounding, bool sign, bool odd, int half_compare, bool inexact) {
  switch (rounding) {
    case kNearestEven:
      return half_compare > 0 || (half_compare == 0 && odd);
    case kTowardZero:
      return false;
    case kDown:
      return sign && inexact;
    default:
      return !sign && inexact;
  }
}

// Drops the low n bits of value: q, and how the dropped part compares with half an LSB
void shift_right(u128 value, int n, u128& q, int& half_compare, bool& inexact) {
  if (n <= 0) {
    q = value << -n;
    half_compare = -1;
    inexact = false;
    return;
  }
  if (n > msb(value) + 1) {
    q = 0;
    half_compare = -1;
    inexact = value != 0;
    return;
  }
  q = value >> n;
  const u128 rest = value - (q << n);
  const u128 half = u128{1} << (n - 1);
  half_compare = rest > half ? 1 : (rest == half ? 0 : -1);
  inexact = rest != 0;
}

// Rounds sign * magnitude * 2^exp (magnitude nonzero, under 2^126) to binary32. Tininess is
// detected after rounding with an unbounded exponent.
uint32_t round_pack(bool sign, u128 magnitude, int exp, uint32_t rounding, bool ftz,
                    uint32_t& flags) {
  const int top = msb(magnitude);
  int e = top + exp;
  u128 q;
  int half_compare;
  bool inexact;
  shift_right(magnitude, top - 23, q, half_compare, inexact);
  if (round_up(rounding, sign, q & 1, half_compare, inexact)) ++q;
  if (q >> 24) {
    q >>= 1;
    ++e;
  }

  if (e > 127) {
    flags |= kOverflow | kInexact;
    const bool to_infinity = rounding == kNearestEven || (rounding == kDown && sign) ||
                             (rounding == kUp && !sign);
    return to_infinity ? infinity(sign) : zero(sign) | 0x7F7FFFFF;
  }
  if (e >= -126) {
    if (inexact) flags |= kInexact;
    return zero(sign) | static_cast<uint32_t>(e + 127) << 23 | (static_cast<uint32_t>(q) & 0x7FFFFF);
  }

  // Tiny: round again at the subnormal LSB, 2^-149. A carry into bit 23 is the smallest normal.
  shift_right(magnitude, -149 - exp, q, half_compare, inexact);
  if (round_up(rounding, sign, q & 1, half_compare, inexact)) ++q;
  if (ftz && q != 0 && q < 0x800000) {
    flags |= kUnderflow | kInexact;
    return zero(sign);
  }
  if (inexact) flags |= kUnderflow | kInexact;
  return zero(sign) | static_cast<uint32_t>(q);
}

// Exact sum of two nonzero terms sign * sig * 2^exp with sig below 2^48. A term more than 73
// places below the other is replaced by one unit at that distance. Both lie strictly between
// the larger term and its nearest rounding boundary, so the rounded result and its flags do
// not change, and the sum still fits 128 bits.
void add_exact(bool sign_x, u128 sig_x, int exp_x, bool sign_y, u128 sig_y, int exp_y,
               bool& sign, u128& magnitude, int& exp) {
  if (exp_x < exp_y) {
    add_exact(sign_y, sig_y, exp_y, sign_x, sig_x, exp_x, sign, magnitude, exp);
    return;
  }
  if (exp_x - exp_y > 73) {
    sig_y = 1;
    exp_y = exp_x - 73;
  }
  const u128 x = sig_x << (exp_x - exp_y);
  exp = exp_y;
  if (sign_x == sign_y) {
    sign = sign_x;
    magnitude = x + sig_y;
  } else if (x >= sig_y) {
    sign = sign_x;
    magnitude = x - sig_y;
  } else {
    sign = sign_y;
    magnitude = sig_y - x;
  }
}

// An exact zero sum is +0, or -0 when rounding down, unless both terms are zeros of one sign
uint32_t zero_sum(bool sign_x, bool sign_y, uint32_t rounding) {
  if (sign_x == sign_y) return zero(sign_x);
  return zero(rounding == kDown);
}

uint32_t invalid(uint32_t& flags) {
  flags |= kInvalid;
  return kQuietNan;
}

// a * b * (negate_product ? -1 : 1) + c, with c absent for a plain product
uint32_t multiply_add(const Operand& a, const Operand& b, const Operand* c, bool negate_product,
                      uint32_t rounding, bool ftz, uint32_t& flags) {
  const bool any_signalling = a.signalling || b.signalling || (c && c->signalling);
  if (a.nan || b.nan) {
    if (any_signalling) flags |= kInvalid;
    return kQuietNan;
  }
  if ((a.inf && b.zero) || (a.zero && b.inf)) return invalid(flags);
  if (c && c->nan) {
    if (any_signalling) flags |= kInvalid;
    return kQuietNan;
  }

  const bool sign_p = (a.sign != b.sign) != negate_product;
  if (a.inf || b.inf) {
    if (c && c->inf && c->sign != sign_p) return invalid(flags);
    return infinity(sign_p);
  }
  if (c && c->inf) return c->bits;
  if (a.zero || b.zero) {
    if (!c) return zero(sign_p);
    return c->zero ? zero_sum(sign_p, c->sign, rounding) : c->bits;
  }

  const u128 product = static_cast<u128>(a.sig) * b.sig;
  const int product_exp = a.exp + b.exp;
  if (!c || c->zero) return round_pack(sign_p, product, product_exp, rounding, ftz, flags);

  bool sign;
  u128 magnitude;
  int exp;
  add_exact(sign_p, product, product_exp, c->sign, c->sig, c->exp, sign, magnitude, exp);
  if (magnitude == 0) return zero(rounding == kDown);
  return round_pack(sign, magnitude, exp, rounding, ftz, flags);
}

uint32_t add(const Operand& a, Operand b, bool subtract, uint32_t rounding, bool ftz,
             uint32_t& flags) {
  if (subtract) b.sign = !b.sign;
  b.bits ^= subtract ? 0x80000000u : 0;
  if (a.nan || b.nan) {
    if (a.signalling || b.signalling) flags |= kInvalid;
    return kQuietNan;
  }
  if (a.inf && b.inf && a.sign != b.sign) return invalid(flags);
  if (a.inf) return a.bits;
  if (b.inf) return b.bits;
  if (a.zero && b.zero) return zero_sum(a.sign, b.sign, rounding);
  if (a.zero) return b.bits;
  if (b.zero) return a.bits;

  bool sign;
  u128 magnitude;
  int exp;
  add_exact(a.sign, a.sig, a.exp, b.sign, b.sig, b.exp, sign, magnitude, exp);
  if (magnitude == 0) return zero(rounding == kDown);
  return round_pack(sign, magnitude, exp, rounding, ftz, flags);
}

// -1, 0 or 1 for ordered operands, with -0 equal to +0
int compare(const Operand& a, const Operand& b) {
  auto key = [](const Operand& x) -> long double {
    if (x.zero) return 0;
    if (x.inf) return x.sign ? -1e4000L : 1e4000L;
    const long double magnitude = static_cast<long double>(x.sig) * __builtin_powl(2.0L, x.exp);
    return x.sign ? -magnitude : magnitude;
  };
  const long double ka = key(a);
  const long double kb = key(b);
  return ka < kb ? -1 : (ka > kb ? 1 : 0);
}

uint32_t min_max(const Operand& a, const Operand& b, bool maximum, uint32_t& flags) {
  if (a.signalling || b.signalling) return invalid(flags);
  if (a.nan && b.nan) return kQuietNan;
  if (a.nan) return b.bits;
  if (b.nan) return a.bits;
  int order = compare(a, b);
  if (order == 0 && a.zero && b.zero) order = a.sign == b.sign ? 0 : (a.sign ? -1 : 1);
  const bool take_a = maximum ? order >= 0 : order <= 0;
  return take_a ? a.bits : b.bits;
}

uint32_t from_q31(uint32_t bits, uint32_t rounding, uint32_t& flags) {
  const int32_t value = static_cast<int32_t>(bits);
  if (value == 0) return 0;
  const bool sign = value < 0;
  const u128 magnitude = sign ? -static_cast<int64_t>(value) : value;
  return round_pack(sign, magnitude, -31, rounding, false, flags);
}

// a * 2^31 rounded to an integer. A clamp or NaN raises invalid alone.
uint32_t to_q31(const Operand& a, uint32_t rounding, uint32_t& flags) {
  if (a.nan) {
    flags |= kInvalid;
    return 0x7FFFFFFF;
  }
  const uint32_t clamp = a.sign ? 0x80000000u : 0x7FFFFFFFu;
  if (a.inf) {
    flags |= kInvalid;
    return clamp;
  }
  if (a.zero) return 0;

  const int shift = a.exp + 31;
  if (shift >= 32) {
    flags |= kInvalid;
    return clamp;
  }
  u128 q;
  int half_compare;
  bool inexact;
  shift_right(a.sig, -shift, q, half_compare, inexact);
  if (round_up(rounding, a.sign, q & 1, half_compare, inexact)) ++q;
  const u128 limit = a.sign ? (u128{1} << 31) : (u128{1} << 31) - 1;
  if (q > limit) {
    flags |= kInvalid;
    return clamp;
  }
  if (inexact) flags |= kInexact;
  const int64_t result = a.sign ? -static_cast<int64_t>(q) : static_cast<int64_t>(q);
  return static_cast<uint32_t>(result);
}

}  // namespace

uint32_t execute(uint32_t func, uint32_t a_bits, uint32_t b_bits, uint32_t c_bits,
                 uint32_t rounding, bool ftz, uint32_t& flags) {
  const Operand a = unpack(a_bits, ftz);
  const Operand b = unpack(b_bits, ftz);
  const Operand c = unpack(c_bits, ftz);
  switch (func) {
    case kVfadd:
      return add(a, b, false, rounding, ftz, flags);
    case kVfsub:
      return add(a, b, true, rounding, ftz, flags);
    case kVfmul:
      return multiply_add(a, b, nullptr, false, rounding, ftz, flags);
    case kVfma:
      return multiply_add(a, b, &c, false, rounding, ftz, flags);
    case kVfms: {
      Operand minus_c = c;
      minus_c.sign = !c.sign;
      minus_c.bits ^= 0x80000000u;
      return multiply_add(a, b, &minus_c, false, rounding, ftz, flags);
    }
    case kVfnma:
      return multiply_add(a, b, &c, true, rounding, ftz, flags);
    case kVfmin:
      return min_max(a, b, false, flags);
    case kVfmax:
      return min_max(a, b, true, flags);
    case kVfeq:
      if (a.signalling || b.signalling) flags |= kInvalid;
      return !a.nan && !b.nan && compare(a, b) == 0 ? 0xFFFFFFFFu : 0;
    case kVflt:
    case kVfle: {
      if (a.nan || b.nan) {
        flags |= kInvalid;
        return 0;
      }
      const int order = compare(a, b);
      return (func == kVflt ? order < 0 : order <= 0) ? 0xFFFFFFFFu : 0;
    }
    case kVfabs:
      return a.nan ? kQuietNan : a.bits & 0x7FFFFFFFu;
    case kVfneg:
      return a.nan ? kQuietNan : a.bits ^ 0x80000000u;
    case kVfcvtq:
      return from_q31(a_bits, rounding, flags);
    default:
      return to_q31(a, rounding, flags);
  }
}

}  // namespace binary32
}  // namespace nvp
