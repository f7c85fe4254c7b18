// Equalizer biquad cascade, its data and kernel
#include "biquad_eq.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <random>
#include <stdexcept>
#include <vector>

namespace nvp {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kQ31 = 2147483648.0;

// Every value of the cascade peaks at this fraction of the range of its own format: input and
// section outputs of Q31, states of their section's format
constexpr double kPeakLevel = 0.5;

double scale_of(int fraction) { return std::ldexp(1.0, fraction); }

int32_t to_fixed(double value, double scale, const char* what) {
  const double scaled = std::nearbyint(value * scale);
  if (scaled >= kQ31 || scaled < -kQ31) throw std::range_error(what);
  return static_cast<int32_t>(scaled);
}

using Coefficients = std::array<double, 5>;

// Runs one channel's cascade in double precision over x in place, from and back into state
// (s1 and s2 per section). Returns the largest magnitude of any sample or output, and of any
// state relative to the range of its format.
double run_cascade(const std::vector<Coefficients>& sections, std::vector<double>& x,
                   std::vector<double>& state) {
  double peak = 0;
  for (double& sample : x) {
    peak = std::max(peak, std::fabs(sample));
    for (size_t k = 0; k < sections.size(); ++k) {
      const Coefficients& c = sections[k];
      const double range = scale_of(31 - kEqFractions[k]);
      double& s1 = state[2 * k];
      double& s2 = state[2 * k + 1];
      const double y = c[0] * sample + s1;
      s1 = c[1] * sample - c[3] * y + s2;
      s2 = c[2] * sample - c[4] * y;
      sample = y;
      peak = std::max({peak, std::fabs(y), std::fabs(s1) / range, std::fabs(s2) / range});
    }
  }
  return peak;
}

}  // namespace

void eq_coefficients(const EqSection& section, double coefficients[5]) {
  const double w0 = 2 * kPi * section.frequency / kEqSampleRate;
  const double cosine = std::cos(w0);
  const double sine = std::sin(w0);
  const double amplitude = std::pow(10.0, section.gain_db / 40);
  const double root = std::sqrt(amplitude);
  double b[3];
  double a[3];
  double alpha = sine / (2 * section.q);

  switch (section.shape) {
    case EqShape::kHighPass:
      b[0] = (1 + cosine) / 2;
      b[1] = -(1 + cosine);
      b[2] = (1 + cosine) / 2;
      a[0] = 1 + alpha;
      a[1] = -2 * cosine;
      a[2] = 1 - alpha;
      break;
    case EqShape::kLowPass:
      b[0] = (1 - cosine) / 2;
      b[1] = 1 - cosine;
      b[2] = (1 - cosine) / 2;
      a[0] = 1 + alpha;
      a[1] = -2 * cosine;
      a[2] = 1 - alpha;
      break;
    case EqShape::kPeaking:
      b[0] = 1 + alpha * amplitude;
      b[1] = -2 * cosine;
      b[2] = 1 - alpha * amplitude;
      a[0] = 1 + alpha / amplitude;
      a[1] = -2 * cosine;
      a[2] = 1 - alpha / amplitude;
      break;
    case EqShape::kLowShelf:
      alpha = sine / 2 * std::sqrt((amplitude + 1 / amplitude) * (1 / section.q - 1) + 2);
      b[0] = amplitude * ((amplitude + 1) - (amplitude - 1) * cosine + 2 * root * alpha);
      b[1] = 2 * amplitude * ((amplitude - 1) - (amplitude + 1) * cosine);
      b[2] = amplitude * ((amplitude + 1) - (amplitude - 1) * cosine - 2 * root * alpha);
      a[0] = (amplitude + 1) + (amplitude - 1) * cosine + 2 * root * alpha;
      a[1] = -2 * ((amplitude - 1) + (amplitude + 1) * cosine);
      a[2] = (amplitude + 1) + (amplitude - 1) * cosine - 2 * root * alpha;
      break;
    case EqShape::kHighShelf:
      alpha = sine / 2 * std::sqrt((amplitude + 1 / amplitude) * (1 / section.q - 1) + 2);
      b[0] = amplitude * ((amplitude + 1) + (amplitude - 1) * cosine + 2 * root * alpha);
      b[1] = -2 * amplitude * ((amplitude - 1) + (amplitude + 1) * cosine);
      b[2] = amplitude * ((amplitude + 1) + (amplitude - 1) * cosine - 2 * root * alpha);
      a[0] = (amplitude + 1) - (amplitude - 1) * cosine + 2 * root * alpha;
      a[1] = 2 * ((amplitude - 1) - (amplitude + 1) * cosine);
      a[2] = (amplitude + 1) - (amplitude - 1) * cosine - 2 * root * alpha;
      break;
  }
  coefficients[0] = b[0] / a[0];
  coefficients[1] = b[1] / a[0];
  coefficients[2] = b[2] / a[0];
  coefficients[3] = a[1] / a[0];
  coefficients[4] = a[2] / a[0];
}

BiquadData biquad_eq_data(uint32_t seed) {
  BiquadData data;
  std::mt19937 random(seed);
  auto uniform = [&random](double low, double high) {
    return low + (high - low) * (random() / 4294967296.0);
  };
  auto logarithmic = [&uniform](double low, double high) {
    return low * std::pow(high / low, uniform(0, 1));
  };

  // Frequencies in Hz, gains in dB, Q (slope for the shelves)
  auto draw = [&](int channel, int section) -> EqSection {
    switch (section) {
      case 0:
        return {EqShape::kHighPass, logarithmic(20, 40), 0, uniform(0.5, 0.9)};
      case 1:
        return {EqShape::kLowShelf, logarithmic(60, 200), uniform(-9, 9), uniform(0.5, 1)};
      case 2:
        return {EqShape::kPeaking, logarithmic(30, 120), uniform(-12, 12), uniform(0.7, 3)};
      case 3:
        return {EqShape::kPeaking, logarithmic(150, 600), uniform(-9, 9), uniform(0.5, 4)};
      case 4:
        return {EqShape::kPeaking, logarithmic(600, 2500), uniform(-9, 9), uniform(0.5, 4)};
      case 5:
        return {EqShape::kPeaking, logarithmic(2500, 8000), uniform(-9, 9), uniform(0.5, 4)};
      case 6:
        if (channel == 0) return {EqShape::kHighShelf, 6000, 12, 1};
        return {EqShape::kHighShelf, logarithmic(6000, 12000), uniform(-9, 12), uniform(0.5, 1)};
      default:
        return {EqShape::kLowPass, logarithmic(16000, 20000), 0, uniform(0.5, 0.9)};
    }
  };

  // The filters use the quantized coefficients from here on, as the design does
  std::vector<std::vector<Coefficients>> channels(kBiquadChannels);
  std::vector<int32_t> fixed(kBiquadSections * 5 * kBiquadChannels);
  for (int channel = 0; channel < kBiquadChannels; ++channel) {
    for (int section = 0; section < kBiquadSections; ++section) {
      const double scale = scale_of(kEqFractions[section]);
      double exact[5];
      eq_coefficients(draw(channel, section), exact);
      Coefficients quantized;
      for (int k = 0; k < 5; ++k) {
        const int32_t value = to_fixed(exact[k], scale, "EQ coefficient outside its format");
        fixed[(section * 5 + k) * kBiquadChannels + channel] = value;
        quantized[k] = value / scale;
      }
      channels[channel].push_back(quantized);
    }
  }
  data.coefficients = fixed;
  data.fractions.assign(kEqFractions, kEqFractions + kBiquadSections);

  // Noise and a tone between 40 Hz and 4 kHz per channel, scaled so that the block before ours
  // and ours together peak at kPeakLevel. That earlier block, run from rest, gives the states.
  data.input.resize(kBiquadSamples * kBiquadChannels);
  data.state.resize(kBiquadSections * 2 * kBiquadChannels);
  for (int channel = 0; channel < kBiquadChannels; ++channel) {
    const double tone = logarithmic(40, 4000);
    const double phase = uniform(0, 2 * kPi);
    std::vector<double> raw(2 * kBiquadSamples);
    for (int n = 0; n < 2 * kBiquadSamples; ++n) {
      raw[n] = uniform(-0.5, 0.5) + 0.5 * std::sin(2 * kPi * tone * n / kEqSampleRate + phase);
    }
    std::vector<double> trial = raw;
    std::vector<double> state(2 * kBiquadSections, 0.0);
    const double scale = kPeakLevel / run_cascade(channels[channel], trial, state);

    std::vector<double> earlier(kBiquadSamples);
    for (int n = 0; n < 2 * kBiquadSamples; ++n) {
      const int32_t sample = to_fixed(raw[n] * scale, kQ31, "EQ input outside Q31");
      if (n < kBiquadSamples) {
        earlier[n] = sample / kQ31;
      } else {
        data.input[(n - kBiquadSamples) * kBiquadChannels + channel] = sample;
      }
    }
    std::fill(state.begin(), state.end(), 0.0);
    run_cascade(channels[channel], earlier, state);
    for (int k = 0; k < 2 * kBiquadSections; ++k) {
      data.state[k * kBiquadChannels + channel] =
          to_fixed(state[k], scale_of(kEqFractions[k / 2]), "EQ state outside its format");
    }
  }
  return data;
}

Program biquad_eq(const BiquadData& data) { return biquad_cascade("biquad_eq", data); }

}  // namespace nvp
