// Receiver model, feedback paths and the closed acoustic loop around one block
#include "acoustic.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <iterator>

#include "blw_crc.h"

namespace blw {

namespace {

constexpr double kTwoPi = 2.0 * kPi;
constexpr int kHighTaps = 256;
constexpr int kLowTaps = 64;

std::string cases_folder() {
  std::string path = __FILE__;
  for (int up = 0; up < 3; ++up) {
    const size_t slash = path.find_last_of('/');
    if (slash == std::string::npos) return "dv/tests/cases";
    path = path.substr(0, slash);
  }
  return path + "/dv/tests/cases";
}

// One file of front then rear taps, signed Q1.23 in 32-bit words
bool read_taps(const std::string& file, int taps, std::array<std::vector<double>, 2>& out, std::string& problem) {
  std::ifstream input(file);
  if (!input) {
    problem = "cannot open " + file;
    return false;
  }
  std::vector<double> values;
  std::string line;
  while (std::getline(input, line)) {
    if (line.empty() || line.rfind("//", 0) == 0) continue;
    size_t used = 0;
    uint32_t word = 0;
    try {
      word = static_cast<uint32_t>(std::stoul(line, &used, 16));
    } catch (...) {
      used = 0;
    }
    if (used != line.size() || line.size() != 8) {
      problem = file + ": line \"" + line + "\" is not an 8-digit hex word";
      return false;
    }
    values.push_back(static_cast<int32_t>(word) / 8388608.0);
  }
  if (values.size() != static_cast<size_t>(2 * taps)) {
    problem = file + ": " + std::to_string(values.size()) + " words, expected " + std::to_string(2 * taps);
    return false;
  }
  out[0].assign(values.begin(), values.begin() + taps);
  out[1].assign(values.begin() + taps, values.end());
  return true;
}

double sinc_ratio(double hz, double rate, int length) {
  const double x = kPi * hz / rate;
  if (std::fabs(std::sin(x)) < 1e-12) return 1.0;
  return std::sin(length * x) / (length * std::sin(x));
}

void fft(std::vector<std::complex<double>>& data) {
  const size_t n = data.size();
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  for (size_t length = 2; length <= n; length <<= 1) {
    const double angle = -kTwoPi / static_cast<double>(length);
    const std::complex<double> unit(std::cos(angle), std::sin(angle));
    for (size_t start = 0; start < n; start += length) {
      std::complex<double> w(1.0, 0.0);
      for (size_t k = 0; k < length / 2; ++k) {
        const std::complex<double> a = data[start + k];
        const std::complex<double> b = data[start + k + length / 2] * w;
        data[start + k] = a + b;
        data[start + k + length / 2] = a - b;
        w *= unit;
      }
    }
  }
}

// raised cosine from the band edge to the stop frequency, as the path generator uses
double taper(double hz, double edge, double stop) {
  if (hz <= edge) return 1.0;
  if (hz >= stop) return 0.0;
  return 0.5 * (1.0 + std::cos(kPi * (hz - edge) / (stop - edge)));
}

}  // namespace

void sign_image(MapImage& image) {
  uint8_t bytes[4 * (kMapWords - 1)];
  for (int i = 0; i < kMapWords - 1; ++i)
    for (int b = 0; b < 4; ++b) bytes[4 * i + b] = static_cast<uint8_t>(image[i] >> (8 * b));
  image[kMapWords - 1] = crc32_bytes(bytes, sizeof bytes);
}

void put_acoustic(MapImage& image, const AcMap& ac) {
  auto field = [](long value, int at, int width) {
    return (static_cast<uint32_t>(value) & ((width == 32 ? 0u : (1u << width)) - 1u)) << at;
  };
  image[21] = field(ac.enable, 0, 1) | field(ac.afc_adapt, 1, 1) | field(ac.shift_hz, 2, 5) | field(ac.xover[0], 8, 4) |
              field(ac.xover[1], 12, 4) | field(ac.xover[2], 16, 4) | field(ac.afc_bulk, 20, 6) | field(ac.lim_release, 26, 5);
  image[22] = field(ac.align_delay, 0, 8) | field(ac.afc_mu, 8, 8) | field(ac.mpo, 16, 16);
  image[23] = field(ac.afc_tap_bound, 0, 16) | field(ac.afc_guard_margin, 16, 16);
  image[24] = field(ac.afc_guard_hold, 0, 16) | field(ac.ovl_window, 16, 16);
  for (int b = 0; b < 4; ++b) {
    const AcBand& band = ac.band[static_cast<size_t>(b)];
    image[25 + b] = field(band.gain, 0, 16) | field(band.threshold, 16, 16);
    image[121 + b] = field(band.slope, 0, 8) | field(band.attack_shift, 8, 5) | field(band.release_shift, 16, 5);
  }
  sign_image(image);
}

double crossover_hz(int code) {
  static const double table[16] = {200,  250,  315,  400,  500,  630,  800,  1000,
                                   1250, 1600, 2000, 2500, 3150, 4000, 5000, 6300};
  return table[code & 15];
}

int log2_field(double db) { return static_cast<int>(std::lround(db / (20.0 * std::log10(2.0)) * 4096.0)); }

int mpo_field(double dbfs) {
  const long field = std::lround(65536.0 * std::pow(10.0, dbfs / 20.0));
  return static_cast<int>(std::clamp(field, 1L, static_cast<long>(kAcMpoCeiling)));
}

// ------------------------------------------------------------------------------------------
// Receiver

ReceiverModel::ReceiverModel() {
  // two state-variable sections of a fourth-order Butterworth, trapezoidal integration
  const double q[2] = {0.54119610014619698, 1.3065629648763766};
  const double g = std::tan(kPi * kCornerHz / kClockHz);
  for (int s = 0; s < 2; ++s) {
    Section& section = sections_[s];
    section.k = 1.0 / q[s];
    section.a1 = 1.0 / (1.0 + g * (g + section.k));
    section.a2 = g * section.a1;
    section.a3 = g * section.a2;
  }
}

double ReceiverModel::Section::step(double input) {
  const double v3 = input - ic2;
  const double v1 = a1 * ic1 + a2 * v3;
  const double v2 = ic2 + a2 * ic1 + a3 * v3;
  ic1 = 2.0 * v1 - ic1;
  ic2 = 2.0 * v2 - ic2;
  return v2;
}

void ReceiverModel::clock(int bit, int enable, uint64_t cycle) {
  if (!started_) {
    started_ = true;
    origin_ = cycle;
    last_enable_ = enable;
    enable_edges.push_back({cycle, enable});
  }
  if (enable != last_enable_) {
    enable_edges.push_back({cycle, enable});
    last_enable_ = enable;
  }
  cycles_enabled += enable != 0;
  bits_while_disabled += !enable && bit;
  double level = enable ? (bit ? 1.0 : -1.0) : 0.0;
  for (Section& section : sections_) level = section.step(level);
  sum_ += level;
  window_max_ = std::max(window_max_, std::fabs(level));
  if (++count_ == kDecimation) {
    const double sample = sum_ / kDecimation;
    sound.push_back(sample);
    window_peak.push_back(window_max_);
    count_ = 0;
    sum_ = 0.0;
    window_max_ = 0.0;
    if (on_sample) on_sample(sample, cycle);
  }
}

std::complex<double> ReceiverModel::response(double hz) {
  // the sections are bilinear, so their response is the analogue one at the warped frequency
  const double g = std::tan(kPi * kCornerHz / kClockHz);
  const double x = std::tan(kPi * hz / kClockHz) / g;
  std::complex<double> total(1.0, 0.0);
  for (double q : {0.54119610014619698, 1.3065629648763766})
    total /= std::complex<double>(1.0 - x * x, x / q);
  return total * sinc_ratio(hz, kClockHz, kDecimation);
}

double ReceiverModel::group_delay_seconds(double hz) {
  const double step = 1.0;
  const double before = std::arg(response(hz - step));
  const double after = std::arg(response(hz + step));
  double difference = after - before;
  while (difference > kPi) difference -= kTwoPi;
  while (difference < -kPi) difference += kTwoPi;
  return -difference / (kTwoPi * 2.0 * step);
}

size_t ReceiverModel::index_after(uint64_t cycle) const {
  if (cycle <= origin_) return 0;
  return static_cast<size_t>((cycle - origin_ + kDecimation - 1) / kDecimation);
}

double ReceiverModel::peak(uint64_t from, uint64_t to) const {
  double worst = 0.0;
  for (size_t i = index_after(from); i < window_peak.size() && i < index_after(to); ++i)
    worst = std::max(worst, window_peak[i]);
  return worst;
}

// ------------------------------------------------------------------------------------------
// Feedback paths

const char* fit_name(int fit) {
  switch (fit) {
    case kFitClosed:
      return "closed";
    case kFitOpen:
      return "open";
    case kFitPhone:
      return "phone";
    default:
      return "unknown";
  }
}

bool fit_from_name(const std::string& name, int& fit) {
  for (int f = 0; f < kFits; ++f)
    if (name == fit_name(f)) {
      fit = f;
      return true;
    }
  return false;
}

const FeedbackPaths& feedback_paths() {
  static const FeedbackPaths paths = [] {
    FeedbackPaths loaded;
    const std::string folder = cases_folder();
    for (int f = 0; f < kFits && loaded.problem.empty(); ++f) {
      const std::string stem = folder + "/feedback_" + fit_name(f);
      if (!read_taps(stem + "_96k.hex", kHighTaps, loaded.high[f], loaded.problem)) break;
      read_taps(stem + "_24k.hex", kLowTaps, loaded.low[f], loaded.problem);
    }
    return loaded;
  }();
  return paths;
}

std::complex<double> taps_response(const std::vector<double>& taps, double rate, double hz) {
  std::complex<double> total(0.0, 0.0);
  for (size_t k = 0; k < taps.size(); ++k) total += taps[k] * std::polar(1.0, -kTwoPi * hz * static_cast<double>(k) / rate);
  return total;
}

double path_peak_db(int fit) {
  const FeedbackPaths& paths = feedback_paths();
  double peak = 0.0;
  for (int mic = 0; mic < 2; ++mic)
    for (double hz = 100.0; hz <= 10000.0; hz += 10.0)
      peak = std::max(peak, std::abs(taps_response(paths.high[fit][mic], ReceiverModel::kRate, hz)));
  return 20.0 * std::log10(std::max(peak, 1e-20));
}

// ------------------------------------------------------------------------------------------
// Closed loop

AcousticLoop::AcousticLoop() : history_(kHighTaps, 0.0) {
  receiver.on_sample = [this](double level, uint64_t cycle) { on_sample(level, cycle); };
}

void AcousticLoop::clock(int bit, int enable, uint64_t cycle) { receiver.clock(bit, enable, cycle); }

void AcousticLoop::attach(PdmPair& pdm) {
  pdm.front.added = [this](double seconds) { return fed_back(0, seconds); };
  pdm.rear.added = [this](double seconds) { return fed_back(1, seconds); };
}

void AcousticLoop::set_path(int new_fit, double new_gain_db) {
  fit = new_fit;
  gain_db = new_gain_db;
}

void AcousticLoop::change_path_at(uint64_t cycle, int new_fit, double new_gain_db) {
  pending.push_back({cycle, new_fit, new_gain_db});
  std::stable_sort(pending.begin(), pending.end(), [](const Change& a, const Change& b) { return a.cycle < b.cycle; });
}

void AcousticLoop::on_sample(double level, uint64_t cycle) {
  while (!pending.empty() && pending.front().cycle <= cycle) {
    set_path(pending.front().fit, pending.front().gain_db);
    applied.push_back({cycle, fit, gain_db});
    pending.erase(pending.begin());
  }
  head_ = (head_ + history_.size() - 1) % history_.size();
  history_[head_] = level;
  const FeedbackPaths& paths = feedback_paths();
  const double scale = std::pow(10.0, gain_db / 20.0);
  for (int mic = 0; mic < 2; ++mic) {
    const std::vector<double>& taps = paths.high[fit][mic];
    double total = 0.0;
    for (size_t k = 0; k < taps.size(); ++k) total += taps[k] * history_[(head_ + k) % history_.size()];
    fed[mic].push_back(scale * total);
  }
}

double AcousticLoop::fed_back(int mic, double seconds) const {
  const std::vector<double>& samples = fed[mic & 1];
  if (!closed || samples.empty()) return 0.0;
  const double position = (seconds * kClockHz - receiver.centre_cycle(0)) / ReceiverModel::kDecimation - kLagSamples;
  if (position < 0.0) return 0.0;
  const size_t index = static_cast<size_t>(position);
  if (index + 1 >= samples.size()) return samples.back();
  const double fraction = position - static_cast<double>(index);
  return samples[index] + (samples[index + 1] - samples[index]) * fraction;
}

std::complex<double> AcousticLoop::loop_response(int mic, double hz) const {
  // the capsule's linear interpolation between 96 kHz samples
  const double x = kPi * hz / ReceiverModel::kRate;
  const double interpolation = hz > 0.0 ? std::pow(std::sin(x) / x, 2.0) : 1.0;
  const double lag = kLagSamples / ReceiverModel::kRate;
  const double gain = std::pow(10.0, gain_db / 20.0);
  return gain * taps_response(feedback_paths().high[fit][mic & 1], ReceiverModel::kRate, hz) * ReceiverModel::response(hz) *
         std::polar(interpolation, -kTwoPi * hz * lag);
}

// ------------------------------------------------------------------------------------------
// Analysis

ToneAnalysis analyse_tone(const std::vector<double>& record, size_t from, size_t count, double hz, double low_hz,
                          double high_hz) {
  ToneAnalysis result;
  if (count < 64 || (count & (count - 1)) != 0 || from + count > record.size()) return result;
  static const double a[7] = {0.27105140069342, 0.43329793923448, 0.21812299954311, 0.06592544638803,
                              0.01081174209837, 0.00077658482522, 0.00001388721735};
  std::vector<std::complex<double>> data(count);
  double power_sum = 0.0;
  for (size_t n = 0; n < count; ++n) {
    double w = 0.0;
    for (int k = 0; k < 7; ++k) w += ((k & 1) ? -1.0 : 1.0) * a[k] * std::cos(kTwoPi * k * static_cast<double>(n) / count);
    data[n] = record[from + n] * w;
    power_sum += w * w;
  }
  fft(data);
  const double bin_hz = ReceiverModel::kRate / static_cast<double>(count);
  const long tone_bin = std::lround(hz / bin_hz);
  constexpr long kLobe = 8;
  const double norm = 2.0 / (static_cast<double>(count) * power_sum) / 0.5;
  double tone = 0.0;
  double noise = 0.0;
  for (long k = 1; k < static_cast<long>(count / 2); ++k) {
    const double power = std::norm(data[static_cast<size_t>(k)]) * norm;
    const double bin_centre = k * bin_hz;
    if (std::labs(k - tone_bin) <= kLobe) {
      tone += power;
      continue;
    }
    if (k <= kLobe || bin_centre < low_hz || bin_centre > high_hz) continue;
    noise += power;
    const double db = 10.0 * std::log10(power + 1e-300);
    if (db > result.worst_db) {
      result.worst_db = db;
      result.worst_hz = bin_centre;
    }
  }
  result.tone_db = 10.0 * std::log10(tone + 1e-300);
  result.noise_db = 10.0 * std::log10(noise + 1e-300);
  result.valid = true;
  return result;
}

double tone_amplitude(const std::vector<double>& record, size_t from, size_t count, double rate, double hz, double* phase) {
  // least squares of a cosine, a sine and an offset
  double m[3][4] = {};
  for (size_t n = from; n < from + count && n < record.size(); ++n) {
    const double t = static_cast<double>(n) / rate;
    const double basis[3] = {std::cos(kTwoPi * hz * t), std::sin(kTwoPi * hz * t), 1.0};
    for (int r = 0; r < 3; ++r) {
      for (int c = 0; c < 3; ++c) m[r][c] += basis[r] * basis[c];
      m[r][3] += basis[r] * record[n];
    }
  }
  for (int p = 0; p < 3; ++p) {
    int best = p;
    for (int r = p + 1; r < 3; ++r)
      if (std::fabs(m[r][p]) > std::fabs(m[best][p])) best = r;
    for (int c = 0; c < 4; ++c) std::swap(m[p][c], m[best][c]);
    if (std::fabs(m[p][p]) < 1e-30) return 0.0;
    for (int r = 0; r < 3; ++r) {
      if (r == p) continue;
      const double factor = m[r][p] / m[p][p];
      for (int c = p; c < 4; ++c) m[r][c] -= factor * m[p][c];
    }
  }
  const double cosine = m[0][3] / m[0][0];
  const double sine = m[1][3] / m[1][1];
  if (phase) *phase = std::atan2(-sine, cosine);
  return std::hypot(cosine, sine);
}

double rms(const std::vector<double>& record, size_t from, size_t count) {
  double sum = 0.0;
  size_t used = 0;
  for (size_t n = from; n < from + count && n < record.size(); ++n, ++used) sum += record[n] * record[n];
  return used ? std::sqrt(sum / static_cast<double>(used)) : 0.0;
}

// ------------------------------------------------------------------------------------------
// Fitting

namespace {

// One half-band table of the coefficient package, in declaration order
std::vector<double> package_taps(const std::string& name) {
  std::string path = __FILE__;
  for (int up = 0; up < 3; ++up) path = path.substr(0, path.find_last_of('/'));
  std::ifstream input(path + "/rtl/pkg/blw_coef_pkg.sv");
  std::string text((std::istreambuf_iterator<char>(input)), std::istreambuf_iterator<char>());
  std::vector<double> taps;
  const size_t start = text.find(name + "[" + name + "Taps] = '{");
  if (start == std::string::npos) return taps;
  const size_t end = text.find("};", start);
  for (size_t at = text.find("'sd", start); at < end; at = text.find("'sd", at + 3)) {
    size_t begin = at;
    while (begin > start && text[begin - 1] != ' ' && text[begin - 1] != '\n') --begin;
    const bool negative = text[begin] == '-';
    const double magnitude = std::stod(text.substr(at + 3));
    taps.push_back(negative ? -magnitude : magnitude);
  }
  return taps;
}

double fir_gain(const std::vector<double>& taps, double hz, double rate) {
  if (taps.empty()) return 0.0;
  double sum = 0.0;
  for (double tap : taps) sum += tap;
  return std::abs(taps_response(taps, rate, hz)) / std::fabs(sum);
}

double cic_gain(double hz) {
  const double x = kPi * hz / 3072000.0;
  if (x < 1e-12) return 1.0;
  return std::pow(std::sin(32.0 * x) / (32.0 * std::sin(x)), 4.0);
}

}  // namespace

double interpolator_gain(double hz) {
  // half-band with the centre tap at one and the pair taps t0, t1, t2 at odd distances, gain two
  const double t[3] = {78738.0 / 131072.0, -16405.0 / 131072.0, 3203.0 / 131072.0};
  double half_band = 1.0;
  for (int i = 0; i < 3; ++i) half_band += 2.0 * t[i] * std::cos(kTwoPi * hz * (2 * i + 1) / 48000.0);
  const double linear = std::pow(std::cos(kPi * hz / 96000.0), 2.0);
  return std::fabs(half_band) / 2.0 * linear * cic_gain(hz);
}

double decimator_gain(double hz) {
  static const std::vector<double> first = package_taps("DecHb1");
  static const std::vector<double> second = package_taps("DecHb2");
  return cic_gain(hz) * fir_gain(first, hz, 96000.0) * fir_gain(second, hz, 48000.0);
}

std::array<std::vector<int32_t>, 2> fitted_path(int fit, double gain_db, int bulk) {
  constexpr int kGrid = 1024;
  constexpr double kRate = 24000.0;
  const double delay_samples = kBlockLoopDelaySamples - bulk;
  AcousticLoop probe_loop;
  probe_loop.set_path(fit, gain_db);
  std::array<std::vector<int32_t>, 2> words;
  for (int mic = 0; mic < 2; ++mic) {
    std::vector<std::complex<double>> spectrum(kGrid);
    for (int k = 0; k <= kGrid / 2; ++k) {
      const double hz = k * kRate / kGrid;
      std::complex<double> value = probe_loop.loop_response(mic, hz) * interpolator_gain(hz) * decimator_gain(hz) *
                                   taper(hz, 10000.0, 12000.0) * std::polar(1.0, -kTwoPi * hz * delay_samples / kRate);
      if (k == kGrid / 2) value = std::complex<double>(value.real(), 0.0);
      spectrum[static_cast<size_t>(k)] = value;
      if (k > 0 && k < kGrid / 2) spectrum[static_cast<size_t>(kGrid - k)] = std::conj(value);
    }
    // inverse transform through the forward one on conjugates
    for (auto& value : spectrum) value = std::conj(value);
    fft(spectrum);
    words[mic].resize(kAfcTaps);
    for (int tap = 0; tap < kAfcTaps; ++tap) {
      double value = spectrum[static_cast<size_t>(tap)].real() / kGrid;
      // fade the last eighth so that the cut leaves no step
      const int fade_from = kAfcTaps - kAfcTaps / 8;
      if (tap >= fade_from) value *= 0.5 * (1.0 + std::cos(kPi * (tap - fade_from + 1) / (kAfcTaps / 8)));
      const long word = std::lround(std::clamp(value, -1.0, 1.0 - 1.0 / 8388608.0) * 8388608.0);
      words[mic][static_cast<size_t>(tap)] = static_cast<int32_t>(word);
    }
  }
  return words;
}

}  // namespace blw
