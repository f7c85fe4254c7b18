// Q31 biquad cascade kernel and its data
#include <algorithm>
#include <cmath>
#include <complex>
#include <fstream>
#include <random>
#include <stdexcept>

#include "biquad_eq.h"
#include "nvp_asm.h"
#include "programs.h"

namespace nvp {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kScale = 2147483648.0;

int32_t to_q31(double value) {
  const double scaled = std::nearbyint(value * kScale);
  if (scaled >= kScale || scaled < -kScale) throw std::range_error("biquad value outside Q31");
  return static_cast<int32_t>(scaled);
}

double from_q31(int32_t value) { return value / kScale; }

// One section as b0, b1, b2, a1, a2
struct Section {
  double b[3];
  double a[2];
};

double peak_gain(const Section& s) {
  double peak = 0;
  for (int k = 0; k <= 512; ++k) {
    const std::complex<double> z1 = std::polar(1.0, -kPi * k / 512);
    const std::complex<double> z2 = z1 * z1;
    const std::complex<double> h = (s.b[0] + s.b[1] * z1 + s.b[2] * z2) /
                                   (1.0 + s.a[0] * z1 + s.a[1] * z2);
    peak = std::max(peak, std::abs(h));
  }
  return peak;
}

}  // namespace

BiquadData biquad_data(uint32_t seed) {
  BiquadData data;
  std::mt19937 random(seed);
  auto uniform = [&random](double low, double high) {
    return low + (high - low) * (random() / 4294967296.0);
  };

  // Complex poles and zeros. The five MAC form takes every coefficient as a Q31 value, so
  // poles sit where 2 r cos(theta) stays below 0.9 and zeros likewise.
  std::vector<Section> sections(kBiquadSections * kBiquadChannels);
  for (auto& s : sections) {
    const double radius = uniform(0.5, 0.85);
    const double limit = std::acos(std::min(1.0, 0.45 / radius));
    const double angle = uniform(limit, kPi - limit);
    const double zero_radius = uniform(0.3, 0.95);
    const double zero_limit = std::acos(std::min(1.0, 0.45 / zero_radius));
    const double zero_angle = uniform(zero_limit, kPi - zero_limit);
    s.a[0] = -2 * radius * std::cos(angle);
    s.a[1] = radius * radius;
    s.b[0] = 1;
    s.b[1] = -2 * zero_radius * std::cos(zero_angle);
    s.b[2] = zero_radius * zero_radius;
    const double gain = 0.9 / peak_gain(s);
    for (double& b : s.b) b *= gain;
  }
  for (int section = 0; section < kBiquadSections; ++section) {
    for (int k = 0; k < 5; ++k) {
      for (int channel = 0; channel < kBiquadChannels; ++channel) {
        const Section& s = sections[section * kBiquadChannels + channel];
        data.coefficients.push_back(to_q31(k < 3 ? s.b[k] : s.a[k - 3]));
      }
    }
  }

  // Noise and a tone per channel. The block before ours gives the starting states, run in
  // double precision from rest and then rounded to Q31.
  std::vector<double> state(kBiquadSections * 2 * kBiquadChannels, 0.0);
  for (int n = -kBiquadSamples; n < kBiquadSamples; ++n) {
    for (int channel = 0; channel < kBiquadChannels; ++channel) {
      const double noise = uniform(-0.3, 0.3);
      const double tone = 0.3 * std::sin(2 * kPi * (channel + 1) * n / 300.0);
      const int32_t sample = to_q31(noise + tone);
      if (n >= 0) {
        data.input.push_back(sample);
        continue;
      }
      double x = from_q31(sample);
      for (int section = 0; section < kBiquadSections; ++section) {
        const int k = section * kBiquadChannels + channel;
        double& s1 = state[(2 * section) * kBiquadChannels + channel];
        double& s2 = state[(2 * section + 1) * kBiquadChannels + channel];
        const Section& s = sections[k];
        const double y = s.b[0] * x + s1;
        s1 = s.b[1] * x - s.a[0] * y + s2;
        s2 = s.b[2] * x - s.a[1] * y;
        x = y;
      }
    }
  }
  for (double value : state) data.state.push_back(to_q31(value));
  data.fractions.assign(kBiquadSections, 31);
  return data;
}

// Sections outside and samples inside, in place on the block. a0 reads samples, a1 writes
// them, a2 walks the coefficient table, a3 and a4 read and write the states.
// Two samples per pass with x and y in two registers each. Loads, stores and MACs are
// interleaved so that every MAC names operands in different banks (x in class 0, b0, b1 and
// b2 in class 1, y and s1 in class 2, a1, a2 and s2 in class 3), and each store reads the
// previous sample's y while the younger MACs of this sample run. That store is one sample
// late, so a1 starts one vector before the block, where the first store of a section lands.
//
// With f coefficient fraction bits every product and the state term of VMACR sit at 2^(31 + f)
// in the accumulator. y reads out to Q31 with SHIFT f - 31, and s1 and s2 keep f fraction
// bits with SHIFT 0, so a section's states share its coefficient format.
Program biquad_cascade(const std::string& name, const BiquadData& data) {
  Program p;
  p.name = name;
  const uint32_t vector_words = kBiquadChannels;
  for (uint32_t i = 0; i < data.coefficients.size(); ++i) {
    p.tcm_init.push_back({kBiquadCoefficientBase / 4 + i,
                          static_cast<uint32_t>(data.coefficients[i])});
  }
  for (uint32_t i = 0; i < data.state.size(); ++i) {
    p.tcm_init.push_back({kBiquadStateBase / 4 + i, static_cast<uint32_t>(data.state[i])});
  }
  for (uint32_t i = 0; i < data.input.size(); ++i) {
    p.tcm_init.push_back({kBiquadBlockBase / 4 + i, static_cast<uint32_t>(data.input[i])});
  }

  const uint32_t x_regs[2] = {0, 4};
  const uint32_t y_regs[2] = {2, 6};
  const uint32_t b0 = 9, b1 = 13, b2 = 17, a1 = 11, a2 = 15, s1 = 10, s2 = 19;
  const int32_t step = static_cast<int32_t>(vector_words * 4);

  auto& c = p.commands;
  c.push_back(setvl(64));
  c.push_back(setmode(mode_bits(kHalfEven, true)));
  c.push_back(seta(2, kBiquadCoefficientBase));
  c.push_back(seta(3, kBiquadStateBase));
  c.push_back(seta(4, kBiquadStateBase));

  for (int first = 0; first < kBiquadSections;) {
    const int fraction = data.fractions[first];
    int count = 1;
    while (first + count < kBiquadSections && data.fractions[first + count] == fraction) ++count;
    first += count;
    MacOptions output;
    output.wb = true;
    output.shift = fraction - 31;
    MacOptions state;
    state.wb = true;

    c.push_back(loop(static_cast<uint32_t>(count), 28));
    for (uint32_t reg : {b0, b1, b2, a1, a2}) {
      c.push_back(vld(reg, 2, kUnitStride, false, true, step));
    }
    c.push_back(vld(s1, 3, kUnitStride, false, true, step));
    c.push_back(vld(s2, 3, kUnitStride, false, true, step));
    c.push_back(seta(0, kBiquadBlockBase));
    c.push_back(seta(1, kBiquadBlockBase - step));
    c.push_back(vld(x_regs[0], 0, kUnitStride, false, true, step));

    // y = b0 x + s1, s1 = s2 + b1 x - a1 y, s2 = b2 x - a2 y
    // The last pass loads the vector after the block, which is never used.
    c.push_back(loop(kBiquadSamples / 2, 14));
    for (int half = 0; half < 2; ++half) {
      const uint32_t x = x_regs[half];
      const uint32_t y = y_regs[half];
      c.push_back(vmacr(y, x, b0, s1, 0, kSrcVector, 0, output));
      c.push_back(vst(y_regs[1 - half], 1, kUnitStride, false, true, step));
      c.push_back(vmacr(0, x, b1, s2, 0, kSrcVector));
      c.push_back(vmsu(s1, y, a1, 0, kSrcVector, 0, state));
      c.push_back(vld(x_regs[1 - half], 0, kUnitStride, false, true, step));
      c.push_back(vmacs(0, x, b2, 0, kSrcVector));
      c.push_back(vmsu(s2, y, a2, 0, kSrcVector, 0, state));
    }
    c.push_back(vst(y_regs[1], 1, kUnitStride, false, true, step));

    c.push_back(vst(s1, 4, kUnitStride, false, true, step));
    c.push_back(vst(s2, 4, kUnitStride, false, true, step));
  }
  return p;
}

Program biquad_q31(const BiquadData& data) { return biquad_cascade("biquad_q31", data); }

void write_biquad_files(const std::string& folder, const BiquadData& data,
                        const std::function<uint32_t(uint32_t)>& read_word) {
  write_biquad_files(folder, "biquad", data, read_word);
}

void write_biquad_files(const std::string& folder, const std::string& prefix,
                        const BiquadData& data,
                        const std::function<uint32_t(uint32_t)>& read_word) {
  auto write = [](std::ofstream& file, int32_t value, bool last) {
    file << value << (last ? "\n" : " ");
  };

  std::ofstream fractions(folder + "/" + prefix + "_fractions.txt");
  for (int section = 0; section < kBiquadSections; ++section) {
    fractions << data.fractions[section] << (section + 1 == kBiquadSections ? "\n" : " ");
  }

  // Rows are channels: eight sections of b0 b1 b2 a1 a2, then eight of s1 s2
  std::ofstream sections(folder + "/" + prefix + "_sections.txt");
  std::ofstream states(folder + "/" + prefix + "_states.txt");
  for (int channel = 0; channel < kBiquadChannels; ++channel) {
    for (int section = 0; section < kBiquadSections; ++section) {
      for (int k = 0; k < 5; ++k) {
        write(sections, data.coefficients[(section * 5 + k) * kBiquadChannels + channel],
              section + 1 == kBiquadSections && k == 4);
      }
      for (int k = 0; k < 2; ++k) {
        write(states, data.state[(section * 2 + k) * kBiquadChannels + channel],
              section + 1 == kBiquadSections && k == 1);
      }
    }
  }

  // Rows are samples, columns channels
  std::ofstream input(folder + "/" + prefix + "_input.txt");
  std::ofstream output(folder + "/" + prefix + "_output.txt");
  for (int n = 0; n < kBiquadSamples; ++n) {
    for (int channel = 0; channel < kBiquadChannels; ++channel) {
      const bool last = channel + 1 == kBiquadChannels;
      write(input, data.input[n * kBiquadChannels + channel], last);
      write(output, static_cast<int32_t>(read_word(biquad_output_word(n, channel))), last);
    }
  }
}

}  // namespace nvp
