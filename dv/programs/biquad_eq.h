// Equalizer biquad cascade, each section with its own coefficient format
#pragma once

#include <cstdint>
#include <functional>
#include <string>

#include "programs.h"

namespace nvp {

enum class EqShape { kHighPass, kLowShelf, kPeaking, kHighShelf, kLowPass };

struct EqSection {
  EqShape shape;
  double frequency;  // Hz at kEqSampleRate
  double gain_db;    // shelves and peaking only
  double q;          // shelf slope S for the shelves
};

constexpr double kEqSampleRate = 48000.0;

// Coefficient and state fraction bits of each section: Q2.30, and Q3.29 for the high shelf,
// whose b0 reaches 3.3 at +12 dB and 6 kHz
constexpr int kEqFractions[kBiquadSections] = {30, 30, 30, 30, 30, 30, 29, 30};

// b0 b1 b2 a1 a2 of one section by the cookbook formulas, normalized to a0 = 1
void eq_coefficients(const EqSection& section, double coefficients[5]);

// Eight sections per channel: high-pass, low shelf, a low-frequency peak, three more peaks, a
// high shelf and a low-pass, with frequencies, gains and Q drawn from the seed. Channel 0 has
// the high shelf at its largest coefficients (+12 dB at 6 kHz, slope 1).
BiquadData biquad_eq_data(uint32_t seed);
Program biquad_eq(const BiquadData& data);

// Writes <prefix>_sections.txt, _states.txt, _fractions.txt, _input.txt and _output.txt
void write_biquad_files(const std::string& folder, const std::string& prefix,
                        const BiquadData& data,
                        const std::function<uint32_t(uint32_t)>& read_word);

}  // namespace nvp
