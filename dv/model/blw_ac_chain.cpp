// Double-precision view of the acoustic chain for stationary tones
#include "blw_ac_chain.h"

#include <algorithm>
#include <cmath>

namespace blw::acoustic {

namespace {
constexpr double kPiValue = 3.14159265358979323846;
constexpr double kRate = 24000.0;
constexpr double kFullScale = 8388608.0;
constexpr double kLogOne = 4096.0;
constexpr double kClampScale = 43690.0 / 65536.0;
constexpr double kFloorLevel = -60.0;

std::complex<double> side(double fc, bool high, double hz) {
  const std::complex<double> one = ac_biquad_response(ac_butterworth2(fc, high), hz);
  return one * one;
}

std::complex<double> allpass(double fc, double hz) { return side(fc, false, hz) + side(fc, true, hz); }
}  // namespace

const std::array<double, 16> kAcXoverHz = {200,  250,  315,  400,  500,  630,  800,  1000,
                                           1250, 1600, 2000, 2500, 3150, 4000, 5000, 6300};

AcBiquad ac_butterworth2(double fc, bool high) {
  const double k = std::tan(kPiValue * fc / kRate);
  const double q = 1.0 / std::sqrt(2.0);
  const double norm = 1.0 / (1.0 + k / q + k * k);
  AcBiquad s;
  if (high) s.b = {norm, -2.0 * norm, norm};
  else s.b = {k * k * norm, 2.0 * k * k * norm, k * k * norm};
  s.a = {1.0, 2.0 * (k * k - 1.0) * norm, (1.0 - k / q + k * k) * norm};
  return s;
}

std::complex<double> ac_biquad_response(const AcBiquad& s, double hz) {
  const std::complex<double> z = std::polar(1.0, -2.0 * kPiValue * hz / kRate);
  return (s.b[0] + s.b[1] * z + s.b[2] * z * z) / (s.a[0] + s.a[1] * z + s.a[2] * z * z);
}

AcChainDouble::AcChainDouble(const AcDesc& ac, bool cascade) : ac_(ac), cascade_(cascade) {
  for (int x = 0; x < kMapAcXovers; ++x) hz_[x] = kAcXoverHz[static_cast<size_t>(ac.xover[x] & 15)];
}

std::array<std::complex<double>, kMapAcBands> AcChainDouble::band_responses(double hz) const {
  const double f0 = hz_[0];
  const double f1 = hz_[1];
  const double f2 = hz_[2];
  if (cascade_) {
    return {side(f0, false, hz) * allpass(f1, hz) * allpass(f2, hz),
            side(f0, true, hz) * side(f1, false, hz) * allpass(f2, hz),
            side(f0, true, hz) * side(f1, true, hz) * side(f2, false, hz),
            side(f0, true, hz) * side(f1, true, hz) * side(f2, true, hz)};
  }
  const std::complex<double> low = side(f1, false, hz);
  const std::complex<double> high = side(f1, true, hz);
  return {low * side(f0, false, hz) * allpass(f2, hz), low * side(f0, true, hz) * allpass(f2, hz),
          high * side(f2, false, hz) * allpass(f0, hz), high * side(f2, true, hz) * allpass(f0, hz)};
}

double AcChainDouble::tone_level(double amplitude, bool mean) {
  if (amplitude <= 0.0) return kFloorLevel;
  const double base = std::log2(amplitude / kFullScale);
  return mean ? base - 1.0 : base;
}

double AcChainDouble::band_gain_log2(int band, double level) const {
  const AcBandDesc& b = ac_.band[static_cast<size_t>(band)];
  const double excess = std::max(0.0, level - b.threshold / kLogOne);
  return b.gain / kLogOne - b.slope / 256.0 * excess;
}

double AcChainDouble::tone_gain_db(double amplitude, double hz, double volume, bool mean) const {
  const auto responses = band_responses(hz);
  std::complex<double> total = 0.0;
  for (int b = 0; b < kMapAcBands; ++b) {
    const double level = tone_level(amplitude * std::abs(responses[static_cast<size_t>(b)]), mean);
    total += responses[static_cast<size_t>(b)] * std::exp2(band_gain_log2(b, level));
  }
  return 20.0 * std::log10(std::max(std::abs(total) * volume, 1e-30));
}

double AcChainDouble::band_tone_gain_db(int band, double amplitude, double hz, double volume, bool mean) const {
  const std::complex<double> response = band_responses(hz)[static_cast<size_t>(band)];
  const double level = tone_level(amplitude * std::abs(response), mean);
  return 20.0 * std::log10(std::max(std::abs(response) * std::exp2(band_gain_log2(band, level)) * volume, 1e-30));
}

namespace {

struct Biquad {
  AcBiquad c;
  double x1 = 0, x2 = 0, y1 = 0, y2 = 0;
  double run(double x) {
    const double y = c.b[0] * x + c.b[1] * x1 + c.b[2] * x2 - c.a[1] * y1 - c.a[2] * y2;
    x2 = x1;
    x1 = x;
    y2 = y1;
    y1 = y;
    return y;
  }
};

Biquad allpass_section(double fc) {
  Biquad s;
  s.c = ac_butterworth2(fc, false);
  s.c.b = {s.c.a[2], s.c.a[1], 1.0};
  return s;
}

Biquad side_section(double fc, bool high) {
  Biquad s;
  s.c = ac_butterworth2(fc, high);
  return s;
}

}  // namespace

double AcChainDouble::simulated_tone_gain_db(double amplitude, double hz, double volume, int samples,
                                             int only_band) const {
  const double f0 = hz_[0];
  const double f1 = hz_[1];
  const double f2 = hz_[2];
  Biquad low_a = side_section(f1, false), low_b = side_section(f1, false);
  Biquad high_a = side_section(f1, true), high_b = side_section(f1, true);
  Biquad low_ap = allpass_section(f2), high_ap = allpass_section(f0);
  std::array<Biquad, 8> band_sections = {side_section(f0, false), side_section(f0, false), side_section(f0, true),
                                         side_section(f0, true),  side_section(f2, false), side_section(f2, false),
                                         side_section(f2, true),  side_section(f2, true)};
  std::array<double, kMapAcBands> detector;
  detector.fill(-27.0);
  double cc = 0, ss = 0, cs = 0, yc = 0, ys = 0;
  for (int n = 0; n < samples; ++n) {
    const double x = amplitude * std::sin(2.0 * kPiValue * hz * n / kRate);
    const double low = low_ap.run(low_b.run(low_a.run(x)));
    const double high = high_ap.run(high_b.run(high_a.run(x)));
    const std::array<double, kMapAcBands> bands = {band_sections[1].run(band_sections[0].run(low)),
                                                band_sections[3].run(band_sections[2].run(low)),
                                                band_sections[5].run(band_sections[4].run(high)),
                                                band_sections[7].run(band_sections[6].run(high))};
    double total = 0.0;
    for (int b = 0; b < kMapAcBands; ++b) {
      const AcBandDesc& desc = ac_.band[static_cast<size_t>(b)];
      const double v = bands[static_cast<size_t>(b)];
      const double level = v != 0.0 ? std::log2(std::fabs(v) / kFullScale) : -27.0;
      double& d = detector[static_cast<size_t>(b)];
      const double diff = level - d;
      d += diff * std::exp2(-(diff > 0 ? desc.attack_shift : desc.release_shift));
      if (only_band < 0 || only_band == b) total += v * std::exp2(band_gain_log2(b, d));
    }
    if (n < samples / 2) continue;
    const double c = std::cos(2.0 * kPiValue * hz * n / kRate);
    const double s = std::sin(2.0 * kPiValue * hz * n / kRate);
    cc += c * c;
    ss += s * s;
    cs += c * s;
    yc += total * volume * c;
    ys += total * volume * s;
  }
  const double det = cc * ss - cs * cs;
  const double a = (yc * ss - ys * cs) / det;
  const double b = (ys * cc - yc * cs) / det;
  return 20.0 * std::log10(std::max(std::hypot(a, b) / amplitude, 1e-30));
}

double AcChainDouble::mpo_bound() const { return static_cast<double>(ac_.mpo << 7) * kClampScale; }

}  // namespace blw::acoustic
