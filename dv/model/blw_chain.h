// Double-precision view of the analysis chain for stationary inputs
#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <vector>

#include "blw_tlm.h"

namespace blw {

struct FilterBank {
  std::array<double, 24> center_hz{};
  std::array<int, 24> stream{};
  std::vector<int> re;
  std::vector<int> im;
  std::vector<uint32_t> words() const;
};

FilterBank design_filterbank(double low_hz, double high_hz, double peak_gain);
std::complex<double> filter_response(const FilterBank& bank, int chan, double hz);
EnvelopePrediction tone_prediction(const FilterBank& bank, double amplitude, double hz, double tolerance_db);

}  // namespace blw
