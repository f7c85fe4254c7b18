// Directed binary32 programs
#include <cstring>
#include <string>
#include <random>

#include "nvp_asm_fp.h"
#include "programs.h"

namespace nvp {

namespace {

constexpr uint32_t kBlockA = 0x4000;
constexpr uint32_t kBlockB = 0x5000;
constexpr uint32_t kBlockC = 0x6000;
constexpr uint32_t kResults = 0x8000;
constexpr int32_t kVectorBytes = 4 * kElems;

uint32_t bits(float value) {
  uint32_t word;
  std::memcpy(&word, &value, sizeof word);
  return word;
}

const uint32_t kSpecials[] = {
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x7F800001,
    0xFFA00000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000, 0x80800000, 0x7F7FFFFF,
    0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x00400000, 0x33800000, 0x33C00000, 0x7F000000,
    0x40000000, 0x3F7FFFFF, 0x3F800001, 0xBF800002, 0x30400000, 0x4F000000, 0xCF000000};

// Random normal values between 2^-8 and 2^8 of either sign, with a special one in eight
class Values {
 public:
  explicit Values(uint32_t seed) : random_(seed) {}

  uint32_t next(bool specials = true) {
    if (specials && random_() % 8 == 0) {
      return kSpecials[random_() % (sizeof kSpecials / sizeof kSpecials[0])];
    }
    const uint32_t exponent = 119 + random_() % 17;
    return (random_() & 0x80000000u) | exponent << 23 | (random_() & 0x7FFFFF);
  }

  uint32_t q31() { return static_cast<uint32_t>(random_()); }

  std::mt19937& random() { return random_; }

 private:
  std::mt19937 random_;
};

void fill_register(Program& p, uint32_t reg, Values& values, bool specials = true) {
  for (uint32_t elem = 0; elem < kElems; ++elem) p.vreg_init.push_back({reg, elem, values.next(specials)});
}

void fill_block(Program& p, uint32_t byte_address, uint32_t words, Values& values, bool q31) {
  for (uint32_t i = 0; i < words; ++i) {
    p.tcm_init.push_back({byte_address / 4 + i, q31 ? values.q31() : values.next()});
  }
}

Command store_result(uint32_t reg) { return vst(reg, 7, kUnitStride, false, true, kVectorBytes); }

// Loads, conversions, FMAs, a Q31 MAC on converted values and stores, four blocks in a loop
Program chain() {
  Program p;
  p.name = "fp_chain";
  Values values(11);
  fill_block(p, kBlockA, 4 * kElems, values, true);
  fill_block(p, kBlockB, 4 * kElems, values, false);
  fill_block(p, kBlockC, 4 * kElems, values, false);

  MacOptions readout;
  readout.wb = true;
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(setmode(mode_bits(kHalfEven, true)));
  c.push_back(seta(0, kBlockA));
  c.push_back(seta(1, kBlockB));
  c.push_back(seta(2, kBlockC));
  c.push_back(seta(7, kResults));
  c.push_back(loop(4, 19));
  c.push_back(vld(1, 0, kUnitStride, false, true, kVectorBytes));
  c.push_back(vld(2, 1, kUnitStride, false, true, kVectorBytes));
  c.push_back(vld(3, 2, kUnitStride, false, true, kVectorBytes));
  c.push_back(vfp(kVfcvtq, 4, 1, 0, 0));
  c.push_back(vfp(kVfma, 5, 4, 2, 3));
  c.push_back(vfp(kVfmul, 6, 5, 0, 0, kSrcScalar, bits(0.75f)));
  c.push_back(vfp(kVfnma, 7, 6, 3, 5));
  c.push_back(vfp(kVqcvtf, 8, 7, 0, 0));
  c.push_back(vmacs(0, 8, 1, 0, kSrcVector));
  c.push_back(vmac(9, 1, 1, 0, kSrcVector, 0, readout));
  c.push_back(vfp(kVfcvtq, 10, 9, 0, 0));
  c.push_back(vfp(kVfms, 11, 10, 2, 7));
  c.push_back(vfp(kVfmax, 12, 11, 6, 0));
  c.push_back(vfp(kVflt, 13, 12, 5, 0));
  c.push_back(valu(kVand, 14, 13, 8, kSrcVector));
  c.push_back(store_result(5));
  c.push_back(store_result(8));
  c.push_back(store_result(12));
  c.push_back(store_result(14));
  return p;
}

// Rounding, flush-to-zero and trap enables changed between FMAs that are still in flight.
// Only v1 to v4 hold special values, and no enabled exception is raised, so nothing traps.
Program modes_in_flight() {
  Program p;
  p.name = "fp_modes_in_flight";
  Values values(12);
  for (uint32_t reg = 1; reg <= 6; ++reg) fill_register(p, reg, values, reg < 5);
  for (uint32_t elem = 0; elem < kElems; elem += 5) p.vreg_init.push_back({4, elem, 0x00012345});

  // v20 overflows against v21 and v22 is invalid against v23, in different elements
  for (uint32_t elem = 0; elem < kElems; ++elem) {
    p.vreg_init.push_back({20, elem, elem % 3 == 0 ? 0x7F000000u : bits(1.5f)});
    p.vreg_init.push_back({21, elem, bits(3.0f)});
    p.vreg_init.push_back({22, elem, elem % 4 == 1 ? 0x7F800000u : bits(2.0f)});
    p.vreg_init.push_back({23, elem, elem % 4 == 1 ? 0u : bits(-0.5f)});
  }

  FpOptions up;
  up.rnd = kFloatUp;
  MacOptions q15;
  q15.q15 = true;
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(vfp(kVfma, 8, 1, 2, 3));
  c.push_back(setmode(mode_bits(kHalfEven, true, kFloatTowardZero)));
  c.push_back(vfp(kVfma, 9, 1, 2, 3));
  c.push_back(setmode(mode_bits(kFloor, false, kFloatDown, true)));
  c.push_back(vfp(kVfma, 10, 4, 2, 3));
  c.push_back(vmul(11, 5, 6, kSrcVector));
  c.push_back(setvl(37));
  c.push_back(vfp(kVfadd, 12, 4, 5, 0));
  c.push_back(setmode(mode_bits(kHalfUp, true, kFloatUp, false, true, false)));
  c.push_back(vfp(kVfmul, 13, 22, 23, 0));
  c.push_back(vfp(kVfsub, 14, 5, 6, 0));
  c.push_back(setmode(mode_bits(kHalfEven, true, kFloatNearest, true, false, true)));
  c.push_back(vfp(kVfmul, 15, 20, 21, 0));
  c.push_back(vfp(kVfma, 16, 5, 6, 5, kSrcVector, 0, up));
  c.push_back(setvl(64));
  c.push_back(vmul(17, 5, 6, kSrcVector, 0, q15));
  c.push_back(setmode(mode_bits(kTowardZero, true, kFloatDown)));
  c.push_back(vfp(kVfnma, 18, 1, 2, 3));
  c.push_back(vfp(kVqcvtf, 19, 1, 0, 0));
  return p;
}

// A binary32 dot product that walks a coefficient table through an element operand with
// circular post-modify, accumulating in its own destination
Program element_operand() {
  Program p;
  p.name = "fp_element_operand";
  Values values(13);
  for (uint32_t reg = 16; reg < 20; ++reg) fill_register(p, reg, values, false);
  fill_register(p, 2, values, false);
  fill_block(p, kBlockA, 16 * kElems, values, false);

  FpOptions tap;
  tap.ar = 2;
  tap.postmod = true;
  tap.circ = true;
  tap.step = 3;
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(setmode(mode_bits(kHalfEven, true, kFloatNearest)));
  c.push_back(setab(2, 0, 256));
  c.push_back(seta(2, 250));
  c.push_back(seta(0, kBlockA));
  c.push_back(seta(7, kResults));
  c.push_back(loop(16, 2));
  c.push_back(vld(1, 0, kUnitStride, false, true, kVectorBytes));
  c.push_back(vfp(kVfma, 2, 1, 16, 2, kSrcElement, 0, tap));
  c.push_back(vfp(kVfmul, 3, 2, 17, 0, kSrcElement, 0, tap));
  c.push_back(store_result(2));
  c.push_back(store_result(3));
  c.push_back(geta(2));
  return p;
}

// Every function with every rounding mode, with and without flush-to-zero, on special values,
// at a VL that ends inside a group
Program special_values() {
  Program p;
  p.name = "fp_special_values";
  Values values(14);
  for (uint32_t reg = 1; reg <= 3; ++reg) {
    for (uint32_t elem = 0; elem < kElems; ++elem) {
      const uint32_t pick = (elem * (reg * 7 + 3) + reg) % 40;
      const uint32_t value = pick < sizeof kSpecials / sizeof kSpecials[0] ? kSpecials[pick]
                                                                            : values.next();
      p.vreg_init.push_back({reg, elem, value});
    }
  }

  auto& c = p.commands;
  c.push_back(setvl(37));
  c.push_back(seta(7, kResults));
  for (int ftz = 0; ftz < 2; ++ftz) {
    c.push_back(setmode(mode_bits(kHalfEven, true, kFloatNearest, ftz != 0)));
    for (uint32_t func = kVfadd; func <= kVqcvtf; ++func) {
      for (int rnd = 0; rnd < 4; ++rnd) {
        FpOptions options;
        options.rnd = rnd;
        const uint32_t vd = 8 + (func * 4 + rnd) % 16;
        c.push_back(vfp(func, vd, 1, 2, 3, kSrcVector, 0, options));
        c.push_back(store_result(vd));
      }
    }
  }
  return p;
}

// A three-source FMA stream beside a two-source MAC stream, which together ask for five
// group reads a cycle, chained through their own destinations
Program beside_mac() {
  Program p;
  p.name = "fp_beside_mac";
  Values values(15);
  for (uint32_t reg = 1; reg <= 8; ++reg) fill_register(p, reg, values, false);
  for (uint32_t reg = 9; reg <= 12; ++reg) {
    for (uint32_t elem = 0; elem < kElems; ++elem) p.vreg_init.push_back({reg, elem, values.q31()});
  }

  MacOptions readout;
  readout.wb = true;
  readout.shift = 4;
  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(setmode(mode_bits(kHalfEven, true, kFloatUp)));
  c.push_back(vmacs(0, 9, 10, 0, kSrcVector));
  c.push_back(loop(12, 6));
  c.push_back(vfp(kVfma, 5, 1, 2, 5));
  c.push_back(vmac(13, 9, 10, 0, kSrcVector, 0, readout));
  c.push_back(vfp(kVfnma, 6, 3, 4, 6));
  c.push_back(vmac(14, 11, 12, 0, kSrcVector, 0, readout));
  c.push_back(vfp(kVfms, 7, 5, 8, 7));
  c.push_back(vmsu(15, 13, 14, 0, kSrcVector, 0, readout));
  return p;
}

// One instruction at VL 8 on a vector, so that FLAGS at the end belong to that case alone
Program corner(const std::string& name, uint32_t mode, uint32_t func, uint32_t a, uint32_t b,
               uint32_t c) {
  Program p;
  p.name = name;
  for (uint32_t elem = 0; elem < kElems; ++elem) {
    p.vreg_init.push_back({1, elem, a});
    p.vreg_init.push_back({2, elem, b});
    p.vreg_init.push_back({3, elem, c});
  }
  p.commands = {setvl(8), setmode(mode), vfp(func, 4, 1, 2, 3)};
  return p;
}

}  // namespace

std::vector<Program> binary32_programs() {
  return {chain(), modes_in_flight(), element_operand(), special_values(), beside_mac()};
}

// Readings of the specification that the random data seldom reaches
std::vector<Program> binary32_corner_programs() {
  const uint32_t plain = mode_bits(kHalfEven, true);
  const uint32_t ftz = mode_bits(kHalfEven, true, kFloatNearest, true);
  const uint32_t traps = mode_bits(kHalfEven, true, kFloatNearest, false, true, true);
  return {
      corner("tiny_to_smallest_normal", plain, kVfmul, 0x3F7FFFFF, 0x00800000, 0),
      corner("tiny_to_smallest_normal_ftz", ftz, kVfmul, 0x3F7FFFFF, 0x00800000, 0),
      corner("subnormal_result_ftz", ftz, kVfmul, 0x00800000, 0x3F000000, 0),
      corner("subnormal_input_ftz", ftz, kVfadd, 0x00400000, 0x80000000, 0),
      corner("abs_of_nan", plain, kVfabs, 0xFF800001, 0, 0),
      corner("abs_of_subnormal_ftz", ftz, kVfabs, 0x80000001, 0, 0),
      corner("min_signalling_nan", plain, kVfmin, 0x7F800001, 0x40000000, 0),
      corner("min_quiet_nan", plain, kVfmin, 0x7FC00000, 0x40000000, 0),
      corner("max_of_zeros", plain, kVfmax, 0x80000000, 0x00000000, 0),
      corner("fma_inf_zero_quiet_nan", plain, kVfma, 0x7F800000, 0x00000000, 0x7FC00000),
      corner("fma_cancel_rounding_down", mode_bits(kHalfEven, true, kFloatDown), kVfma,
             0x3F800000, 0x3F800000, 0xBF800000),
      corner("qcvtf_tie", plain, kVqcvtf, 0x30400000, 0, 0),
      corner("qcvtf_clamp", plain, kVqcvtf, 0x3F800000, 0, 0),
      corner("qcvtf_nan", plain, kVqcvtf, 0xFFC00000, 0, 0),
      corner("cvtq_inexact", plain, kVfcvtq, 0x7FFFFFFF, 0, 0),
      corner("traps_enabled_no_exception", traps, kVfma, 0x3F800000, 0x40000000, 0x3F000000),
  };
}

// An enabled overflow at element 13, and an enabled invalid at element 5
std::vector<Program> binary32_trap_programs() {
  std::vector<Program> programs;
  for (int invalid = 0; invalid < 2; ++invalid) {
    Program p;
    p.name = invalid ? "trap_invalid" : "trap_overflow";
    const uint32_t element = invalid ? 5 : 13;
    for (uint32_t elem = 0; elem < kElems; ++elem) {
      const bool hit = elem == element;
      p.vreg_init.push_back({1, elem, hit ? (invalid ? 0x7F800000u : 0x7F000000u) : 0x3FC00000u});
      p.vreg_init.push_back({2, elem, hit && invalid ? 0u : 0x40000000u});
    }
    p.commands = {setvl(32),
                  setmode(mode_bits(kHalfEven, true, kFloatNearest, false, !invalid, invalid)),
                  vfp(kVfmul, 4, 1, 2, 0), ret(1)};
    programs.push_back(p);
  }
  return programs;
}

}  // namespace nvp
