// Double-precision view of the acoustic chain for stationary tones
#pragma once

#include <array>
#include <complex>

#include "blw_map.h"

namespace blw::acoustic {

// Crossover frequency of each code, Hz
extern const std::array<double, 16> kAcXoverHz;

struct AcBiquad {
  std::array<double, 3> b{};
  std::array<double, 3> a{};
};

// Second-order Butterworth low or high pass at fc, bilinear with the cutoff prewarped
AcBiquad ac_butterworth2(double fc, bool high);
std::complex<double> ac_biquad_response(const AcBiquad& section, double hz);

class AcChainDouble {
 public:
  // cascade selects the split from the lowest crossover up instead of the middle-first tree
  explicit AcChainDouble(const AcDesc& ac, bool cascade = false);

  // complex response of each band at hz, before gain and compression
  std::array<std::complex<double>, kMapAcBands> band_responses(double hz) const;
  // detector level of a steady tone in log2 of full scale: with equal attack and release the
  // mean of log2 |A sin|, otherwise near the peak
  static double tone_level(double amplitude, bool mean);
  // gain of a band, log2 units, at a detector level
  double band_gain_log2(int band, double level) const;
  // gain of the chain in dB for a steady tone of this amplitude (24-bit units), limiter idle
  double tone_gain_db(double amplitude, double hz, double volume, bool mean = true) const;
  // gain of one band alone in dB
  double band_tone_gain_db(int band, double amplitude, double hz, double volume, bool mean = true) const;
  // The same tone run through the chain in double precision, sample by sample, with the
  // detectors as they are for any attack and release; the gain of the chain in dB, measured
  // over the second half of the run. The frequency shift is taken as off and the limiter as idle.
  double simulated_tone_gain_db(double amplitude, double hz, double volume, int samples = 24000,
                                int only_band = -1) const;
  // receiver sample bound of the limiter and clamp, 24-bit units
  double mpo_bound() const;

 private:
  AcDesc ac_;
  bool cascade_ = false;
  std::array<double, kMapAcXovers> hz_{};
};

}  // namespace blw::acoustic
