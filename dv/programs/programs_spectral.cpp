// FFT and polar programs on the rotator and the permute unit
#include "programs_spectral.h"

#include <cmath>
#include <fstream>
#include <random>

#include "nvp_asm.h"
#include "nvp_asm_vector.h"

namespace nvp {

namespace {

constexpr uint32_t kVectorBytes = kElems * 4;
constexpr uint32_t kMinusOne = 0x80000000u;

uint32_t reverse_bits(uint32_t value, int width) {
  uint32_t result = 0;
  for (int bit = 0; bit < width; ++bit) result |= ((value >> bit) & 1) << (width - 1 - bit);
  return result;
}

// Registers of the FFT
constexpr uint32_t kPointRe = 0;     // v0, v1: the two real vectors of a butterfly pair
constexpr uint32_t kPointIm = 2;     // v2, v3: their imaginary parts
constexpr uint32_t kSplitRe = 4;     // v4, v5: VBFLY output, upper inputs then lower inputs
constexpr uint32_t kSplitIm = 6;     // v6, v7
constexpr uint32_t kRotated = 8;     // v8, v9: lower input times the twiddle
constexpr uint32_t kSumRe = 10;      // v10, v11: (a + wb) / 2 and (a - wb) / 2
constexpr uint32_t kSumIm = 12;      // v12, v13
constexpr uint32_t kIndex = 14;      // twiddle index of a cross-vector stage
constexpr uint32_t kStageIndex = 20; // v20 to v25: twiddle index of in-vector stage s
constexpr uint32_t kIota = 30;
constexpr uint32_t kReverse = 31;

// The scaled butterfly. SHIFT 1 halves, and SHIFT 2 at the stage before the first
// non-trivial twiddle gives the extra halving. With b = -1 the product is -a * 2^31, so
// VMSUR gives (c + a) * 2^31 and VMACR (c - a) * 2^31, both exact before one rounding.
void butterfly(std::vector<Command>& c, uint32_t upper_re, uint32_t upper_im, uint32_t shift) {
  MacOptions o;
  o.rnd = kHalfEven;
  o.sat = 1;
  o.wb = true;
  o.shift = shift;
  c.push_back(vmsur(kSumRe, kRotated, 0, upper_re, 0, kSrcScalar, kMinusOne, o));
  c.push_back(vmacr(kSumRe + 1, kRotated, 0, upper_re, 1, kSrcScalar, kMinusOne, o));
  c.push_back(vmsur(kSumIm, kRotated + 1, 0, upper_im, 2, kSrcScalar, kMinusOne, o));
  c.push_back(vmacr(kSumIm + 1, kRotated + 1, 0, upper_im, 3, kSrcScalar, kMinusOne, o));
}

void load(std::vector<Command>& c, uint32_t reg, uint32_t address) {
  c.push_back(seta(0, address));
  c.push_back(vld(reg, 0));
}

void store(std::vector<Command>& c, uint32_t reg, uint32_t address) {
  c.push_back(seta(1, address));
  c.push_back(vst(reg, 1));
}

}  // namespace

FftData fft_data(int log2n, uint32_t seed) {
  FftData data;
  data.name = "fft" + std::to_string(1 << log2n) + "_seed" + std::to_string(seed);
  data.log2n = log2n;
  std::mt19937 random(seed * 1000 + static_cast<uint32_t>(log2n));
  for (int n = 0; n < (1 << log2n); ++n) {
    data.re.push_back(static_cast<int32_t>(random()));
    data.im.push_back(static_cast<int32_t>(random()));
  }
  return data;
}

FftData fft_headroom(int log2n) {
  FftData data;
  data.name = "fft" + std::to_string(1 << log2n) + "_headroom";
  data.log2n = log2n;
  const int32_t point = static_cast<int32_t>(std::lround(0.9 * 2147483648.0));
  for (int n = 0; n < (1 << log2n); ++n) {
    const int32_t value = n < (1 << (log2n - 1)) ? point : -point;
    data.re.push_back(value);
    data.im.push_back(value);
  }
  return data;
}

// Input in natural order at kFftInputRe/Im, output in natural order at kFftOutputRe/Im.
// Vector j of the bit-reversed sequence is an indexed load: bit-reversing n = 64j + p puts
// reverse(p) above reverse(j), so the index vector is fixed and the base moves with j.
// Stages 0 to 5 pair elements inside a vector and run in registers on two vectors at a
// time, through VBFLY and back. Later stages pair whole vectors through the TCM.
Program fft_q31(const FftData& data) {
  Program p;
  p.name = data.name;
  const int log2n = data.log2n;
  const uint32_t points = 1u << log2n;
  const uint32_t vectors = points / kElems;
  const int vector_bits = log2n - 6;

  for (uint32_t n = 0; n < points; ++n) {
    p.tcm_init.push_back({kFftInputRe / 4 + n, static_cast<uint32_t>(data.re[n])});
    p.tcm_init.push_back({kFftInputIm / 4 + n, static_cast<uint32_t>(data.im[n])});
  }
  for (uint32_t i = 0; i < kElems; ++i) {
    p.tcm_init.push_back({kFftTables / 4 + i, i});
    p.tcm_init.push_back(
        {kFftTables / 4 + kElems + i, 4 * vectors * reverse_bits(i, 6)});
  }

  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(setmode(mode_bits(kHalfEven, true)));
  load(c, kIota, kFftTables);
  load(c, kReverse, kFftTables + kVectorBytes);
  for (uint32_t s = 0; s < 6; ++s) {
    c.push_back(valu(kVand, kStageIndex + s, kIota, 0, kSrcScalar, (1u << s) - 1));
  }

  // Stages 0 to 5, two vectors at a time
  const uint32_t extra_halving_stage = 1;
  for (uint32_t pair = 0; pair < vectors / 2; ++pair) {
    for (uint32_t half = 0; half < 2; ++half) {
      const uint32_t offset = 4 * reverse_bits(2 * pair + half, vector_bits);
      c.push_back(seta(0, kFftInputRe + offset));
      c.push_back(vld(kPointRe + half, 0, kIndexed, false, false, 0, 0, kReverse));
      c.push_back(seta(0, kFftInputIm + offset));
      c.push_back(vld(kPointIm + half, 0, kIndexed, false, false, 0, 0, kReverse));
    }
    for (uint32_t s = 0; s < 6; ++s) {
      c.push_back(vbfly(kSplitRe, kPointRe, kPointRe + 1, s));
      c.push_back(vbfly(kSplitIm, kPointIm, kPointIm + 1, s));
      c.push_back(vrotk(kRotated, kSplitRe + 1, kSplitIm + 1, kStageIndex + s, s + 1));
      butterfly(c, kSplitRe, kSplitIm, s == extra_halving_stage ? 2 : 1);
      c.push_back(vbfly(kPointRe, kSumRe, kSumRe + 1, s));
      c.push_back(vbfly(kPointIm, kSumIm, kSumIm + 1, s));
    }
    for (uint32_t half = 0; half < 2; ++half) {
      const uint32_t offset = (2 * pair + half) * kVectorBytes;
      store(c, kPointRe + half, kFftOutputRe + offset);
      store(c, kPointIm + half, kFftOutputIm + offset);
    }
  }

  // Stages 6 and up, vector a against vector a + span
  for (int s = 6; s < log2n; ++s) {
    const uint32_t span = 1u << (s - 6);
    for (uint32_t group = 0; group < vectors; group += 2 * span) {
      for (uint32_t t = 0; t < span; ++t) {
        const uint32_t upper = (group + t) * kVectorBytes;
        const uint32_t lower = (group + t + span) * kVectorBytes;
        load(c, kPointRe, kFftOutputRe + upper);
        load(c, kPointRe + 1, kFftOutputRe + lower);
        load(c, kPointIm, kFftOutputIm + upper);
        load(c, kPointIm + 1, kFftOutputIm + lower);
        c.push_back(valu(kVadd, kIndex, kIota, 0, kSrcScalar, kElems * t));
        c.push_back(vrotk(kRotated, kPointRe + 1, kPointIm + 1, kIndex, s + 1));
        butterfly(c, kPointRe, kPointIm, 1);
        store(c, kSumRe, kFftOutputRe + upper);
        store(c, kSumRe + 1, kFftOutputRe + lower);
        store(c, kSumIm, kFftOutputIm + upper);
        store(c, kSumIm + 1, kFftOutputIm + lower);
      }
    }
  }
  return p;
}

void write_fft_files(const std::string& folder, const FftData& data,
                     const std::function<uint32_t(uint32_t)>& read_word) {
  std::ofstream input(folder + "/" + data.name + "_input.txt");
  std::ofstream output(folder + "/" + data.name + "_output.txt");
  for (size_t n = 0; n < data.re.size(); ++n) {
    input << data.re[n] << " " << data.im[n] << "\n";
    output << static_cast<int32_t>(read_word(kFftOutputRe / 4 + n)) << " "
           << static_cast<int32_t>(read_word(kFftOutputIm / 4 + n)) << "\n";
  }
}

// Magnitudes spread evenly in dB from full scale down to about -150 dB, phases uniform
PolarData polar_data(uint32_t seed) {
  PolarData data;
  std::mt19937 random(seed);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const double pi = 3.14159265358979323846;
  for (int i = 0; i < kPolarVectors * kElems; ++i) {
    const double magnitude = std::pow(10.0, -7.5 * unit(random));
    const double phase = 2 * pi * unit(random);
    data.x.push_back(static_cast<int32_t>(std::lround(magnitude * std::cos(phase) * 2147483647.0)));
    data.y.push_back(static_cast<int32_t>(std::lround(magnitude * std::sin(phase) * 2147483647.0)));
  }
  return data;
}

// VMAGPH gives |z| / 2 and the phase, VLN the natural log of |z| / 2 with 25 fraction bits.
// dB = 20 log10(|z|) = (20 / ln 10) ln(|z| / 2) + 20 log10(2), and VMUL by the constant
// over 16 moves the 25 fraction bits of the log to the 21 of the dB value.
Program polar_db(const PolarData& data) {
  Program p;
  p.name = "polar_db";
  const uint32_t values = static_cast<uint32_t>(data.x.size());
  for (uint32_t i = 0; i < values; ++i) {
    p.tcm_init.push_back({kPolarInput / 4 + i, static_cast<uint32_t>(data.x[i])});
    p.tcm_init.push_back({kPolarInput / 4 + values + i, static_cast<uint32_t>(data.y[i])});
  }
  const double ln10 = std::log(10.0);
  const uint32_t scale = static_cast<uint32_t>(std::lround(20.0 / ln10 / 16.0 * 2147483648.0));
  const uint32_t offset = static_cast<uint32_t>(
      std::lround(20.0 * std::log10(2.0) * (1 << kPolarDbFraction)));
  MacOptions o;
  o.rnd = kHalfEven;
  o.sat = 1;

  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(seta(0, kPolarInput, false));
  c.push_back(seta(1, kPolarInput + values * 4));
  c.push_back(seta(2, kPolarOutput));
  c.push_back(loop(kPolarVectors, 10));
  c.push_back(vld(0, 0, kUnitStride, false, true, kVectorBytes));
  c.push_back(vld(1, 1, kUnitStride, false, true, kVectorBytes));
  c.push_back(rot(kVmagph, 2, 0, 1, 0));
  c.push_back(rot(kVln, 4, 2, 0, 0));
  c.push_back(vmul(5, 4, 0, kSrcScalar, scale, o));
  c.push_back(valu(kVadd, 6, 5, 0, kSrcScalar, offset, o));
  c.push_back(vst(2, 2, kUnitStride, false, true, static_cast<int32_t>(values * 4)));
  c.push_back(vst(3, 2, kUnitStride, false, true, static_cast<int32_t>(values * 4)));
  c.push_back(vst(4, 2, kUnitStride, false, true, static_cast<int32_t>(values * 4)));
  c.push_back(vst(6, 2, kUnitStride, false, true,
                  static_cast<int32_t>(kVectorBytes - 3 * values * 4)));
  return p;
}

void write_polar_file(const std::string& folder, const PolarData& data,
                      const std::function<uint32_t(uint32_t)>& read_word) {
  std::ofstream file(folder + "/polar_db.txt");
  const uint32_t values = static_cast<uint32_t>(data.x.size());
  for (uint32_t i = 0; i < values; ++i) {
    file << data.x[i] << " " << data.y[i];
    for (uint32_t column = 0; column < 4; ++column) {
      file << " " << static_cast<int32_t>(read_word(kPolarOutput / 4 + column * values + i));
    }
    file << "\n";
  }
}

namespace {

std::vector<uint32_t> mixed_values(uint32_t seed) {
  static const uint32_t edges[] = {0,          1,          0xffffffff, 0x7fffffff, 0x80000000,
                                   0x80000001, 0x40000000, 0xc0000000, 0x20000000, 0xe0000000,
                                   0x00000100, 0xffffff00, 0x5a827999, 0xa57d8667, 0x02000000,
                                   0xfe000000};
  std::mt19937 random(seed);
  std::vector<uint32_t> values;
  for (int i = 0; i < kElems; ++i) {
    uint32_t value = static_cast<uint32_t>(random());
    if (i < 16) value = edges[(i + seed) % 16];
    if (i >= 40) value = static_cast<uint32_t>(static_cast<int32_t>(value) >> (random() % 28));
    values.push_back(value);
  }
  return values;
}

void set_register(Program& program, uint32_t reg, const std::vector<uint32_t>& values) {
  for (uint32_t i = 0; i < kElems; ++i) program.vreg_init.push_back({reg, i, values[i]});
}

void store_all(std::vector<Command>& c, uint32_t first, uint32_t last, uint32_t address) {
  c.push_back(setvl(64));
  c.push_back(seta(7, address));
  for (uint32_t reg = first; reg <= last; ++reg) {
    c.push_back(vst(reg, 7, kUnitStride, false, true, kVectorBytes));
  }
}

}  // namespace

Program rotator_modes() {
  Program p;
  p.name = "rotator_modes";
  for (uint32_t reg = 1; reg <= 6; ++reg) set_register(p, reg, mixed_values(reg));
  auto& c = p.commands;

  // Every mode from registers, each result stored right behind it, then with z from S0,
  // at two lengths
  c.push_back(seta(6, 0x1c000));
  for (uint32_t vl : {64u, 13u}) {
    c.push_back(setvl(vl));
    for (uint32_t func = kVrotk; func <= kVlvec; ++func) {
      c.push_back(rot(func, 8, 1, 2, 3, kSrcVector, 0, 1 + func));
      c.push_back(vst(8, 6, kUnitStride, false, true, kVectorBytes));
      c.push_back(vst(9, 6, kUnitStride, false, true, kVectorBytes));
    }
    c.push_back(vrotk_scalar(10, 4, 5, 0x123, 12));
    c.push_back(rot(kVrota, 12, 4, 5, 0, kSrcScalar, 0x9e3779b9));
    c.push_back(rot(kVcvec, 14, 5, 6, 0, kSrcScalar, 0xc0000000));
    c.push_back(rot(kVhrot, 16, 1, 6, 0, kSrcScalar, 0x80000000));
    c.push_back(rot(kVlrot, 18, 4, 5, 0, kSrcScalar, 0x7fffffff));
    c.push_back(rot(kVexp, 20, 6, 0, 0));
    store_all(c, 10, 23, 0x18000 + (vl == 13 ? 0x1000 : 0));
    c.push_back(setvl(vl));
  }

  // Chained: each result feeds the next, and outputs land on their own inputs
  c.push_back(setvl(64));
  c.push_back(rot(kVmagph, 8, 1, 2, 0));
  c.push_back(rot(kVrota, 10, 8, 1, 9));
  c.push_back(rot(kVln, 12, 10, 0, 0));
  c.push_back(rot(kVexp, 13, 12, 0, 0));
  c.push_back(vrotk(1, 1, 2, 3, 10));
  c.push_back(rot(kVcvec, 2, 3, 2, 1));
  c.push_back(rot(kVlvec, 4, 4, 5, 4));
  store_all(c, 1, 13, 0x1a000);
  return p;
}

Program rotator_small_vectors() {
  Program p;
  p.name = "rotator_small_vectors";
  static const int32_t edges[][2] = {
      {0, 0}, {0, -1}, {-1, 0}, {-1, -1}, {1, 0}, {0, 1}, {1, -1}, {-2, 1},
      {INT32_MIN, 0}, {0, INT32_MIN}, {INT32_MIN, INT32_MIN}, {INT32_MAX, INT32_MIN},
      {INT32_MAX, INT32_MAX}, {0x40000000, 0}, {0, 0x3fffffff}, {-3, 0x7ff}};
  static const uint32_t angles[] = {0,          0x40000000, 0x80000000, 0xc0000000,
                                    0xffffffff, 0x20000000, 0x00000001, 0x9e3779b9};
  std::mt19937 random(77);
  for (uint32_t i = 0; i < kElems; ++i) {
    int32_t x = edges[i % 16][0];
    int32_t y = edges[i % 16][1];

    // Both parts shifted alike, so the vector is 0 to 2^13 LSB long
    if (i >= 16) {
      const int shift = 18 + static_cast<int>(random() % 14);
      x = static_cast<int32_t>(random()) >> shift;
      y = static_cast<int32_t>(random()) >> shift;
    }
    const uint32_t z = i < 8 ? angles[i] : static_cast<uint32_t>(random());
    p.vreg_init.push_back({1, i, static_cast<uint32_t>(x)});
    p.vreg_init.push_back({2, i, static_cast<uint32_t>(y)});
    p.vreg_init.push_back({3, i, z});
  }

  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(vrotk(8, 1, 2, 3, 3));
  c.push_back(vrotk(10, 1, 2, 3, 12));
  c.push_back(rot(kVrota, 12, 1, 2, 3));
  c.push_back(rot(kVcrot, 14, 1, 2, 3));
  c.push_back(vrotk_scalar(16, 1, 2, 0x5a5, 11));
  c.push_back(setvl(13));
  c.push_back(rot(kVrota, 18, 1, 2, 0, kSrcScalar, 0x2aaaaaab));
  c.push_back(rot(kVcrot, 1, 1, 2, 3));
  store_all(c, 1, 19, 0x18000);
  return p;
}

Program permute_functions() {
  Program p;
  p.name = "permute_functions";
  for (uint32_t reg = 1; reg <= 6; ++reg) set_register(p, reg, mixed_values(10 + reg));
  auto& c = p.commands;
  PermOptions by_scalar;
  by_scalar.src = kSrcScalar;
  by_scalar.scalar0 = 0x85;
  PermOptions q15;
  q15.q15 = true;
  PermOptions wrap;
  wrap.sat = 0;
  PermOptions q15_wrap = q15;
  q15_wrap.sat = 0;

  for (uint32_t vl : {64u, 24u, 6u}) {
    c.push_back(setvl(vl));
    c.push_back(perm(kVslup, 8, 1, 2, 3));
    c.push_back(perm(kVsldn, 9, 1, 2, 3));
    c.push_back(perm(kVslup, 10, 1, 2, 0, by_scalar));
    c.push_back(perm(kVsldn, 11, 1, 2, 0, by_scalar));
    c.push_back(perm(kVsldn, 12, 1, 2, 100));
    c.push_back(perm(kVredsum, 13, 3, 0, 0));
    c.push_back(perm(kVredsum, 14, 3, 0, 0, wrap));
    c.push_back(perm(kVredsum, 15, 3, 0, 0, q15));
    c.push_back(perm(kVredsum, 16, 3, 0, 0, q15_wrap));
    c.push_back(perm(kVredmax, 17, 4, 0, 0));
    c.push_back(perm(kVredmin, 18, 4, 0, 0));
    c.push_back(perm(kVzip, 19, 5, 6, 0));
    c.push_back(perm(kVunzip, 21, 5, 6, 0));
    c.push_back(perm(kVmv, 23, 6, 0, 0));
    c.push_back(vsplat(24, 0xa5a5a5a5));
    c.push_back(vins(25, 1, 3, 0x600df00d));
    c.push_back(vmvs(2, 5));
    c.push_back(vmvs(2, vl - 1));
    c.push_back(vmvs(2, 63));
    c.push_back(vbfly(26, 1, 2, 2));
    store_all(c, 8, 27, 0x18000 + (vl == 64 ? 0 : (vl == 24 ? 0x1400 : 0x2800)));
  }

  // Butterfly exchange at every distance, and back
  c.push_back(setvl(64));
  for (uint32_t level = 0; level < 6; ++level) {
    c.push_back(vbfly(8 + 2 * level, 3, 4, level));
    c.push_back(vbfly(20, 8 + 2 * level, 9 + 2 * level, level));
    c.push_back(vmvs(20 + level % 2, 7 * level));
  }

  // Chained reductions and slides onto their own sources
  c.push_back(perm(kVredsum, 22, 21, 0, 0));
  c.push_back(perm(kVsldn, 1, 1, 1, 1));
  c.push_back(perm(kVslup, 2, 2, 1, 5));
  c.push_back(perm(kVzip, 3, 3, 4, 0));
  c.push_back(perm(kVbfly, 5, 5, 6, 4));
  c.push_back(perm(kVredmax, 7, 2, 0, 0));
  c.push_back(vmvs(7, 0));
  store_all(c, 1, 22, 0x1c000);
  return p;
}

Program permute_q15_reductions() {
  Program p;
  p.name = "permute_q15_reductions";
  p.vreg_init = {{1, 0, 0x7fff8000}, {1, 1, 0x00017fff}, {1, 2, 0x80007fff}, {1, 3, 0xffff0001}};
  PermOptions q15;
  q15.q15 = true;
  auto& c = p.commands;
  for (uint32_t vl : {2u, 4u}) {
    c.push_back(setvl(vl));
    c.push_back(perm(kVredmax, 2, 1, 0, 0, q15));
    c.push_back(vmvs(2, 0));
    c.push_back(perm(kVredmin, 3, 1, 0, 0, q15));
    c.push_back(vmvs(3, 0));
    c.push_back(perm(kVredsum, 4, 1, 0, 0, q15));
    c.push_back(vmvs(4, 0));
  }
  return p;
}

}  // namespace nvp
