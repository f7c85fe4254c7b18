// FFT and polar programs on the rotator and the permute unit
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "programs.h"

namespace nvp {

// Complex Q31 FFT of 2^log2n points, radix 2, decimation in time
struct FftData {
  std::string name;
  int log2n;
  std::vector<int32_t> re;
  std::vector<int32_t> im;
};

constexpr uint32_t kFftInputRe = 0x00000;
constexpr uint32_t kFftInputIm = 0x04000;
constexpr uint32_t kFftOutputRe = 0x08000;
constexpr uint32_t kFftOutputIm = 0x0c000;
constexpr uint32_t kFftTables = 0x10000;

// Full-scale uniform input on a seed, or the headroom block: 0.9+0.9j in the first half
// and -0.9-0.9j in the second, so every first-stage pair is a = -b
FftData fft_data(int log2n, uint32_t seed);
FftData fft_headroom(int log2n);
Program fft_q31(const FftData& data);

// One line "re im" per point, input and output, for fft_accuracy.py
void write_fft_files(const std::string& folder, const FftData& data,
                     const std::function<uint32_t(uint32_t)>& read_word);

// Magnitude, phase, natural log and dB of a block of complex values
struct PolarData {
  std::vector<int32_t> x;
  std::vector<int32_t> y;
};

constexpr int kPolarVectors = 8;
constexpr uint32_t kPolarInput = 0x14000;
constexpr uint32_t kPolarOutput = 0x16000;
// dB result as a signed value with this many fraction bits
constexpr int kPolarDbFraction = 21;

PolarData polar_data(uint32_t seed);
Program polar_db(const PolarData& data);
// One line "x y magnitude phase ln dB" per value, raw integers
void write_polar_file(const std::string& folder, const PolarData& data,
                      const std::function<uint32_t(uint32_t)>& read_word);

// Every rotator mode and every permute function on edge and random operands, with short
// VL, scalar operands, chaining and destinations that overlap sources
Program rotator_modes();
// VROTK, VROTA and VCROT on vectors of a few LSB and on edge vectors
Program rotator_small_vectors();
Program permute_functions();
// Q15 reductions, where the halves and the whole elements give different extremes
Program permute_q15_reductions();

}  // namespace nvp
