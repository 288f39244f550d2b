// Double-precision view of the analysis chain for stationary inputs
#include "blw_chain.h"

#include <algorithm>
#include <cmath>

namespace blw {

namespace {
constexpr double kPiValue = 3.14159265358979323846;
constexpr int kTaps = 128;
constexpr int kStoredTaps = kTaps / 2;
constexpr double kCentreTap = (kTaps - 1) / 2.0;
constexpr double kResultScale = 4194304.0;
}  // namespace

std::vector<uint32_t> FilterBank::words() const {
  std::vector<uint32_t> result(re.size());
  for (size_t i = 0; i < re.size(); ++i)
    result[i] = (static_cast<uint32_t>(im[i] & 0xFFFF) << 16) | static_cast<uint32_t>(re[i] & 0xFFFF);
  return result;
}

// Hann-windowed complex exponentials on the 24 kHz stream, log-spaced centres, modulated about the
// centre tap so that tap 127 - n is the conjugate of tap n; only taps 0 to 63 are kept
FilterBank design_filterbank(double low_hz, double high_hz, double peak_gain) {
  FilterBank bank;
  bank.re.assign(24 * kStoredTaps, 0);
  bank.im.assign(24 * kStoredTaps, 0);
  for (int c = 0; c < 24; ++c) {
    const double hz = low_hz * std::pow(high_hz / low_hz, c / 23.0);
    bank.center_hz[c] = hz;
    bank.stream[c] = 0;
    double window_sum = 0.0;
    for (int n = 0; n < kTaps; ++n) window_sum += 0.5 - 0.5 * std::cos(2.0 * kPiValue * (n + 0.5) / kTaps);
    for (int n = 0; n < kStoredTaps; ++n) {
      const double window = (0.5 - 0.5 * std::cos(2.0 * kPiValue * (n + 0.5) / kTaps)) * peak_gain / window_sum;
      const double phase = 2.0 * kPiValue * hz * (n - kCentreTap) / 24000.0;
      bank.re[c * kStoredTaps + n] = static_cast<int>(std::clamp(std::lround(window * std::cos(phase) * 32768.0), -32767L, 32767L));
      bank.im[c * kStoredTaps + n] = static_cast<int>(std::clamp(std::lround(window * std::sin(phase) * 32768.0), -32767L, 32767L));
    }
  }
  return bank;
}

// H(f) = sum of c_j e^{-j w stride j}, the taps read x[p - stride * j] at 24 kHz, c_{127-j} = conj(c_j)
std::complex<double> filter_response(const FilterBank& bank, int chan, double hz) {
  const int stride = 1 << bank.stream[chan];
  std::complex<double> sum = 0.0;
  for (int n = 0; n < kTaps; ++n) {
    const int stored = n < kStoredTaps ? n : kTaps - 1 - n;
    const double sign = n < kStoredTaps ? 1.0 : -1.0;
    const std::complex<double> tap(bank.re[chan * kStoredTaps + stored] / 32768.0,
                                   sign * bank.im[chan * kStoredTaps + stored] / 32768.0);
    sum += tap * std::polar(1.0, -2.0 * kPiValue * hz * stride * n / 24000.0);
  }
  return sum;
}

// A real tone of amplitude A gives A/2 (H(f) e^{jwn} + H(-f) e^{-jwn}); the result word is 2^22 per full scale
// on the envelope's scale (samples at 2^17, taps at 2^15, divided by 2^10)
EnvelopePrediction tone_prediction(const FilterBank& bank, double amplitude, double hz, double tolerance_db) {
  EnvelopePrediction prediction;
  prediction.active = true;
  const double margin = std::pow(10.0, tolerance_db / 20.0);
  for (int c = 0; c < 24; ++c) {
    const double positive = std::abs(filter_response(bank, c, hz));
    const double negative = std::abs(filter_response(bank, c, -hz));
    const double low = kResultScale * amplitude / 2.0 * std::fabs(positive - negative) / margin;
    const double high = kResultScale * amplitude / 2.0 * (positive + negative) * margin;
    prediction.valid[c] = true;
    prediction.low[c] = low >= 1.0 ? std::log2(low) : 0.0;
    prediction.high[c] = high >= 1.0 ? std::log2(high) : 0.0;
  }
  return prediction;
}

}  // namespace blw
