// Self-test of the reference model against values worked by hand from the specification
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <random>
#include <string>
#include <vector>

#include "nvp_asm.h"
#include "nvp_asm_fp.h"
#include "nvp_model.h"
#include "programs.h"
#include "test_model_units.h"

using namespace nvp;

namespace nvp {
void test_binary32(const std::string& folder, int& checks, int& failures);
}

namespace {

Tally tally;

std::vector<uint32_t> run_program(Model& model, const Program& program) {
  load_image(model, program);
  return run(model, program.commands);
}

void check_results(const std::vector<uint32_t>& got, const std::vector<uint32_t>& expected,
                   const std::string& what) {
  tally.check_eq(got.size(), expected.size(), what + " result count");
  for (size_t i = 0; i < got.size() && i < expected.size(); ++i) {
    tally.check_eq(got[i], expected[i], what + " result " + std::to_string(i));
  }
}

const Program& find_program(const std::vector<Program>& programs, const std::string& name) {
  for (const Program& program : programs) {
    if (program.name == name) return program;
  }
  std::printf("FAIL no directed program %s\n", name.c_str());
  std::exit(1);
}

// Q31 readout with no extra shift, half-even and saturating (the reset mode)
uint32_t q31_readout(__int128 x) {
  __int128 quotient = x >> 31;
  const __int128 remainder = x - (quotient << 31);
  const __int128 half = __int128{1} << 30;
  if (remainder > half || (remainder == half && (quotient & 1))) ++quotient;
  if (quotient > INT32_MAX) quotient = INT32_MAX;
  if (quotient < INT32_MIN) quotient = INT32_MIN;
  return static_cast<uint32_t>(static_cast<int32_t>(quotient));
}

__int128 product(uint32_t a, uint32_t b) {
  return static_cast<__int128>(static_cast<int32_t>(a)) * static_cast<int32_t>(b);
}

MacOptions rounding(int rnd, int sat, bool q15 = false) {
  MacOptions options;
  options.rnd = rnd;
  options.sat = sat;
  options.q15 = q15;
  return options;
}

// Ties of a right shift by 31 in every rounding mode
void test_rounding() {
  // a * 0.5 read out at Q31 is a / 2
  const int32_t inputs[] = {1, -1, 3, -3, 2, 5, -5};
  const int32_t expected[4][7] = {
      {0, -1, 1, -2, 1, 2, -3},   // floor
      {1, 0, 2, -1, 1, 3, -2},    // half up
      {0, 0, 2, -2, 1, 2, -2},    // half even
      {0, 0, 1, -1, 1, 2, -2}};   // toward zero
  for (int rnd = 0; rnd < 4; ++rnd) {
    Model model;
    for (int i = 0; i < 7; ++i) model.set_vreg(1, i, static_cast<uint32_t>(inputs[i]));
    run(model, {setvl(7), vmul(2, 1, 0, kSrcScalar, 0x40000000, rounding(rnd, 1))});
    for (int i = 0; i < 7; ++i) {
      tally.check_eq(model.vreg(2, i), static_cast<uint32_t>(expected[rnd][i]),
                     "q31 tie rnd " + std::to_string(rnd) + " element " + std::to_string(i));
    }
    tally.check_eq(model.flag_bits(), 0, "no saturation on ties");
  }

  // Q15 halves: low 1 * 0.5, high -3 * 0.5
  for (int rnd = 0; rnd < 4; ++rnd) {
    Model model;
    model.set_vreg(1, 0, 0xfffd0001);
    run(model, {setvl(1), vmul(2, 1, 0, kSrcScalar, 0x40004000, rounding(rnd, 1, true))});
    const uint32_t low[] = {0, 1, 0, 0};
    const uint32_t high[] = {0xfffe, 0xffff, 0xfffe, 0xffff};
    tally.check_eq(model.vreg(2, 0), high[rnd] << 16 | low[rnd],
                   "q15 tie rnd " + std::to_string(rnd));
  }

  // Readout shift: acc = 12 * 2^31 read with SHIFT 3 is 1.5
  for (int rnd = 0; rnd < 4; ++rnd) {
    Model model;
    model.set_vreg(1, 0, 12);
    model.set_vreg(1, 1, static_cast<uint32_t>(-12));
    MacOptions options = rounding(rnd, 1);
    options.shift = 3;
    run(model, {setvl(2), vmacs(0, 1, 0, 0, kSrcScalar, 0x7fffffff),
                vmacr(0, 0, 0, 1, 0, kSrcScalar, 0), vrdacc(3, 0, options)});
    const int32_t positive[] = {1, 2, 2, 1};
    const int32_t negative[] = {-2, -1, -2, -1};
    tally.check_eq(model.vreg(3, 0), static_cast<uint32_t>(positive[rnd]), "shift 3 tie +");
    tally.check_eq(model.vreg(3, 1), static_cast<uint32_t>(negative[rnd]), "shift 3 tie -");
  }

  // VSHR by 2 of 6 and -6 (1.5 and -1.5)
  for (int rnd = 0; rnd < 4; ++rnd) {
    Model model;
    model.set_vreg(1, 0, 6);
    model.set_vreg(1, 1, static_cast<uint32_t>(-6));
    run(model, {setvl(2), valu(kVshr, 2, 1, 0, kSrcScalar, 2, rounding(rnd, 1))});
    const int32_t positive[] = {1, 2, 2, 1};
    const int32_t negative[] = {-2, -1, -2, -1};
    tally.check_eq(model.vreg(2, 0), static_cast<uint32_t>(positive[rnd]), "vshr tie +");
    tally.check_eq(model.vreg(2, 1), static_cast<uint32_t>(negative[rnd]), "vshr tie -");
  }

  // Mode register supplies the rounding when RND_EN is clear
  {
    Model model;
    model.set_vreg(1, 0, 3);
    run(model, {setvl(1), setmode(mode_bits(kFloor, true)),
                vmul(2, 1, 0, kSrcScalar, 0x40000000), setmode(mode_bits(kHalfUp, true)),
                vmul(3, 1, 0, kSrcScalar, 0x40000000)});
    tally.check_eq(model.vreg(2, 0), 1, "mode floor");
    tally.check_eq(model.vreg(3, 0), 2, "mode half up");
    tally.check_eq(model.mode() & 0x7f, 1, "SETMODE keeps VL");
  }
}

void test_saturation() {
  // -1 * -1 reads out as 2^31
  for (int sat = 0; sat < 2; ++sat) {
    Model model;
    model.set_vreg(1, 0, 0x80000000);
    model.set_vreg(1, 1, 0x7fffffff);
    model.set_vreg(1, 2, 0x80000001);
    run(model, {setvl(3), vmul(2, 1, 1, kSrcVector, 0, rounding(kHalfEven, sat)),
                valu(kVadd, 3, 1, 1, kSrcVector, 0, rounding(kHalfEven, sat)),
                vabs(4, 1, rounding(kHalfEven, sat))});
    tally.check_eq(model.vreg(2, 0), sat ? 0x7fffffff : 0x80000000, "vmul -1*-1");
    tally.check_eq(model.vreg(2, 1), 0x7ffffffe, "vmul max*max");
    tally.check_eq(model.vreg(3, 0), sat ? 0x80000000 : 0, "vadd min+min");
    tally.check_eq(model.vreg(3, 1), sat ? 0x7fffffff : 0xfffffffe, "vadd max+max");
    tally.check_eq(model.vreg(4, 0), sat ? 0x7fffffff : 0x80000000, "vabs min");
    tally.check_eq(model.vreg(4, 2), 0x7fffffff, "vabs min+1");
    tally.check_eq(model.flag_bits(), sat ? kFlagSaturation : 0, "saturation flag");
  }

  // Exactly at the limit sets no flag
  {
    Model model;
    model.set_vreg(1, 0, 0x40000000);
    model.set_vreg(2, 0, 0x3fffffff);
    run(model, {setvl(1), valu(kVadd, 3, 1, 2, kSrcVector, 0, rounding(kHalfEven, 1)),
                valu(kVshl, 4, 1, 0, kSrcScalar, 1, rounding(kHalfEven, 1))});
    tally.check_eq(model.vreg(3, 0), 0x7fffffff, "vadd to max");
    tally.check_eq(model.flag_bits(), kFlagSaturation, "vshl 0.5 * 2 saturates");
    tally.check_eq(model.vreg(4, 0), 0x7fffffff, "vshl saturated");
  }

  // Q15 halves saturate on their own
  {
    Model model;
    model.set_vreg(1, 0, 0x80001234);
    run(model, {setvl(1), vmul(2, 1, 1, kSrcVector, 0, rounding(kHalfEven, 1, true)),
                valu(kVsub, 3, 1, 0, kSrcScalar, 0x00010000, rounding(kHalfEven, 0, true))});
    const uint32_t low = static_cast<uint32_t>((0x1234 * 0x1234 + (1 << 14)) >> 15);
    tally.check_eq(model.vreg(2, 0), 0x7fff0000 | low, "q15 vmul halves");
    tally.check_eq(model.vreg(3, 0), 0x7fff1234, "q15 vsub wraps high half");
  }
}

void test_accumulators() {
  // 2^62 into the 80-bit entry, then below zero
  {
    Model model;
    model.set_vreg(1, 0, 0x80000000);
    run(model, {setvl(1), vmacs(0, 1, 1, 2, kSrcVector), vmsu(0, 1, 1, 2, kSrcVector),
                vmsu(0, 1, 1, 2, kSrcVector)});
    uint64_t low;
    uint16_t high;
    model.accumulator(2, 0, low, high);
    tally.check_eq(low, 0xc000000000000000ull, "acc low after -2^62");
    tally.check_eq(high, 0xffff, "acc sign extension");
  }

  // Wrap modulo 2^80: 2^79 - 2^62 plus 2^62 is -2^79
  {
    Model model;
    model.set_vreg(1, 0, 0x80000000);
    model.set_vreg(3, 0, 0x80000000);
    std::vector<Command> program = {setvl(1), vmacs(0, 1, 1, 0, kSrcVector)};
    for (int i = 0; i < 131071; ++i) program.push_back(vmac(0, 1, 1, 0, kSrcVector));
    uint64_t low;
    uint16_t high;
    run(model, program);
    model.accumulator(0, 0, low, high);
    tally.check_eq(high, 0x8000, "acc wraps to -2^79");
    tally.check_eq(low, 0, "acc wraps, low bits");
  }

  // Entry (a+g) mod 8: accumulator 1 at VL 8 is group 1 of accumulator 0
  {
    Model model;
    for (int i = 0; i < 64; ++i) model.set_vreg(1, i, static_cast<uint32_t>(i * 1000));
    MacOptions wb;
    wb.wb = true;
    run(model, {setvl(8), vmacs(0, 1, 0, 1, kSrcScalar, 0x7fffffff), setvl(64),
                vmacs(0, 1, 0, 0, kSrcScalar, 0), setvl(8),
                vmac(4, 1, 0, 1, kSrcScalar, 0x40000000, wb), setvl(16), vrdacc(5, 0)});
    tally.check_eq(model.vreg(4, 3), 1500, "acc 1 after reset by acc 0");
    tally.check_eq(model.vreg(5, 8 + 3), 1500, "acc 0 group 1 is acc 1 group 0");
    tally.check_eq(model.vreg(5, 3), 0, "acc 0 group 0");
  }

  // VMACR and VMSUR start from c
  {
    Model model;
    model.set_vreg(1, 0, 0x20000000);
    model.set_vreg(2, 0, 0x10000000);
    MacOptions wb;
    wb.wb = true;
    run(model, {setvl(1), vmacr(3, 1, 1, 2, 0, kSrcVector, 0, wb),
                vmsur(4, 1, 1, 2, 1, kSrcVector, 0, wb)});
    tally.check_eq(model.vreg(3, 0), 0x10000000 + 0x08000000, "vmacr 0.125 + 0.0625");
    tally.check_eq(model.vreg(4, 0), 0x10000000 - 0x08000000, "vmsur");
  }

  // Q15 halves wrap at 2^40 on their own: 512 times 2^30 in the low half
  {
    Model model;
    model.set_vreg(1, 0, 0x00008000);
    model.set_vreg(2, 0, 0x00018000);
    std::vector<Command> program = {setvl(1)};
    MacOptions q15;
    q15.q15 = true;
    program.push_back(vmacs(0, 1, 2, 4, kSrcVector, 0, q15));
    for (int i = 0; i < 511; ++i) program.push_back(vmac(0, 1, 2, 4, kSrcVector, 0, q15));
    run(model, program);
    uint64_t low;
    uint16_t high;
    model.accumulator(4, 0, low, high);
    tally.check_eq(low & 0xffffffffffull, 0x8000000000ull, "q15 low half wraps to -2^39");
    tally.check_eq((low >> 40) | uint64_t{high} << 24, 0, "q15 high half untouched");
  }

  // VMAC without WB leaves VD alone
  {
    Model model;
    model.set_vreg(7, 0, 0x1234);
    run(model, {setvl(1), vmacs(7, 7, 0, 0, kSrcScalar, 5)});
    tally.check_eq(model.vreg(7, 0), 0x1234, "no write without WB");
  }
}

void test_functions() {
  Model model;
  model.set_vreg(1, 0, 5);
  model.set_vreg(1, 1, 0xfffffffb);
  model.set_vreg(2, 0, 0xfffffffb);
  model.set_vreg(2, 1, 0xfffffffb);
  model.set_vreg(1, 2, 0x0005fffb);
  model.set_vreg(2, 2, 0xfffb0005);
  std::vector<Command> program = {setvl(3)};
  const uint32_t functions[] = {kVseq, kVslt, kVsle, kVmin, kVmax, kVand, kVor, kVxor};
  for (uint32_t i = 0; i < 8; ++i) program.push_back(valu(functions[i], 10 + i, 1, 2, 0));
  MacOptions q15;
  q15.q15 = true;
  program.push_back(valu(kVslt, 20, 1, 2, kSrcVector, 0, q15));
  program.push_back(valu(kVmax, 21, 1, 2, kSrcVector, 0, q15));
  run(model, program);
  tally.check_eq(model.vreg(10, 0), 0, "vseq");
  tally.check_eq(model.vreg(10, 1), 0xffffffff, "vseq equal");
  tally.check_eq(model.vreg(11, 0), 0, "vslt");
  tally.check_eq(model.vreg(11, 2), 0, "vslt q31 whole word");
  tally.check_eq(model.vreg(12, 1), 0xffffffff, "vsle equal");
  tally.check_eq(model.vreg(13, 0), 0xfffffffb, "vmin");
  tally.check_eq(model.vreg(14, 0), 5, "vmax");
  tally.check_eq(model.vreg(15, 0), 5 & 0xfffffffb, "vand");
  tally.check_eq(model.vreg(16, 0), 0xffffffff, "vor");
  tally.check_eq(model.vreg(17, 0), 5 ^ 0xfffffffb, "vxor");
  tally.check_eq(model.vreg(20, 2), 0x0000ffff, "q15 vslt per half");
  tally.check_eq(model.vreg(21, 2), 0x00050005, "q15 vmax per half");
}

void test_product_shift() {
  // VMUL reads out with SHIFT too, and VSHL takes only b[4:0]
  Model model;
  model.set_vreg(1, 0, 0x40000000);
  model.set_vreg(1, 1, 0x00050003);
  MacOptions shifted = rounding(kHalfUp, 1);
  shifted.shift = 2;
  MacOptions q15 = rounding(kHalfEven, 1, true);
  run(model, {setvl(1), vmul(2, 1, 0, kSrcScalar, 0x40000000, shifted),
              valu(kVshl, 3, 1, 0, kSrcScalar, 0xffffffe1), setvl(2),
              valu(kVshl, 4, 1, 0, kSrcScalar, 0x00120011, q15)});
  tally.check_eq(model.vreg(2, 0), 0x08000000, "vmul 0.25 with shift 2");
  tally.check_eq(model.vreg(3, 0), 0x7fffffff, "vshl by 1 from 0xffffffe1");
  tally.check_eq(model.vreg(4, 1), 0x00140006, "q15 vshl per half, k from b[3:0]");
}

MacOptions shifted(int rnd, int sat, int32_t shift, bool q15 = false) {
  MacOptions options = rounding(rnd, sat, q15);
  options.shift = shift;
  return options;
}

// Signed SHIFT at both ends of the readout range
void test_signed_shift() {
  tally.check_eq((vrdacc(0, 0, shifted(kFloor, 0, -1)).instr >> 15) & 0x3f, 0x3f,
                 "SHIFT -1 encoding");
  tally.check_eq((vrdacc(0, 0, shifted(kFloor, 0, -32)).instr >> 15) & 0x3f, 0x20,
                 "SHIFT -32 encoding");

  // Q31 at n = 0: the product itself, saturated or wrapped
  for (int rnd = 0; rnd < 4; ++rnd) {
    for (int sat = 0; sat < 2; ++sat) {
      Model model;
      model.set_vreg(1, 0, 3);
      model.set_vreg(1, 1, static_cast<uint32_t>(-7));
      model.set_vreg(1, 2, 0x7fffffff);
      model.set_vreg(1, 3, 0x80000003);
      const std::string at = " rnd " + std::to_string(rnd) + " sat " + std::to_string(sat);
      run(model, {setvl(4), vmul(2, 1, 0, kSrcScalar, 5, shifted(rnd, sat, -31)),
                  vmacs(0, 1, 0, 1, kSrcScalar, 2), vrdacc(3, 1, shifted(rnd, sat, -31))});
      tally.check_eq(model.vreg(2, 0), 15, "q31 n 0 vmul" + at);
      tally.check_eq(model.vreg(2, 1), static_cast<uint32_t>(-35), "q31 n 0 vmul negative" + at);
      tally.check_eq(model.vreg(2, 2), sat ? 0x7fffffff : 0x7ffffffb, "q31 n 0 vmul above" + at);
      tally.check_eq(model.vreg(2, 3), sat ? 0x80000000 : 0x8000000f, "q31 n 0 vmul below" + at);
      tally.check_eq(model.vreg(3, 2), sat ? 0x7fffffff : 0xfffffffe, "q31 n 0 vrdacc" + at);
      tally.check_eq(model.vreg(3, 3), sat ? 0x80000000 : 6, "q31 n 0 vrdacc below" + at);
      tally.check_eq(model.flag_bits(), sat ? kFlagSaturation : 0, "q31 n 0 flag" + at);
    }
  }

  // Q31 at n = 62: 2^62 is 1, and +-2^61 and 3 * 2^61 are ties
  {
    const int32_t plus_half[] = {0, 1, 0, 0};
    const int32_t minus_half[] = {-1, 0, 0, 0};
    const int32_t three_halves[] = {1, 2, 2, 1};
    for (int rnd = 0; rnd < 4; ++rnd) {
      Model model;
      model.set_vreg(1, 0, 0x80000000);
      model.set_vreg(1, 1, 0xc0000000);
      model.set_vreg(1, 2, 0x40000000);
      MacOptions wb = shifted(rnd, 1, 31);
      wb.wb = true;
      run(model, {setvl(3), vmul(2, 1, 0, kSrcScalar, 0x80000000, shifted(rnd, 1, 31)),
                  vmacs(0, 1, 0, 0, kSrcScalar, 0x80000000),
                  vmac(3, 1, 0, 0, kSrcScalar, 0xc0000000, wb)});
      const std::string at = " rnd " + std::to_string(rnd);
      tally.check_eq(model.vreg(2, 0), 1, "q31 n 62 vmul 2^62" + at);
      tally.check_eq(model.vreg(2, 1), static_cast<uint32_t>(plus_half[rnd]),
                     "q31 n 62 tie +" + at);
      tally.check_eq(model.vreg(2, 2), static_cast<uint32_t>(minus_half[rnd]),
                     "q31 n 62 tie -" + at);
      tally.check_eq(model.vreg(3, 0), static_cast<uint32_t>(three_halves[rnd]),
                     "q31 n 62 wb 3 * 2^61" + at);
      tally.check_eq(model.flag_bits(), 0, "q31 n 62 never saturates" + at);
    }
  }

  // Q15 at n = 0 and n = 46, each half on its own
  for (int rnd = 0; rnd < 4; ++rnd) {
    for (int sat = 0; sat < 2; ++sat) {
      Model model;
      model.set_vreg(1, 0, 0x7fff0003);
      model.set_vreg(1, 1, 0xc000fff9);
      const std::string at = " rnd " + std::to_string(rnd) + " sat " + std::to_string(sat);
      run(model, {setvl(2), vmul(2, 1, 0, kSrcScalar, 0x00020005, shifted(rnd, sat, -15, true)),
                  vmacs(0, 1, 0, 2, kSrcScalar, 0x40004000, shifted(rnd, sat, -15, true)),
                  vrdacc(3, 2, shifted(rnd, sat, 31, true))});
      tally.check_eq(model.vreg(2, 0), (sat ? 0x7fffu : 0xfffeu) << 16 | 15, "q15 n 0 vmul" + at);
      tally.check_eq(model.vreg(2, 1), 0x8000u << 16 | (0x10000 - 35),
                     "q15 n 0 vmul negative" + at);
      // -2^28 in a half at n = 46 is -2^-18, which only floor takes to -1
      const uint32_t minus = rnd == kFloor ? 0xffff : 0;
      tally.check_eq(model.vreg(3, 0), 0, "q15 n 46 positive halves" + at);
      tally.check_eq(model.vreg(3, 1), minus << 16 | minus, "q15 n 46 negative halves" + at);
      tally.check_eq(model.flag_bits(), sat ? kFlagSaturation : 0, "q15 n 0 flag" + at);
    }
  }
}

// A readout below n = 0 is rejected as a whole, other MAC forms ignore SHIFT
void test_shift_rejections() {
  MacOptions wb = shifted(kHalfEven, 1, -32);
  wb.wb = true;
  MacOptions q15_wb = shifted(kHalfEven, 1, -16, true);
  q15_wb.wb = true;
  MacOptions element = shifted(kHalfEven, 1, -32);
  element.ar = 2;
  element.postmod = true;
  element.step = 4;
  struct Case {
    Command command;
    bool rejected;
    const char* name;
  };
  const Case cases[] = {
      {vmul(5, 1, 1, kSrcVector, 0, shifted(kHalfEven, 1, -32)), true, "q31 VMUL at n -1"},
      {vmul(5, 1, 1, kSrcElement, 0, element), true, "q31 VMUL at n -1 with post-modify"},
      {vrdacc(5, 0, shifted(kFloor, 0, -32)), true, "q31 VRDACC at n -1"},
      {vmac(5, 1, 1, 0, kSrcVector, 0, wb), true, "q31 VMAC WB at n -1"},
      {vmsur(5, 1, 1, 1, 0, kSrcVector, 0, wb), true, "q31 VMSUR WB at n -1"},
      {vmul(5, 1, 1, kSrcVector, 0, shifted(kFloor, 1, -16, true)), true, "q15 VMUL at n -1"},
      {vrdacc(5, 0, shifted(kFloor, 1, -32, true)), true, "q15 VRDACC at n -17"},
      {vmacs(5, 1, 1, 0, kSrcVector, 0, q15_wb), true, "q15 VMACS WB at n -1"},
      {vmul(5, 1, 1, kSrcVector, 0, shifted(kFloor, 1, -15, true)), false, "q15 VMUL at n 0"},
      {vmac(5, 1, 1, 0, kSrcVector, 0, shifted(kFloor, 1, -32)), false, "VMAC without WB"},
      {vmacs(5, 1, 1, 0, kSrcVector, 0, shifted(kFloor, 1, -32, true)), false,
       "q15 VMACS without WB"},
      {valu(kVadd, 5, 1, 1, kSrcVector, 0, shifted(kFloor, 1, -32)), false, "VADD"},
      {valu(kVshr, 5, 1, 1, kSrcVector, 0, shifted(kFloor, 1, -20, true)), false, "q15 VSHR"},
  };
  for (const Case& c : cases) {
    Model model;
    model.set_vreg(1, 0, 0x7fff7fff);
    model.set_vreg(5, 0, 0x5a5a5a5a);
    auto results = run(model, {setvl(1), vmacs(0, 1, 1, 0, kSrcScalar, 0x12345678), seta(2, 0x40),
                               c.command, ret(7), geta(2)});
    uint64_t low;
    uint16_t high;
    model.accumulator(0, 0, low, high);
    const __int128 before = product(0x7fff7fff, 0x12345678);
    const bool acc_kept = low == static_cast<uint64_t>(before) && high == 0;
    tally.check_eq(model.error_bits(), c.rejected ? kErrorUndefined : 0,
                   std::string(c.name) + " error");
    check_results(results, {7, 0x40}, c.name);
    if (c.rejected) {
      tally.check_eq(model.vreg(5, 0), 0x5a5a5a5a, std::string(c.name) + " leaves VD");
      tally.check(acc_kept, std::string(c.name) + " leaves the accumulator");
      tally.check_eq(model.flag_bits(), 0, std::string(c.name) + " sets no flag");
    }
  }
}

void test_element_operand() {
  // a5 = 0x54: register VS2 + 1, element 20, read before VD changes
  Model model;
  for (int i = 0; i < 64; ++i) {
    model.set_vreg(1, i, 0x40000000);
    model.set_vreg(3, i, static_cast<uint32_t>(2 * i));
  }
  MacOptions options;
  options.ar = 5;
  run(model, {setvl(64), seta(5, 0x54), vmul(3, 1, 2, kSrcElement, 0, options)});
  tally.check_eq(model.vreg(3, 0), 20, "element operand");
  tally.check_eq(model.vreg(3, 63), 20, "element operand read once");

  // The register number wraps at 32
  Model wrap_model;
  wrap_model.set_vreg(1, 0, 0x40000000);
  wrap_model.set_vreg(0, 63, 8);
  MacOptions wrap_options;
  wrap_options.ar = 1;
  run(wrap_model, {setvl(1), seta(1, 0xff), vmul(4, 1, 29, kSrcElement, 0, wrap_options)});
  tally.check_eq(wrap_model.vreg(4, 0), 4, "element register wraps");
}

MacOptions element_step(uint32_t ar, int32_t step, bool circ) {
  MacOptions options;
  options.ar = ar;
  options.postmod = true;
  options.circ = circ;
  options.step = step;
  return options;
}

// VADD from a zero vector copies the element operand, so every read shows its address
void test_element_postmod() {
  Model model;
  for (int i = 0; i < 64; ++i) {
    model.set_vreg(0, i, 0x00a00000u | i);
    model.set_vreg(31, i, 0x31000000u | i);
    model.set_vreg(30, i, 0x30000000u | i);
    model.set_vreg(5, i, 0);
    model.set_vreg(2, i, 7);
  }
  std::vector<Committed> trace;
  auto results = run(model, {setvl(4), setab(4, 0x70, 0x30), seta(4, 0x9c),
                             valu(kVadd, 20, 5, 30, kSrcElement, 0, element_step(4, 5, true)),
                             valu(kVadd, 21, 5, 30, kSrcElement, 0, element_step(4, 5, true)),
                             valu(kVadd, 22, 5, 30, kSrcElement, 0, element_step(4, -0x30, true)),
                             valu(kVadd, 23, 5, 30, kSrcElement, 0, element_step(4, -7, true)),
                             valu(kVadd, 24, 5, 30, kSrcElement, 0, element_step(4, 0x30, true)),
                             valu(kVadd, 25, 5, 2, kSrcVector, 0, element_step(4, 0x100, false)),
                             valu(kVadd, 26, 5, 0, kSrcScalar, 9, element_step(4, 0x100, true)),
                             geta(4), seta(5, 0x3e),
                             vmul(27, 5, 30, kSrcElement, 0, element_step(5, 0x40, false)),
                             geta(5)},
                     &trace);
  check_results(results, {0x9f, 0x7e}, "element post-modify");

  // 0x9c is v0 element 28 (v30 + 2 wraps), then 0x71 and 0x76 are v31 elements 49 and 54
  tally.check_eq(model.vreg(20, 3), 0x00a0001c, "element from 0x9c");
  tally.check_eq(trace[3].areg[4].addr, 0x71, "0x9c + 5 wraps to 0x71");
  tally.check_eq(model.vreg(21, 0), 0x31000031, "element from 0x71");
  tally.check_eq(trace[4].areg[4].addr, 0x76, "0x71 + 5");
  tally.check_eq(model.vreg(22, 0), 0x31000036, "element from 0x76");
  tally.check_eq(trace[5].areg[4].addr, 0x76, "step of -LENGTH comes back");
  tally.check_eq(model.vreg(23, 0), 0x31000036, "element from 0x76 again");
  tally.check_eq(trace[6].areg[4].addr, 0x9f, "0x76 - 7 wraps up to 0x9f");
  tally.check_eq(model.vreg(24, 0), 0x00a0001f, "element from 0x9f");
  tally.check_eq(trace[7].areg[4].addr, 0x9f, "step of +LENGTH comes back");
  tally.check_eq(trace[8].areg[4].addr, 0x9f, "SRC 0 ignores POSTMOD");
  tally.check_eq(trace[9].areg[4].addr, 0x9f, "SRC 1 ignores POSTMOD");
  tally.check_eq(model.vreg(25, 0), 7, "SRC 0 operand");
  tally.check_eq(model.vreg(26, 0), 9, "SRC 1 operand");
  tally.check_eq(model.vreg(27, 0), 0, "0 times v30 element 62");
  tally.check_eq(model.areg(5).addr, 0x7e, "linear element post-modify");

  // Element 62 above VL 4 is read all the same
  Model above;
  above.set_vreg(1, 0, 0x40000000);
  above.set_vreg(3, 62, 0x00001000);
  run(above, {setvl(1), seta(2, 0x3e), vmul(4, 1, 3, kSrcElement, 0, element_step(2, 1, false))});
  tally.check_eq(above.vreg(4, 0), 0x800, "element index above VL");
  tally.check_eq(above.areg(2).addr, 0x3f, "post-modify after the read");
}

void test_memory() {
  Model model;
  for (uint32_t word = 0x400; word < 0x500; ++word) model.set_tcm(word, word);
  for (int i = 0; i < 64; ++i) model.set_vreg(9, i, static_cast<uint32_t>(i * 4 - 8));
  for (int i = 0; i < 64; ++i) model.set_vreg(2, i, 0xdead0000 + i);

  // 12 words at 0x1000, X at word 10: 10 11 0 1 2 ...
  run(model, {setvl(64), setab(1, 0x1000, 48), seta(1, 0x1028),
              vld(1, 1, kUnitStride, true, true, 8), setvl(4),
              vld(2, 1, kStrided, true, true, -48, -4), seta(2, 0x1100),
              vld(3, 2, kIndexed, false, false, 0, 0, 9), setvl(3),
              vst(2, 2, kStrided, false, true, 16, -4)});
  tally.check_eq(model.vreg(1, 0), 0x40a, "circular element 0");
  tally.check_eq(model.vreg(1, 1), 0x40b, "circular element 1");
  tally.check_eq(model.vreg(1, 2), 0x400, "circular wrap in group");
  tally.check_eq(model.vreg(1, 63), 0x400 + (10 + 63) % 12, "circular element 63");
  tally.check_eq(model.areg(1).addr, 0x1000, "circular post-modify wraps");
  // From 0x1000 backwards by 4: offsets 0, 44, 40, 36
  tally.check_eq(model.vreg(2, 0), 0x400, "strided circular 0");
  tally.check_eq(model.vreg(2, 1), 0x40b, "strided circular 1");
  tally.check_eq(model.vreg(2, 3), 0x409, "strided circular 3");
  tally.check_eq(model.vreg(2, 4), 0xdead0004, "VL masks the load");
  tally.check_eq(model.areg(1).addr, 0x1000, "post-modify by -LENGTH");
  tally.check_eq(model.vreg(3, 0), 0x43e, "indexed negative offset");
  tally.check_eq(model.vreg(3, 3), 0x441, "indexed");
  tally.check_eq(model.tcm(0x440), 0x400, "strided store element 0");
  tally.check_eq(model.tcm(0x43f), 0x40b, "strided store element 1");
  tally.check_eq(model.tcm(0x43e), 0x40a, "strided store element 2");
  tally.check_eq(model.tcm(0x43d), 0x43d, "store masked by VL");
  tally.check_eq(model.areg(2).addr, 0x1110, "linear post-modify");
  tally.check(!model.trapped(), "legal accesses");

  // A misaligned group traps at its first element
  Model bad;
  Committed committed;
  bad.push(seta(0, 0x102));
  bad.push(vld(1, 0));
  bad.push(ret(1));
  tally.check(bad.commit(committed), "seta commits");
  tally.check(!bad.commit(committed), "misaligned load does not commit");
  tally.check(bad.trapped(), "misaligned load traps");
  tally.check_eq(bad.trap_record().cause, kCauseProtection, "misaligned cause");
  tally.check_eq(bad.trap_record().detail, kFaultAlignment, "misaligned detail");

  // A buffer too short for the stride
  Model bound;
  bound.push(setab(0, 0, 28));
  bound.push(vld(1, 0, kUnitStride, true));
  tally.check(bound.commit(committed) && !bound.commit(committed), "circular bound");
}

void test_control() {
  Model model;
  auto results = run(model, {setab(2, 0x100, 0x40), seta(2, 0x13c, true, 8, true),
                             geta(2, true, -0x10, true), adda(2, -0x40, true), geta(2),
                             ret(0xabcd), seta(3, 0x10, true, 8), geta(3), setvl(5)});
  check_results(results, {0x104, 0xf4 + 0x40, 0xabcd, 0x18}, "control");
  tally.check_eq(model.areg(2).addr, 0xf4 + 0x40, "adda by -LENGTH comes back");
  tally.check_eq(model.mode(), 5 | (kHalfEven << 7) | (1u << 9), "SETVL and reset mode");
  tally.check_eq(model.error_bits(), 0, "no error");
}

void test_loop_sequence() {
  Model model;
  std::vector<Committed> trace;
  auto results = run(model, {loop(2, 4), ret(1), loop(2, 2), ret(2), ret(3), ret(9)}, &trace);
  check_results(results, {1, 2, 3, 2, 3, 1, 2, 3, 2, 3, 9}, "loop sequence");

  // remaining of levels 0 and 1, and FILL, after each commit
  struct Expect {
    uint32_t remaining0;
    bool active0;
    uint32_t remaining1;
    bool active1;
    uint32_t fill;
    bool filling;
  };
  const Expect expect[] = {
      {2, true, 0, false, 0, true}, {2, true, 0, false, 1, true}, {2, true, 2, true, 2, true},
      {2, true, 2, true, 3, true},  {2, true, 1, true, 4, false}, {2, true, 1, true, 4, false},
      {1, true, 0, false, 4, false}, {1, true, 0, false, 4, false}, {1, true, 2, true, 4, false},
      {1, true, 2, true, 4, false}, {1, true, 1, true, 4, false}, {1, true, 1, true, 4, false},
      {0, false, 0, false, 0, false}, {0, false, 0, false, 0, false}};
  tally.check_eq(trace.size(), 14, "commit count");
  for (size_t i = 0; i < trace.size() && i < 14; ++i) {
    const std::string at = "commit " + std::to_string(i);
    tally.check_eq(trace[i].loop[0].remaining, expect[i].remaining0, at + " level 0 remaining");
    tally.check_eq(trace[i].loop[0].active, expect[i].active0, at + " level 0 active");
    tally.check_eq(trace[i].loop[1].remaining, expect[i].remaining1, at + " level 1 remaining");
    tally.check_eq(trace[i].loop[1].active, expect[i].active1, at + " level 1 active");
    tally.check_eq(trace[i].fill, expect[i].fill, at + " fill");
    tally.check_eq(trace[i].filling, expect[i].filling, at + " filling");
  }
  tally.check_eq(trace[2].loop[1].start, 2, "level 1 start");
  tally.check_eq(trace[2].loop[1].last, 3, "level 1 last");
  tally.check_eq(trace[0].loop[0].last, 3, "level 0 last");

  // Commit waits for commands that are not pushed yet
  Model partial;
  Committed committed;
  partial.push(loop(3, 2));
  partial.push(ret(1));
  tally.check(partial.commit(committed) && partial.commit(committed), "loop and first entry");
  tally.check(!partial.commit(committed), "waits for the second entry");
  partial.push(ret(2));
  int count = 0;
  while (partial.commit(committed)) ++count;
  tally.check_eq(count, 5, "rest of the loop");
  tally.check_eq(partial.pending_results(), 6, "loop results");

  // Count 0 skips a body that holds an unsupported unit, committing each entry as a NOP
  Model skipped;
  Fields fma;
  fma.unit = kUnitFma;
  std::vector<Committed> skip_trace;
  results = run(skipped, {loop(0, 2), command(fma), ret(1), ret(2)}, &skip_trace);
  check_results(results, {2}, "skipped body");
  tally.check_eq(skip_trace.size(), 4, "skipped entries commit");
  tally.check_eq(skip_trace[1].instr, 0, "skipped entry commits as NOP");
}

// A LOOP with count 0 leaves its level alone, and skipped entries count towards FILL
void test_loop_state() {
  Model model;
  std::vector<Committed> trace;
  auto results =
      run(model, {loop(2, 4), loop(2, 1), ret(1), loop(0, 1), ret(2), loop(0, 1), ret(3)},
          &trace);
  check_results(results, {1, 1, 1, 1}, "skipped bodies");
  tally.check_eq(trace.size(), 13, "skipped body commits");
  if (trace.size() != 13) return;

  const LoopLevel& inner = trace[4].loop[1];
  tally.check(!inner.active && inner.start == 1 && inner.last == 1 && inner.remaining == 0,
              "count 0 keeps level 1");
  tally.check_eq(trace[5].fill, 4, "skipped last entry counts in FILL");
  tally.check(!trace[5].filling, "skipped last entry ends the fill");
  tally.check(trace[5].loop[0].active && trace[5].loop[0].remaining == 1, "skipped entry steps");

  const LoopLevel& outer = trace[11].loop[0];
  tally.check(!outer.active && outer.start == 0 && outer.last == 3 && outer.remaining == 0,
              "count 0 keeps level 0");
  tally.check_eq(trace[11].fill, 0, "no fill outside a loop");
  tally.check_eq(trace[12].instr, 0, "skipped entry outside a body");

  // Count 1 ends the outermost loop on its first pass
  Model once;
  std::vector<Committed> once_trace;
  run(once, {loop(1, 2), nop(), nop()}, &once_trace);
  tally.check_eq(once_trace[1].fill, 1, "fill during a single pass");
  tally.check(once_trace[1].filling, "filling during a single pass");
  tally.check(!once_trace[2].filling && once_trace[2].fill == 0, "single pass leaves FILL at 0");
}

void test_rejections() {
  struct Case {
    std::vector<Command> commands;
    uint32_t error;
    std::vector<uint32_t> results;
    const char* name;
  };
  Fields bad_src;
  bad_src.unit = kUnitMac;
  bad_src.src = 3;
  Fields circ_indexed;
  circ_indexed.unit = kUnitLsu;
  circ_indexed.amode = kIndexed;
  circ_indexed.circ = true;
  Fields element_load;
  element_load.unit = kUnitLsu;
  element_load.src = kSrcElement;
  auto with_src = [](Command command, uint32_t src) {
    command.instr = (command.instr & ~(uint64_t{3} << 28)) | uint64_t{src} << 28;
    return command;
  };
  auto word = [](uint32_t unit, uint32_t func, uint32_t log2n, uint32_t imm) {
    Fields f;
    f.unit = unit;
    f.func = func;
    f.log2n = log2n;
    f.imm = imm;
    return command(f);
  };
  Fields mac_amode;
  mac_amode.unit = kUnitMac;
  mac_amode.func = kVadd;
  mac_amode.amode = 3;
  std::vector<Case> cases = {
      {{with_src(vabs(1, 1), kSrcElement), ret(1)}, kErrorUndefined, {1}, "VABS with SRC 2"},
      {{with_src(vrdacc(1, 0), kSrcElement), ret(1)}, kErrorUndefined, {1},
       "VRDACC with SRC 2"},
      {{with_src(nop(), kSrcElement), ret(1)}, kErrorUndefined, {1}, "NOP with SRC 2"},
      {{with_src(word(kUnitFma, 11, 0, 0), kSrcElement), ret(1)}, kErrorUndefined, {1},
       "VFABS with SRC 2"},
      {{with_src(word(kUnitRot, 1, 0, 0), kSrcElement), ret(1)}, kErrorUndefined, {1},
       "VROTA with SRC 2"},
      {{with_src(word(kUnitPerm, 1, 0, 0), kSrcElement), ret(1)}, kErrorUndefined, {1},
       "VSLDN with SRC 2"},
      {{with_src(word(kUnitRot, 1, 0, 0), 3), ret(1)}, kErrorUndefined, {1}, "rotator SRC 3"},
      {{command(mac_amode), ret(1)}, kErrorUndefined, {1}, "MAC with AMODE 3"},
      {{word(kUnitRot, 0, 0, 0), ret(1)}, kErrorUndefined, {1}, "VROTK LOG2N 0"},
      {{word(kUnitRot, 0, 13, 0), ret(1)}, kErrorUndefined, {1}, "VROTK LOG2N 13"},
      {{word(kUnitPerm, 7, 0, 6), ret(1)}, kErrorUndefined, {1}, "VBFLY IMM 6"},
      {{loop(0, 6), word(kUnitRot, 0, 1, 0), word(kUnitRot, 0, 12, 0), word(kUnitRot, 1, 0, 0),
        word(kUnitPerm, 7, 0, 5), with_src(word(kUnitFma, 0, 0, 0), kSrcElement),
        with_src(vrdacc(1, 0), kSrcScalar), ret(1)},
       0, {1}, "legal edges"},
      {{loop(2, 4), loop(2, 3), loop(2, 2), loop(2, 65), ret(1), ret(2)}, kErrorUndefined,
       {1, 1, 1, 1, 1, 1, 1, 1, 2}, "undefined before nesting"},
      {{loop(2, 4), loop(2, 3), loop(2, 2), loop(2, 5), ret(1), ret(2)}, kErrorNesting,
       {1, 1, 1, 1, 1, 1, 1, 1, 2}, "nesting before overlap"},
      {{setvl(0), ret(1)}, kErrorUndefined, {1}, "setvl 0"},
      {{setvl(65), ret(1)}, kErrorUndefined, {1}, "setvl 65"},
      {{loop(2, 0), ret(1)}, kErrorUndefined, {1}, "loop body 0"},
      {{loop(2, 65), ret(1)}, kErrorUndefined, {1}, "loop body 65"},
      {{command(bad_src), ret(1)}, kErrorUndefined, {1}, "src 3"},
      {{command(circ_indexed), ret(1)}, kErrorUndefined, {1}, "circular indexed"},
      {{command(element_load), ret(1)}, kErrorUndefined, {1}, "element operand on a load"},
      {{loop(2, 3), ret(1), Command{uint64_t{6} << 61, 0, 0}, ret(2)},
       kErrorUndefined, {1, 2, 1, 2}, "body keeps its length"},
      {{loop(2, 4), loop(2, 3), loop(2, 2), loop(2, 1), ret(1)},
       kErrorNesting, {1, 1, 1, 1, 1, 1, 1, 1}, "fourth level"},
      {{loop(2, 2), ret(1), loop(2, 2), ret(2), ret(3)}, kErrorOverlap, {1, 1, 2, 3},
       "overlap"},
  };
  {
    std::vector<Command> body_case = {loop(1, 64)};
    for (int i = 0; i < 63; ++i) body_case.push_back(nop());
    body_case.back() = loop(2, 2);
    body_case.push_back(ret(1));
    body_case.push_back(ret(2));
    cases.push_back({body_case, kErrorBody, {1, 2}, "body past 64"});
  }
  for (const auto& c : cases) {
    Model model;
    auto results = run(model, c.commands);
    tally.check_eq(model.error_bits(), c.error, std::string(c.name) + " error bits");
    check_results(results, c.results, c.name);
  }
}

// Last store of the second copy: element e of the sixth load times 0.25 and taps 40 and 44
void test_kernel_twice(const Program& program) {
  Model model;
  load_image(model, program);
  std::vector<uint32_t> loaded(64);
  std::vector<uint32_t> taps(64);
  for (int i = 0; i < 64; ++i) {
    loaded[i] = model.tcm(0xb000 / 4 + 5 * 64 + i);
    taps[i] = model.vreg(12, i);
  }
  run(model, program.commands);
  for (int e : {0, 5, 63}) {
    const __int128 acc = product(loaded[e], 0x20000000) + product(loaded[e], taps[40]) +
                         product(loaded[e], taps[44]);
    tally.check_eq(model.tcm(0xcb00 / 4 + e), q31_readout(acc),
                   "kernel_twice last store element " + std::to_string(e));
  }
}

// The VL 8 MAC touches group 0 of v3 and, through accumulator 1, group 1 of accumulator 0
void test_setvl_in_flight(const Program& program) {
  Model model;
  load_image(model, program);
  std::vector<uint32_t> a(64), b(64), v4(64), words(64);
  for (int i = 0; i < 64; ++i) {
    a[i] = model.vreg(1, i);
    b[i] = model.vreg(2, i);
    v4[i] = model.vreg(4, i);
    words[i] = model.tcm(0xd000 / 4 + i);
  }
  run(model, program.commands);
  for (int i = 0; i < 64; ++i) {
    __int128 acc = product(a[i], b[i]);
    uint32_t v3 = q31_readout(acc);
    if (i < 8) {
      acc += product(v3, a[i]);
      v3 = q31_readout(acc);
    }
    if (i >= 8 && i < 16) acc += product(a[i - 8], 0x40000000);
    uint32_t expected_v4 = v4[i];
    if (i < 8) expected_v4 = q31_readout(product(a[i + 8], b[i + 8]) + product(a[i], 0x40000000));
    const std::string at = " element " + std::to_string(i);
    tally.check_eq(model.vreg(3, i), v3, "setvl_in_flight v3" + at);
    tally.check_eq(model.vreg(4, i), expected_v4, "setvl_in_flight v4" + at);
    tally.check_eq(model.vreg(5, i), q31_readout(acc), "setvl_in_flight v5" + at);
    tally.check_eq(model.tcm_defined(0xd200 / 4 + i), i < 8, "setvl_in_flight short store" + at);
    if (i < 8) tally.check_eq(model.tcm(0xd200 / 4 + i), words[i], "setvl_in_flight stored" + at);
  }
}

// Each store replayed element by element in order, so the later element is left
void test_store_same_word(const Program& program) {
  Model model;
  run_program(model, program);
  std::vector<uint32_t> v1(64);
  for (int i = 0; i < 64; ++i) v1[i] = model.vreg(1, i);

  tally.check_eq(model.tcm(0xe000 / 4), v1[15], "stride 0 keeps element 15");
  tally.check_eq(model.vreg(2, 7), v1[15], "load after the stride 0 store");
  tally.check_eq(model.tcm(0xe300 / 4), v1[63], "stride 0 at VL 64 keeps element 63");

  std::vector<uint32_t> forward(8), backward(8), indexed(7), full(8);
  for (int i = 0; i < 16; ++i) {
    forward[(4 + i) % 8] = v1[i];
    backward[((1 - i) % 8 + 8) % 8] = v1[i];
    indexed[(i * 5) % 7] = v1[i];
  }
  for (int i = 0; i < 64; ++i) full[(7 + i) % 8] = v1[i];
  for (int w = 0; w < 8; ++w) {
    const std::string at = " word " + std::to_string(w);
    tally.check_eq(model.tcm(0xe100 / 4 + w), forward[w], "circular unit stride" + at);
    tally.check_eq(model.tcm(0xe180 / 4 + w), backward[w], "circular stride -4" + at);
    tally.check_eq(model.tcm(0xe400 / 4 + w), full[w], "circular at VL 64" + at);
    if (w < 7) tally.check_eq(model.tcm(0xe200 / 4 + w), indexed[w], "indexed" + at);
    tally.check_eq(model.vreg(3, w), full[(7 + w) % 8], "circular load back" + at);
  }
  tally.check(!model.trapped(), "store_same_word runs");
}

// Directed programs with results that follow from the loop rules alone
void test_directed() {
  const std::vector<Program> programs = directed_programs();
  const size_t named = sizeof(kDirectedPrograms) / sizeof(kDirectedPrograms[0]);
  tally.check_eq(programs.size(), named, "directed program count");
  for (size_t i = 0; i < programs.size() && i < named; ++i) {
    tally.check(programs[i].name == kDirectedPrograms[i],
                "directed program name " + programs[i].name);
  }

  for (const Program& program : programs) {
    tally.check_eq(result_rule_break(program.commands, kResultSlots), program.commands.size(),
                   program.name + " keeps the result-slot rule");
    Model model;
    auto results = run_program(model, program);
    tally.check(!model.trapped(), program.name + " runs to the end");
    if (program.name == "loops_two_levels") {
      check_results(results, {0xa0, 1, 2, 3, 2, 3, 1, 2, 3, 2, 3, 0xe0}, program.name);
    }
    if (program.name == "loops_three_levels") {
      std::vector<uint32_t> expected;
      for (int a = 0; a < 2; ++a) {
        expected.push_back(1);
        expected.push_back(2);
        expected.push_back(2);
      }
      expected.push_back(2 * 2 * 3 * (1 + 2));
      expected.push_back(0xe0);
      check_results(results, expected, program.name);
    }
    if (program.name == "loop_counts") check_results(results, {3, 65535, 6, 6, 9}, program.name);
    if (program.name == "readout_shift_q31" || program.name == "readout_shift_q15") {
      tally.check_eq(model.error_bits(), 0, program.name + " has no rejection");
    }
    if (program.name == "readout_shift_rejected") {
      tally.check_eq(model.error_bits(), kErrorUndefined, program.name + " error bits");
      tally.check_eq(model.flag_bits(), 0, program.name + " flags");
      check_results(results, {4, 8, 12, 0x44}, program.name);
      int kept = 0;
      int targets = 0;
      for (const VregInit& init : program.vreg_init) {
        if (init.reg < 8 || init.reg > 15) continue;
        ++targets;
        kept += model.vreg(static_cast<int>(init.reg), static_cast<int>(init.elem)) == init.value;
      }
      tally.check_eq(kept, 8 * kElems, program.name + " leaves v8 to v15");
      tally.check_eq(targets, 8 * kElems, program.name + " initializes v8 to v15");
    }
    if (program.name == "loop_body_64") {
      check_results(results, {63, 126, 189, 189 + 248, 189 + 2 * 248, 189 + 3 * 248,
                              189 + 4 * 248},
                    program.name);
    }
    if (program.name == "rejected_commands") {
      tally.check_eq(model.error_bits(),
                     kErrorUndefined | kErrorNesting | kErrorBody | kErrorOverlap,
                     "every error bit");
      std::vector<uint32_t> expected = {1, 2, 1, 2, 1, 2, 3, 4, 5};
      for (int i = 0; i < 4; ++i) {
        expected.push_back(6);
        expected.push_back(7);
      }
      for (uint32_t value : {8u, 9u, 8u, 9u, 10u, 11u, 12u, 13u, 15u}) expected.push_back(value);
      check_results(results, expected, program.name);
      tally.check_eq(model.mode() & 0x7f, 8, "SETVL ignores S0 above bit 6");
    }
    if (program.name == "postmod_commit") {
      check_results(results, {0x2008, 0x2010, 0x20f0, 0x20f0, 0x20f0, 0x4},
                    program.name);
    }
    if (program.name == "mac_element_postmod") {
      check_results(results, {0x9f, 0x7e, 0x77}, program.name);
    }
    if (program.name == "loop_rejected_in_body") {
      check_results(results, {4, 8, 12, 16, 20, 0xd}, program.name);
      tally.check_eq(model.error_bits(), kErrorUndefined, program.name + " error");
      tally.check_eq(model.commits(), 18, program.name + " commits");
    }
    if (program.name == "kernel_twice") {
      check_results(results, {0xb0, 0xb600, 0xcc00}, program.name);
      tally.check_eq(model.commits(), 5 + 2 * 22 + 3, program.name + " commits");
    }
  }

  test_kernel_twice(find_program(programs, "kernel_twice"));
  test_setvl_in_flight(find_program(programs, "setvl_in_flight"));
  test_store_same_word(find_program(programs, "store_same_word"));
}

// Readouts with a negative SHIFT in the random programs, by kind (VMUL, VRDACC, MAC form with
// WB), rounding (0 to 3, 4 from MODE) and saturation (0, 1, 2 from MODE)
struct ShiftDraws {
  int negative[3][5][3] = {};
  int lowest = 0;
  int highest = 0;

  void add(const Program& program) {
    for (const Command& command : program.commands) {
      const uint64_t word = command.instr;
      const uint32_t func = (word >> 56) & 31;
      const bool wb = (word >> 21) & 1;
      if (((word >> 61) & 7) != kUnitMac) continue;
      const int kind = func == kVmul ? 0 : (func == kVrdacc ? 1 : 2);
      if (kind == 2 && !(wb && func >= kVmac && func <= kVmsur)) continue;
      const int shift = static_cast<int>((word >> 15) & 63) - ((word >> 20) & 1 ? 64 : 0);
      const int fraction = (word >> 14) & 1 ? 15 : 31;
      const int rnd = (word >> 27) & 1 ? static_cast<int>((word >> 25) & 3) : 4;
      const int sat = (word >> 24) & 1 ? static_cast<int>((word >> 23) & 1) : 2;
      if (shift < 0) ++negative[kind][rnd][sat];
      lowest += fraction + shift == 0;
      highest += shift == 31;
    }
  }

  void check_all(const std::string& what) const {
    const char* kinds[] = {"VMUL", "VRDACC", "WB"};
    for (int kind = 0; kind < 3; ++kind) {
      for (int rnd = 0; rnd < 5; ++rnd) {
        for (int sat = 0; sat < 3; ++sat) {
          tally.check(negative[kind][rnd][sat] > 0,
                      what + " draws a negative SHIFT on " + kinds[kind] + " with rnd " +
                    std::to_string(rnd) + " and sat " + std::to_string(sat));
        }
      }
    }
    tally.check(lowest > 0 && highest > 0, what + " draws readouts at n = 0 and SHIFT 31");
  }
};

void test_random() {
  ShiftDraws draws;
  for (uint32_t seed = 1; seed <= 120; ++seed) {
    const Program first = random_program(seed, 300);
    const Program second = random_program(seed, 300);
    draws.add(first);
    tally.check_eq(first.commands.size(), second.commands.size(), "random is repeatable");
    tally.check_eq(result_rule_break(first.commands, kResultSlots), first.commands.size(),
                   first.name + " keeps the result-slot rule");
    Model model;
    run_program(model, first);
    tally.check(!model.trapped(), "random seed " + std::to_string(seed) + " stays legal");
    tally.check_eq(model.error_bits(), 0,
                   "random seed " + std::to_string(seed) + " has no rejection");
    tally.check(model.commits() >= first.commands.size(), "random commits");
  }
  draws.check_all("random_program");
}

// The FIR against a direct double computation, with its data written for the SNR script
void test_fir(const std::string& folder) {
  const FirData data = fir_data(1);
  const Program program = fir_q31(data);
  Model model;
  run_program(model, program);
  tally.check(!model.trapped(), "fir runs");

  double worst = 0;
  for (int n = 0; n < kFirSamples; ++n) {
    for (int channel = 0; channel < kFirChannels; ++channel) {
      double sum = 0;
      for (int k = 0; k < kFirTaps; ++k) {
        const int m = n - k;
        const int32_t x = m >= 0 ? data.input[m * kFirChannels + channel]
                                 : data.history[(m + kFirTaps) * kFirChannels + channel];
        sum += static_cast<double>(data.taps[k]) * x;
      }
      const double expected = sum / 2147483648.0;
      const double got = static_cast<int32_t>(model.tcm(fir_output_word(n, channel)));
      worst = std::max(worst, std::fabs(got - expected));
    }
  }
  std::printf("fir: worst error %.4f LSB\n", worst);
  tally.check(worst <= 0.5 + 1e-6, "fir within half an LSB of the double sum");
  tally.check_eq(model.commits(), 8 + 1 + 64 * (8 + 256 * 2), "fir commit count");

  write_fir_files(folder, data, [&model](uint32_t word) { return model.tcm(word); });
}

// Trap points, records and resume, worked by hand from the specification's "Traps"
void test_traps() {
  // A region fault at element 13 of a store: elements 0 to 12 land, no post-modify yet
  {
    Model model;
    for (int i = 0; i < 64; ++i) model.set_vreg(1, i, 0x100 + i);
    for (uint32_t word = 0x400; word < 0x440; ++word) model.set_tcm(word, 0xdead0000 | word);
    model.set_region(2, Region{0x1000 + 4 * 13, 0x1000 + 4 * 14, true, false, true});
    const std::vector<Command> program = {seta(0, 0x1000), vst(1, 0, kUnitStride, false, true, 8),
                                          ret(7)};
    for (const Command& command : program) model.push(command);
    Committed state;
    tally.check(model.commit(state), "seta commits");
    tally.check(!model.commit(state) && model.trapped(), "store traps");
    const TrapRecord& record = model.trap_record();
    tally.check_eq(record.cause, kCauseProtection, "region cause");
    tally.check_eq(record.element, 13, "region element");
    tally.check_eq(record.detail, kFaultRegion, "region detail");
    tally.check_eq(record.point.slot, 1, "slot of the store");
    tally.check_eq(record.point.from_buffer, 0, "store from the FIFO");
    tally.check_eq(record.state.areg[0].addr, 0x1000, "committed A0 before the store");
    tally.check_eq(model.tcm(0x400 + 12), 0x10c, "element 12 stored");
    tally.check_eq(model.tcm(0x400 + 13), 0xdead040d, "element 13 not stored");
    tally.check(!model.commit(state), "no commit while trapped");

    // The protection is checked again on resume
    model.resume();
    tally.check(!model.commit(state) && model.trapped(), "region still closed traps again");
    tally.check_eq(model.trap_record().element, 13, "same element");
    model.set_region(2, Region{});
    model.resume();
    tally.check(model.commit(state), "store commits once the region is open");
    tally.check_eq(model.tcm(0x400 + 63), 0x13f, "element 63 stored");
    tally.check_eq(model.areg(0).addr, 0x1008, "post-modify at commit");
    tally.check_eq(model.traps(), 2, "two traps");
  }

  // A watchpoint at element 16, then an interrupt at the same element before it completes:
  // the taken flag stays and the watchpoint does not trap again
  {
    Model model;
    model.set_watchpoint(0, Watchpoint{0x2000 + 4 * 16, 0xfffffffc, true, true, false});
    const std::vector<Command> program = {seta(0, 0x2000), vld(2, 0), vld(3, 0)};
    for (const Command& command : program) model.push(command);
    Committed state;
    tally.check(model.commit(state), "seta commits");
    tally.check(!model.commit(state), "load stops at the watchpoint");
    tally.check_eq(model.trap_record().cause, kCauseWatchpoint, "watch cause");
    tally.check_eq(model.trap_record().element, 16, "watch element");
    tally.check(model.trap_record().watch_taken, "WATCH_TAKEN set");
    model.resume();
    std::string reason;
    tally.check(model.interrupt(kCauseInterrupt, 16, reason), "interrupt at the resume element");
    tally.check(model.trap_record().watch_taken, "WATCH_TAKEN kept through the interrupt");
    model.resume();
    tally.check(model.commit(state), "first load completes past the suppressed watchpoint");
    tally.check(!model.commit(state), "second load traps at the watchpoint again");
    tally.check_eq(model.trap_record().element, 16, "second load at element 16");
    tally.check_eq(model.trap_record().cause, kCauseWatchpoint, "second load watch cause");
    tally.check_eq(model.trap_record().point.slot, 2, "slot of the second load");
    model.resume();
    tally.check(model.commit(state), "second load completes");
    tally.check_eq(model.traps(), 3, "watch, interrupt, watch");
  }

  // Legal interrupt points
  {
    Model model;
    const std::vector<Command> program = {vmul(1, 2, 3, kSrcVector), seta(0, 0x3000),
                                          vld(4, 0)};
    for (const Command& command : program) model.push(command);
    std::string reason;
    tally.check(!model.interrupt(kCauseInterrupt, 8, reason), "no point inside a cleared MAC");
    tally.check(model.interrupt(kCauseHalt, 0, reason), "halt before the MAC");
    tally.check_eq(model.trap_record().point.slot, 0, "halt slot");
    model.resume();
    Committed state;
    tally.check(model.commit(state) && model.commit(state), "MAC and seta commit");
    tally.check(!model.interrupt(kCauseInterrupt, 3, reason), "no point inside a group");
    tally.check(!model.interrupt(kCauseInterrupt, 64, reason), "no point past the last group");
    tally.check(model.interrupt(kCauseInterrupt, 24, reason), "load at group 3");
    model.resume();
    tally.check(!model.interrupt(kCauseInterrupt, 16, reason), "never below the resume element");
    tally.check(model.commit(state), "load completes");
    tally.check(model.interrupt(kCauseInterrupt, 0, reason), "point at a command not sent yet");
    tally.check(!model.trap_record().point.arrived, "not arrived");
    tally.check_eq(model.trap_record().point.slot, 3, "slot of the next command");
  }

  // A trap in the second pass of a body comes from the loop buffer, and the slot is the oldest
  // command not yet committed
  {
    Model model;
    model.set_watchpoint(1, Watchpoint{0x4000 + 256, 0xfffffffc, true, true, false});
    const std::vector<Command> program = {setvl(8), seta(0, 0x4000), loop(3, 2),
                                          vld(1, 0, kUnitStride, false, true, 256), adda(1, 4),
                                          ret(9)};
    for (const Command& command : program) model.push(command);
    Committed state;
    int commits = 0;
    while (model.commit(state)) ++commits;
    tally.check_eq(commits, 5, "commits before the trap");
    const TrapRecord& record = model.trap_record();
    tally.check_eq(record.point.position, 0, "position of the load");
    tally.check(record.point.from_buffer, "second pass from the buffer");
    tally.check_eq(record.point.slot, 5, "oldest uncommitted command");
    tally.check_eq(record.state.loop[0].remaining, 2, "LOOP0 remaining before the load");
    tally.check_eq(record.state.fill, 2, "FILL after the first pass");

    // ABORT drops the rest and the loop state
    model.abort(program.size());
    tally.check(!model.trapped(), "abort leaves the trap");
    tally.check(!model.commit(state), "nothing left after the abort");
    tally.check_eq(model.areg(0).addr, 0x4100, "A0 keeps its committed value");
    model.push(ret(10));
    tally.check(model.commit(state), "commands after the abort run");
    Point point;
    tally.check(!model.next_point(point), "nothing queued");
    tally.check_eq(point.slot, 7, "slots count on across the abort");
  }

  // A watchpoint on the load that ends both bodies. The second inner pass traps after the load
  // has committed once, so the fill is over and FILL holds the body length.
  {
    Model model;
    model.set_watchpoint(0, Watchpoint{0x6000, 0xffffffff, true, true, false});
    const std::vector<Command> program = {setvl(8), loop(2, 4), seta(1, 0x6000), loop(3, 2),
                                          valu(kVadd, 3, 4, 5, kSrcVector), vld(7, 1)};
    for (const Command& command : program) model.push(command);
    Committed state;
    std::vector<uint32_t> fills;
    for (int guard = 0; guard < 100; ++guard) {
      if (model.commit(state)) continue;
      if (!model.trapped()) break;
      const Committed& stopped = model.trap_record().state;
      fills.push_back(uint32_t{stopped.filling} << 8 | stopped.fill);
      tally.check_eq(model.trap_record().point.position, 3, "load position at a trap");
      model.resume();
    }
    const std::vector<uint32_t> expected = {0x103, 0x004, 0x004, 0x004, 0x004, 0x004};
    tally.check_eq(fills.size(), expected.size(), "one trap per load");
    for (size_t i = 0; i < fills.size() && i < expected.size(); ++i) {
      tally.check_eq(fills[i], expected[i], "FILL at trap " + std::to_string(i));
    }
  }

  // ABORT while a body has not all arrived: the discarded body leaves decode nothing, so the
  // next LOOP opens an outermost body
  {
    Model model;
    const std::vector<Command> open = {setvl(8), loop(2, 6), valu(kVadd, 1, 10, 11, kSrcVector)};
    for (const Command& command : open) model.push(command);
    Committed state;
    while (model.commit(state)) {
    }
    model.abort(open.size());
    std::vector<Command> after = {setvl(8), loop(3, 6)};
    for (uint32_t value = 1; value <= 7; ++value) after.push_back(ret(value));
    const std::vector<uint32_t> results = run(model, after);
    tally.check_eq(model.error_bits(), 0, "no rejection after the abort");
    tally.check_eq(results.size(), 19, "body of six runs three times");
  }

  // Random programs under random regions, watchpoints and interrupt points end with the image
  // of the run without traps
  for (uint32_t seed = 1; seed <= 12; ++seed) {
    const Program program = random_program(seed + 500, 200);
    Model plain;
    Model trapped;
    load_image(plain, program);
    load_image(trapped, program);
    std::mt19937 random(seed);
    for (int index = 0; index < kRegions; ++index) {
      const uint32_t base = 0x5000 + 4 * (random() % 0x1800);
      trapped.set_region(index, Region{base, base + 4 * (1 + random() % 32), true,
                                       random() % 2 == 0, random() % 2 == 0});
    }
    for (int index = 0; index < kWatchpoints; ++index) {
      trapped.set_watchpoint(index, Watchpoint{0x5000 + 4 * (random() % 0x1800), 0xffffffc0u,
                                               true, true, true});
    }
    run(plain, program.commands);

    for (const Command& command : program.commands) trapped.push(command);
    Committed state;
    int guard = 0;
    while (guard++ < 100000) {
      if (random() % 50 == 0) {
        Point point;
        if (trapped.next_point(point)) {
          const uint32_t element = point.may_trap && point.elements > 8
                                       ? 8 * (random() % ((point.elements + 7) / 8))
                                       : point.resume;
          std::string reason;
          if (!trapped.interrupt(kCauseInterrupt, std::max(element, point.resume), reason) &&
              !trapped.trapped()) {
            continue;
          }
        }
      }
      if (trapped.trapped()) {
        if (trapped.trap_record().cause == kCauseProtection) {
          for (int index = 0; index < kRegions; ++index) trapped.set_region(index, Region{});
        }
        trapped.resume();
        continue;
      }
      if (!trapped.commit(state) && !trapped.trapped()) break;
    }
    const std::string name = "trapped random " + std::to_string(seed + 500);
    tally.check(trapped.traps() > 0, name + " has traps");
    tally.check_eq(trapped.commits(), plain.commits(), name + " commits");
    bool same = true;
    for (uint32_t word = 0; word < kTcmWords; ++word) {
      same = same && plain.tcm(word) == trapped.tcm(word);
    }
    for (int reg = 0; reg < kRegs; ++reg) {
      for (int elem = 0; elem < kElems; ++elem) {
        same = same && plain.vreg(reg, elem) == trapped.vreg(reg, elem);
      }
    }
    for (int vec = 0; vec < 8; ++vec) {
      for (int elem = 0; elem < kLanes; ++elem) {
        uint64_t low[2];
        uint16_t high[2];
        plain.accumulator(vec, elem, low[0], high[0]);
        trapped.accumulator(vec, elem, low[1], high[1]);
        same = same && low[0] == low[1] && high[0] == high[1];
      }
    }
    tally.check(same, name + " image equals the run without traps");
  }
}

// MODE.VL written while trapped: the resumed instruction runs elements e to VL-1 of the new VL,
// and none when e is at or above it
void test_resume_lowered_vl() {
  constexpr uint32_t kOne = 0x3f800000;
  constexpr uint32_t kThree = 0x40400000;
  constexpr uint32_t kLargest = 0x7f7fffff;
  constexpr uint32_t kInfinity = 0x7f800000;
  constexpr uint32_t kSeed = 0xa5a50000;
  struct Case {
    uint32_t element;
    uint32_t vl;
  };
  for (const Case& c : {Case{42, 41}, Case{21, 17}, Case{42, 42}, Case{42, 45}}) {
    const std::string name =
        "VFMUL at " + std::to_string(c.element) + ", VL " + std::to_string(c.vl);
    Model model;
    for (uint32_t i = 0; i < 64; ++i) {
      model.set_tcm(0x1800 + i, i == c.element ? kLargest : kOne);
      model.set_vreg(7, static_cast<int>(i), kSeed | i);
    }
    const std::vector<Command> program = {
        setvl(64), seta(0, 0x6000), vld(6, 0),
        setmode(mode_bits(kHalfEven, true, 0, false, true)),
        vfp(kVfmul, 7, 6, 0, 0, kSrcScalar, kThree), ret(0x5eed0041)};
    for (const Command& command : program) model.push(command);
    Committed state;
    while (model.commit(state)) {
    }
    tally.check(model.trapped(), name + " traps");
    tally.check_eq(model.trap_record().cause, kCauseBinary32, name + " cause");
    tally.check_eq(model.trap_record().element, c.element, name + " element");

    model.set_mode(c.vl);
    model.resume();
    tally.check(model.commit(state), name + " commits after the resume");
    tally.check(model.commit(state) && !model.trapped(), name + " RET commits");
    uint32_t value = 0;
    tally.check(model.pop_result(value) && value == 0x5eed0041, name + " RET returns");
    for (uint32_t i = 0; i < 64; ++i) {
      uint32_t expected = kSeed | i;
      if (i < c.element) expected = kThree;
      if (i == c.element && i < c.vl) expected = kInfinity;
      if (i > c.element && i < c.vl) expected = kThree;
      tally.check_eq(model.vreg(7, static_cast<int>(i)), expected,
                     name + " v7[" + std::to_string(i) + "]");
    }
    const uint32_t flags = c.element < c.vl ? kFlagOverflow | kFlagInexact : 0;
    tally.check_eq(model.flag_bits(), flags, name + " FLAGS");
  }

  // A store stopped by a watchpoint at element 42, with the watchpoint disabled while trapped
  for (uint32_t vl : {41u, 45u}) {
    const std::string name = "VST at 42, VL " + std::to_string(vl);
    Model model;
    for (uint32_t i = 0; i < 64; ++i) {
      model.set_vreg(5, static_cast<int>(i), 0x500 + i);
      model.set_tcm(0x1c00 + i, kSeed | i);
    }
    model.set_watchpoint(0, Watchpoint{0x7000 + 4 * 42, 0xfffffffc, true, false, true});
    for (const Command& command : {setvl(64), seta(1, 0x7000), vst(5, 1), ret(0x5eed0042)}) {
      model.push(command);
    }
    Committed state;
    while (model.commit(state)) {
    }
    tally.check_eq(model.trap_record().cause, kCauseWatchpoint, name + " cause");
    tally.check_eq(model.trap_record().element, 42, name + " element");
    model.set_mode(vl);
    model.set_watchpoint(0, Watchpoint{});
    model.resume();
    tally.check(model.commit(state) && model.commit(state), name + " store and RET commit");
    for (uint32_t i = 0; i < 64; ++i) {
      const uint32_t expected = i < 42 || i < vl ? 0x500 + i : kSeed | i;
      tally.check_eq(model.tcm(0x1c00 + i), expected, name + " word " + std::to_string(i));
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  const std::string folder = argc > 1 ? argv[1] : ".";
  test_rounding();
  test_saturation();
  test_accumulators();
  test_functions();
  test_product_shift();
  test_signed_shift();
  test_shift_rejections();
  test_element_operand();
  test_element_postmod();
  test_memory();
  test_control();
  test_loop_sequence();
  test_loop_state();
  test_rejections();
  test_directed();
  test_random();
  test_traps();
  test_resume_lowered_vl();
  test_fir(folder);
  test_binary32(folder, tally.checks, tally.failures);
  tally.failures += test_permute();
  tally.failures += test_rotator(folder);
  tally.failures += test_biquad_eq(folder);
  std::printf("%d checks, %d failures\n", tally.checks, tally.failures);
  if (tally.failures) return 1;
  std::printf("TEST PASSED\n");
  return 0;
}
